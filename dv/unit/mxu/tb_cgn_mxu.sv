// =============================================================================
// tb_cgn_mxu.sv
// Systolic array unit testbench at three array sizes
// =============================================================================

module tb_cgn_mxu;
  import cgn_pkg::*;

  localparam longint WatchdogCycles = 2_000_000;

  logic clk;
  logic rst_n;
  logic done_small;
  logic done_large;
  logic done_odd;
  int   passed_small;
  int   failed_small;
  int   passed_large;
  int   failed_large;
  int   passed_odd;
  int   failed_odd;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Reset at start and in mid-run
  // ---------------------------------------------------------------------------
  // Each mid-run reset falls in a different state of the large array. Every
  // environment then starts its scenario again from the first pass, so the
  // run after the last reset is checked in full.
  localparam int unsigned MidResets = 4;

  int unsigned resets;

  task automatic pulse_reset(string state);
    $display("reset in mid-run: %s", state);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    resets++;
  endtask

  initial begin
    resets = 0;
    rst_n  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    do @(posedge clk); while (int'(u_large.u_dut.load_row_q) != CgnDefaultCfg.ArrayDim / 2);
    pulse_reset("tile half loaded");

    do @(posedge clk); while (!(u_large.u_dut.pass_end && (u_large.u_dut.bank_full_q == 2'b11)));
    pulse_reset("pass boundary with both banks full");

    do @(posedge clk);
    while (!(u_large.u_dut.admit && !u_large.u_dut.head.first && u_large.u_dut.row_take));
    pulse_reset("accumulating pass while the next tile loads");

    do @(posedge clk);
    while (!(u_large.sum_valid && !u_large.sum_ready && (u_large.u_dut.reserved_q > 8'd16)));
    pulse_reset("sums held off with the output buffer in use");
  end

  // ---------------------------------------------------------------------------
  // Array sizes
  // ---------------------------------------------------------------------------
  // The third array is 12 wide, as the unit asks only for a multiple of its
  // four-lane accumulator groups
  function automatic cgn_cfg_t with_array_dim(int unsigned dim);
    cgn_cfg_t cfg = CgnPnrCfg;
    cfg.ArrayDim = dim;
    return cfg;
  endfunction

  localparam cgn_cfg_t OddCfg = with_array_dim(12);

  tb_cgn_mxu_env #(
    .Cfg      (CgnPnrCfg),
    .NumGroups(180)
  ) u_small (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_small),
    .passed_o(passed_small),
    .failed_o(failed_small)
  );

  tb_cgn_mxu_env #(
    .Cfg      (CgnDefaultCfg),
    .NumGroups(40)
  ) u_large (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_large),
    .passed_o(passed_large),
    .failed_o(failed_large)
  );

  tb_cgn_mxu_env #(
    .Cfg      (OddCfg),
    .NumGroups(120)
  ) u_odd (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .done_o  (done_odd),
    .passed_o(passed_odd),
    .failed_o(failed_odd)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and summary
  // ---------------------------------------------------------------------------
  longint cycles;
  int     passed;
  int     failed;

  assign passed = passed_small + passed_large + passed_odd;
  assign failed = failed_small + failed_large + failed_odd;

  // Done flags are only looked at once reset has been released
  initial begin
    cycles = 0;
    @(posedge rst_n);
    @(posedge clk);
    while (!(done_small && done_large && done_odd)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog: no completion after %0d cycles", cycles);
      end
    end
    @(posedge clk);
    if (resets != MidResets) begin
      $display("only %0d of %0d mid-run resets were reached", resets, MidResets);
    end
    $display("%0d passed, %0d failed", passed, failed + int'(resets != MidResets));
    if ((failed > 0) || (passed_small == 0) || (passed_large == 0) || (passed_odd == 0)
        || (resets != MidResets)) begin
      $fatal(1, "mismatches found or nothing checked");
    end
    $finish;
  end

endmodule
