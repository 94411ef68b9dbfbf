// =============================================================================
// tb_top.sv
// Top-level testbench of cgn_top
// =============================================================================

module tb_top;

  import cgn_pkg::*;
  import cgn_axi_pkg::*;
  import cgn_tb_pkg::*;

`ifdef CGN_TB_CFG
  localparam cgn_cfg_t Cfg = `CGN_TB_CFG;
`else
  localparam cgn_cfg_t Cfg = CgnDefaultCfg;
`endif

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

  // Power-up phases of rst_ni: high, low, then driven by the tests
  typedef enum logic [1:0] {
    PowerUp,
    PowerReset,
    PowerOn
  } power_e;

  power_e power_q;

  // Every flop starts from a random value, and an asynchronous reset that is already low at time 0 gives no edge.
  // The clock therefore starts only after a falling edge of rst_ni has reset the block.
  initial begin
    power_q = PowerUp;
    #1 power_q = PowerReset;
    #2 power_q = PowerOn;
  end

  initial begin
    tb_if.clk_i = 1'b0;
    #4;
    forever #1 tb_if.clk_i = !tb_if.clk_i;
  end

  // Reset asserts at once and ends on a clock edge.
  always @(posedge tb_if.clk_i or posedge tb_if.rst_req) begin
    if (tb_if.rst_req) rst_q <= 1'b0;
    else rst_q <= 1'b1;
  end

  assign tb_if.rst_ni = (power_q == PowerUp)
                     || ((power_q == PowerOn) && rst_q && !tb_if.rst_req);
  assign tb_if.irq    = irq;

  longint unsigned cycle_q;

  always @(posedge tb_if.clk_i) begin
    cycle_q   <= cycle_q + 1;
    now_cycle <= cycle_q + 1;
  end

  assign tb_if.cycle = cycle_q;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  cgn_top #(
      .Cfg(Cfg)
  ) u_dut (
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
      env.dram.lite_tick(reg_req, reg_rsp, tb_if.rst_ni, tb_if.cycle);
      env.dram.tick(axi_req, tb_if.rst_ni, tb_if.cycle);
      env.lite.tick(reg_rsp, tb_if.rst_ni, !tb_if.rst_req);
      axi_rsp <= env.dram.rsp;
      reg_req <= env.lite.req;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  cgn_tb_wgt_mon #(
      .Cfg(Cfg)
  ) u_wgt_mon (
      .clk_i          (tb_if.clk_i),
      .rst_ni         (tb_if.rst_ni),
      .cycle_i        (tb_if.cycle),
      .chunk_valid_i  (u_dut.chunk_valid),
      .chunk_ready_i  (u_dut.chunk_ready),
      .chunk_i        (u_dut.chunk),
      .wgt_req_valid_i(u_dut.wgt_req_valid),
      .wgt_req_ready_i(u_dut.wgt_req_ready),
      .wgt_req_i      (u_dut.wgt_req),
      .slot_info_i    (u_dut.slot_info)
  );

  cgn_tb_dump_mon #(
      .Cfg(Cfg)
  ) u_dump_mon (
      .clk_i        (tb_if.clk_i),
      .rst_ni       (tb_if.rst_ni),
      .chunk_valid_i(u_dut.chunk_valid),
      .chunk_ready_i(u_dut.chunk_ready),
      .chunk_i      (u_dut.chunk),
      .post_valid_i (u_dut.post_valid),
      .post_ready_i (u_dut.post_ready),
      .post_i       (u_dut.post),
      .sum_valid_i  (u_dut.sum_valid),
      .sum_ready_i  (u_dut.sum_ready),
      .sum_i        (u_dut.sum)
  );

  cgn_tb_slot_mon #(
      .Cfg(Cfg)
  ) u_slot_mon (
      .clk_i           (tb_if.clk_i),
      .rst_ni          (tb_if.rst_ni),
      .cycle_i         (tb_if.cycle),
      .slot_cmd_valid_i(u_dut.slot_cmd_valid),
      .slot_cmd_op_i   (u_dut.slot_cmd_op),
      .slot_cmd_slot_i (u_dut.slot_cmd_slot),
      .acq_valid_i     (u_dut.acq_valid),
      .acq_slot_i      (u_dut.acq_slot),
      .load_busy_i     (u_dut.load_busy),
      .seq_idle_i      (u_dut.seq_idle),
      .chunk_valid_i   (u_dut.chunk_valid),
      .chunk_ready_i   (u_dut.chunk_ready),
      .chunk_i         (u_dut.chunk),
      .wgt_req_valid_i (u_dut.wgt_req_valid),
      .wgt_req_ready_i (u_dut.wgt_req_ready),
      .wgt_req_i       (u_dut.wgt_req),
      .prm_req_valid_i (u_dut.prm_req_valid),
      .prm_req_ready_i (u_dut.prm_req_ready),
      .prm_req_i       (u_dut.prm_req),
      .slot_info_i     (u_dut.slot_info)
  );

  for (genvar lane = 0; lane < Cfg.NumLanes; lane++) begin : g_lane_mon
    cgn_tb_lane_mon #(
        .Lane(lane)
    ) u_lane_mon (
        .clk_i           (tb_if.clk_i),
        .rst_ni          (tb_if.rst_ni),
        .cycle_i         (tb_if.cycle),
        .start_valid_i   (u_dut.lane_start_valid[lane]),
        .start_ready_i   (u_dut.lane_start_ready[lane]),
        .start_i         (u_dut.lane_start),
        .bp_we_i         (u_dut.g_lane[lane].bp_we),
        .dec_done_valid_i(u_dut.g_lane[lane].dec_done_valid),
        .dec_done_ready_i(u_dut.g_lane[lane].dec_done_ready),
        .done_valid_i    (u_dut.lane_done_valid[lane]),
        .done_i          (u_dut.lane_done[lane])
    );
  end

  logic [Cfg.NumLanes-1:0] lane_active;

  for (genvar lane = 0; lane < Cfg.NumLanes; lane++) begin : g_lane_active
    assign lane_active[lane] = u_dut.g_lane[lane].bp_we || u_dut.g_lane[lane].dec_done_valid
                            || u_dut.g_lane[lane].lp_rd_valid || u_dut.qual_req_valid[lane]
                            || u_dut.res_req_valid[lane] || u_dut.res_wdat_valid[lane]
                            || u_dut.bank_free_valid[lane] || u_dut.lane_done_valid[lane];
  end

  cgn_tb_idle_mon #(
      .Cfg(Cfg)
  ) u_idle_mon (
      .clk_i             (tb_if.clk_i),
      .rst_ni            (u_dut.rst_n),
      .status_idle_i     (u_dut.u_regs.status_idle),
      .mxu_idle_i        (u_dut.mxu_idle),
      .vpu_idle_i        (u_dut.vpu_idle),
      .chunk_valid_i     (u_dut.chunk_valid),
      .in_valid_i        (u_dut.in_valid),
      .pass_valid_i      (u_dut.pass_valid),
      .post_valid_i      (u_dut.post_valid),
      .dw_valid_i        (u_dut.dw_valid),
      .logit_valid_i     (u_dut.logit_valid),
      .lane_start_valid_i(u_dut.lane_start_valid),
      .lane_active_i     (lane_active)
  );

  // Completion cycles at the ports, every test
  cgn_tb_cpl_mon u_cpl_mon (
      .clk_i    (tb_if.clk_i),
      .rst_ni   (tb_if.rst_ni),
      .cycle_i  (tb_if.cycle),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .reg_req_i(reg_req),
      .reg_rsp_i(reg_rsp),
      .irq_i    (irq)
  );

  // Logits on the logit write port of every lane against the model
  logic                             logit_tap_valid[Cfg.NumLanes];
  logic                             logit_tap_bank [Cfg.NumLanes];
  logic [FrameWidth-2:0]            logit_tap_frame[Cfg.NumLanes];
  logic [NumClasses*LogitWidth-1:0] logit_tap_data [Cfg.NumLanes];
  logic                             dec_tap_valid  [Cfg.NumLanes];
  logic                             dec_tap_ready  [Cfg.NumLanes];
  cgn_lane_start_t                  dec_tap_chunk  [Cfg.NumLanes];

  for (genvar lane = 0; lane < Cfg.NumLanes; lane++) begin : g_logit_tap
    assign logit_tap_valid[lane] = u_dut.g_lane[lane].u_beam.logit_valid_i;
    assign logit_tap_bank[lane]  = u_dut.g_lane[lane].u_beam.logit_bank_i;
    assign logit_tap_frame[lane] = u_dut.g_lane[lane].u_beam.logit_frame_i;
    assign logit_tap_data[lane]  = u_dut.g_lane[lane].u_beam.logit_data_i;
    assign dec_tap_valid[lane]   = u_dut.g_lane[lane].u_beam.dec_done_valid_o;
    assign dec_tap_ready[lane]   = u_dut.g_lane[lane].u_beam.dec_done_ready_i;
    assign dec_tap_chunk[lane]   = u_dut.g_lane[lane].u_beam.dec_done_chunk_o;
  end

  cgn_tb_logit_mon #(
      .Cfg(Cfg)
  ) u_logit_mon (
      .clk_i            (tb_if.clk_i),
      .rst_ni           (u_dut.rst_n),
      .logit_valid_i    (logit_tap_valid),
      .logit_bank_i     (logit_tap_bank),
      .logit_frame_i    (logit_tap_frame),
      .logit_data_i     (logit_tap_data),
      .start_valid_i    (u_dut.lane_start_valid),
      .start_ready_i    (u_dut.lane_start_ready),
      .start_i          (u_dut.lane_start),
      .dec_done_valid_i (dec_tap_valid),
      .dec_done_ready_i (dec_tap_ready),
      .dec_done_chunk_i (dec_tap_chunk),
      .bank_free_valid_i(u_dut.bank_free_valid),
      .bank_free_bank_i (u_dut.bank_free_bank),
      .done_valid_i     (u_dut.lane_done_valid),
      .done_i           (u_dut.lane_done),
      .cpl_valid_i      (u_dut.cpl_event_valid),
      .cpl_i            (u_dut.cpl_event)
  );

  // Model slot event cycles at the ports, every test
  cgn_tb_slot_event_mon #(
      .Cfg(Cfg)
  ) u_slot_event_mon (
      .clk_i    (tb_if.clk_i),
      .rst_ni   (tb_if.rst_ni),
      .cycle_i  (tb_if.cycle),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .reg_req_i(reg_req),
      .reg_rsp_i(reg_rsp),
      .irq_i    (irq)
  );

  // Array pass commands and completion writes, for perf
  initial begin
    forever begin
      @(posedge tb_if.clk_i);
      if (tb_if.rst_ni && u_dut.pass_valid && u_dut.pass_ready) begin
        if (pass_first_cycle == 0) pass_first_cycle = tb_if.cycle;
        pass_last_cycle = tb_if.cycle;
      end
      if (tb_if.rst_ni && u_dut.cpl_event_valid) cpl_event_cycles.push_back(tb_if.cycle);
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
  initial begin
    string       test_name;
    int unsigned seed;
    tb_if.rst_req = 1'b1;
    cycle_q       = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = "";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($urandom(seed));
    if (dump_dir != "") void'($system({"mkdir -p ", dump_dir}));

    env = new(tb_if, Cfg, seed);
    u_logit_mon.attach(env.sb);
    env.run(test_name);
    u_cpl_mon.report(test_name);
    u_logit_mon.report();
    if (env.dram.aborts_seen > 0) begin
      tb_info($sformatf(
              "%0d ERASE windows watched, %0d model load reads taken after the answer, at most %0d taken and %0d raised after it in one window",
              env.dram.aborts_seen, env.dram.abort_reads, env.dram.abort_taken_peak,
              env.dram.abort_raised_peak));
    end

    u_slot_event_mon.report();
    $display("%0d passed, %0d failed", num_passed, num_failed);
    if (num_failed > 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
