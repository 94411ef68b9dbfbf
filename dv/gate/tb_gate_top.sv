// =============================================================================
// tb_gate_top.sv
// Top-level tests on the cgn_top_pnr netlist
// =============================================================================

module tb_gate_top;

  import cgn_pkg::*;
  import cgn_axi_pkg::*;
  import cgn_tb_pkg::*;

  localparam cgn_cfg_t Cfg = CgnPnrCfg;

  localparam longint unsigned DefaultWatchdog = 64'd20_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  cgn_tb_if tb_if ();

  logic          rst_q;
  cgn_axi_req_t  axi_req;
  cgn_axi_rsp_t  axi_rsp;
  cgn_lite_req_t reg_req;
  cgn_lite_rsp_t reg_rsp;
  logic          irq;

  initial begin
    tb_if.clk_i = 1'b0;
    forever #1 tb_if.clk_i = !tb_if.clk_i;
  end

  always @(posedge tb_if.clk_i or posedge tb_if.rst_req) begin
    if (tb_if.rst_req) rst_q <= 1'b0;
    else rst_q <= 1'b1;
  end

  assign tb_if.rst_ni = rst_q && !tb_if.rst_req;
  assign tb_if.irq    = irq;

  longint unsigned cycle_q;

  always @(posedge tb_if.clk_i) begin
    cycle_q   <= cycle_q + 1;
    now_cycle <= cycle_q + 1;
  end

  assign tb_if.cycle = cycle_q;

  // ---------------------------------------------------------------------------
  // Netlist under test
  // ---------------------------------------------------------------------------
  // The netlist flattens the bus structs into plain vectors of the same width
  cgn_top_pnr u_dut (
      .clk_i    (tb_if.clk_i),
      .rst_ni   (tb_if.rst_ni),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .irq_o    (irq)
  );

  // ---------------------------------------------------------------------------
  // Bus models
  // ---------------------------------------------------------------------------
  cgn_tb_env env;

  always @(posedge tb_if.clk_i) begin
    if (env != null) begin
      env.dram.tick(axi_req, tb_if.rst_ni, tb_if.cycle);
      env.lite.tick(reg_rsp, tb_if.rst_ni, !tb_if.rst_req);
      axi_rsp <= env.dram.rsp;
      reg_req <= env.lite.req;
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint unsigned watchdog_limit = DefaultWatchdog;

  always @(posedge tb_if.clk_i) begin
    if (tb_if.cycle >= watchdog_limit) begin
      $display("[%0d] ERROR watchdog expired", tb_if.cycle);
      $display("%0d passed, %0d failed", num_passed, num_failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // Internal monitors of tb_top are left out, because the netlist has no
  // hierarchy to probe. The scoreboard checks the results in memory.
  initial begin
    string       test_name;
    int unsigned seed;
    tb_if.rst_req = 1'b1;
    cycle_q       = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($urandom(seed));

    env = new(tb_if, Cfg, seed);
    env.run(test_name);

    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
