// =============================================================================
// tb_cgn_vpu.sv
// Vector unit testbench at both lane counts
// =============================================================================

module tb_cgn_vpu;
  import cgn_pkg::*;

  localparam longint WatchdogCycles = 2_000_000;

  logic clk;
  logic rst_n;
  logic done_small;
  logic done_large;
  logic done_edges;
  logic done_rate_small;
  logic done_rate_large;
  int   passed_small;
  int   failed_small;
  int   passed_large;
  int   failed_large;
  int   passed_edges;
  int   failed_edges;
  int   passed_rate_small;
  int   failed_rate_small;
  int   passed_rate_large;
  int   failed_rate_large;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // A second reset lands with posts, depthwise commands and a parameter load
  // in flight, and every environment then runs its commands again from the start
  localparam int MidReset = 4000;

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (MidReset) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Lane counts
  // ---------------------------------------------------------------------------
  tb_cgn_vpu_env #(
    .Cfg      (CgnPnrCfg),
    .NumLayers(30)
  ) u_small (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_small),
    .passed_o(passed_small),
    .failed_o(failed_small)
  );

  tb_cgn_vpu_env #(
    .Cfg      (CgnDefaultCfg),
    .NumLayers(14)
  ) u_large (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_large),
    .passed_o(passed_large),
    .failed_o(failed_large)
  );

  // ---------------------------------------------------------------------------
  // Lane limits
  // ---------------------------------------------------------------------------
  tb_cgn_vpu_lane_edges u_edges (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_edges),
    .passed_o(passed_edges),
    .failed_o(failed_edges)
  );

  // ---------------------------------------------------------------------------
  // Command rate
  // ---------------------------------------------------------------------------
  tb_cgn_vpu_rate #(
    .Cfg(CgnPnrCfg)
  ) u_rate_small (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_rate_small),
    .passed_o(passed_rate_small),
    .failed_o(failed_rate_small)
  );

  tb_cgn_vpu_rate #(
    .Cfg(CgnDefaultCfg)
  ) u_rate_large (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_rate_large),
    .passed_o(passed_rate_large),
    .failed_o(failed_rate_large)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and summary
  // ---------------------------------------------------------------------------
  longint cycles;

  // Done flags are only looked at once reset has been released
  initial begin
    cycles = 0;
    @(posedge rst_n);
    @(posedge clk);
    while (!(done_small && done_large && done_edges && done_rate_small && done_rate_large)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $display("%0d passed, %0d failed", passed_small + passed_large + passed_edges
                 + passed_rate_small + passed_rate_large, failed_small + failed_large + failed_edges
                 + failed_rate_small + failed_rate_large + 1);
        $fatal(1, "watchdog: no completion after %0d cycles", cycles);
      end
    end
    @(posedge clk);
    $display("lane edges: %0d passed, %0d failed", passed_edges, failed_edges);
    $display("command rate: %0d passed, %0d failed", passed_rate_small + passed_rate_large,
             failed_rate_small + failed_rate_large);
    $display("%0d passed, %0d failed", passed_small + passed_large + passed_edges + passed_rate_small
             + passed_rate_large, failed_small + failed_large + failed_edges + failed_rate_small
             + failed_rate_large);
    if ((failed_small + failed_large + failed_edges + failed_rate_small + failed_rate_large > 0)
        || (passed_small == 0) || (passed_large == 0) || (passed_edges == 0)
        || (passed_rate_small == 0) || (passed_rate_large == 0)) begin
      $fatal(1, "mismatches found or nothing checked");
    end
    $finish;
  end

endmodule
