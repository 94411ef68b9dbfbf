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
    input logic                        irq_o
);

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
    .irq_o              (irq_o)
);
