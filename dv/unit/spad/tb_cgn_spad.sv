// =============================================================================
// tb_cgn_spad.sv
// Scratchpad unit testbench at both configurations
// =============================================================================

module tb_cgn_spad;
  import cgn_pkg::*;

  localparam longint WatchdogCycles = 2_000_000;

  logic clk;
  logic rst_n;
  logic done_large;
  logic done_small;
  int   passed_large;
  int   failed_large;
  int   passed_small;
  int   failed_small;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------
  tb_cgn_spad_env #(
    .Cfg     (CgnDefaultCfg),
    .Seed    (11),
    .NumRand (2000)
  ) u_large (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .done_o   (done_large),
    .passed_o (passed_large),
    .failed_o (failed_large)
  );

  tb_cgn_spad_env #(
    .Cfg     (CgnPnrCfg),
    .Seed    (23),
    .NumRand (3000)
  ) u_small (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .done_o   (done_small),
    .passed_o (passed_small),
    .failed_o (failed_small)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and summary
  // ---------------------------------------------------------------------------
  // The done flags start random, so they are read only after reset
  initial begin
    automatic longint cycles = 0;
    automatic int     failures;
    @(posedge rst_n);
    while (!(done_large && done_small)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $display("%0d passed, %0d failed", passed_large + passed_small,
                 failed_large + failed_small + 1);
        $fatal(1, "watchdog: no finish after %0d cycles", cycles);
      end
    end
    // A configuration that checked nothing counts as a failure
    failures = failed_large + failed_small + int'(passed_large == 0) + int'(passed_small == 0);
    $display("finished after %0d cycles", cycles);
    $display("%0d passed, %0d failed", passed_large + passed_small, failures);
    if (failures > 0) begin
      $fatal(1, "scratchpad test failed");
    end
    $finish;
  end

endmodule
