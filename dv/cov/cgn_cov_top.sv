// =============================================================================
// cgn_cov_top.sv
// Top-level cover points across units
// =============================================================================

module cgn_cov_top
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                        clk_i,
    input logic                        rst_n,
    input logic                        acq_valid,
    input slot_id_t                    acq_slot,
    input logic                        slot_cmd_valid,
    input logic     [             7:0] slot_cmd_slot,
    input logic                        load_busy,
    input logic                        seq_idle,
    input logic     [Cfg.NumLanes-1:0] lane_start_fire,
    input logic                        first_lane_bp_write,
    input logic                        last_lane_bp_write,
    input logic                        irq_o,
    input logic                        reg_write_fire,
    input logic     [            11:0] reg_write_addr,
    input logic     [             2:0] reg_write_code,
    input logic     [             7:0] reg_write_slot,
    input logic     [             3:0] reg_write_strb,
    input logic                        ar_fire,
    input logic     [             3:0] ar_id
);

  localparam logic [11:0] SlotCmdOffset = 12'h070;

  // ---------------------------------------------------------------------------
  // Model load reads after the answer of an aborting ERASE
  // ---------------------------------------------------------------------------
  logic       slot_cmd_write;
  logic       load_cmd_write;
  logic       load_ar_fire;
  logic       run_known_q;
  logic [7:0] run_slot_q;
  logic       erase_q;
  logic       abort_watch_q;
  logic [1:0] abort_reads_q;

  assign slot_cmd_write = reg_write_fire && reg_write_addr == SlotCmdOffset &&
      reg_write_strb == 4'hF;
  assign load_cmd_write = slot_cmd_write &&
      (reg_write_code == SlotCmdLoad || reg_write_code == SlotCmdVerify);
  assign load_ar_fire = ar_fire && ar_id == AxiIdLoad;

  // The running LOAD or VERIFY is the last one written while none ran. One written during a run
  // leaves the slot unknown, because it is BUSY unless the run ends in that very cycle.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      run_known_q   <= 1'b0;
      run_slot_q    <= '0;
      erase_q       <= 1'b0;
      abort_watch_q <= 1'b0;
      abort_reads_q <= '0;
    end else begin
      erase_q <= slot_cmd_write && reg_write_code == SlotCmdErase && run_known_q && load_busy &&
          reg_write_slot == run_slot_q;
      if (load_cmd_write) begin
        run_known_q <= !load_busy;
        run_slot_q  <= reg_write_slot;
      end else if (erase_q) begin
        run_known_q <= 1'b0;
      end
      if (erase_q) begin
        abort_watch_q <= 1'b1;
        abort_reads_q <= '0;
      end else if (load_cmd_write) begin
        abort_watch_q <= 1'b0;
      end else if (abort_watch_q && load_ar_fire && abort_reads_q != 2'd3) begin
        abort_reads_q <= abort_reads_q + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_top_dispatch_with_slot_cmd :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      acq_valid && slot_cmd_valid && slot_cmd_slot == 8'(acq_slot));
  cp_top_load_while_running :
  cover property (@(posedge clk_i) disable iff (!rst_n) load_busy && !seq_idle);
  cp_top_lane1_start :
  cover property (@(posedge clk_i) disable iff (!rst_n) lane_start_fire[Cfg.NumLanes-1]);
  cp_top_lanes_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_n) first_lane_bp_write && last_lane_bp_write);
  cp_top_irq :
  cover property (@(posedge clk_i) disable iff (!rst_n) irq_o);
  cp_top_abort_two_reads :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      abort_watch_q && load_ar_fire && abort_reads_q == 2'd1);

endmodule

bind cgn_top cgn_cov_top #(
    .Cfg(Cfg)
) u_cov_top (
    .clk_i              (clk_i),
    .rst_n              (rst_n),
    .acq_valid          (acq_valid),
    .acq_slot           (acq_slot),
    .slot_cmd_valid     (slot_cmd_valid),
    .slot_cmd_slot      (slot_cmd_slot),
    .load_busy          (load_busy),
    .seq_idle           (seq_idle),
    .lane_start_fire    (lane_start_valid & lane_start_ready),
    .first_lane_bp_write(g_lane[0].bp_we),
    .last_lane_bp_write (g_lane[Cfg.NumLanes-1].bp_we),
    .irq_o              (irq_o),
    .reg_write_fire     (reg_req_i.aw_valid && reg_rsp_o.aw_ready &&
                         reg_req_i.w_valid && reg_rsp_o.w_ready),
    .reg_write_addr     (reg_req_i.aw.addr[11:0]),
    .reg_write_code     (reg_req_i.w.data[2:0]),
    .reg_write_slot     (reg_req_i.w.data[15:8]),
    .reg_write_strb     (reg_req_i.w.strb),
    .ar_fire            (axi_req_o.ar_valid && axi_rsp_i.ar_ready),
    .ar_id              (axi_req_o.ar.id)
);
