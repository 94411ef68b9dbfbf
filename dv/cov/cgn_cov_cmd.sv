// =============================================================================
// cgn_cov_cmd.sv
// Command unit cover points
// =============================================================================

module cgn_cov_cmd
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    enable_i,
    input logic                    busy_o,
    input logic [            15:0] sq_head_o,
    input logic [            15:0] cq_tail_o,
    input logic [            15:0] cq_head_i,
    input logic [            15:0] cq_size_i,
    input logic                    cpl_event_valid_o,
    input logic [             2:0] cpl_status,
    input logic [             1:0] cpl_flags,
    input logic                    fatal_o,
    input logic                    halted_o,
    input logic                    acq_valid_o,
    input logic                    bus_err_valid_i,
    input logic                    chunk_valid_o,
    input logic                    chunk_ready_i,
    input logic                    chunk_room,
    input logic [Cfg.NumLanes-1:0] lane_done_valid_i,
    input logic                    lane_req_valid_i,
    input logic                    lane_req_ready_o
);

  logic        [15:0] cq_next;
  logic               cq_full;
  cgn_status_e        status;

  assign cq_next = (cq_tail_o + 16'd1 == cq_size_i) ? 16'd0 : cq_tail_o + 16'd1;
  assign cq_full = (cq_size_i != '0) && (cq_next == cq_head_i);
  assign status  = cgn_status_e'(cpl_status[2:0]);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_cmd_status_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_event_valid_o && status == StatusOk);
  cp_cmd_status_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_event_valid_o && status == StatusSlot);
  cp_cmd_status_param :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_event_valid_o && status == StatusParam);
  cp_cmd_status_bus :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_event_valid_o && status == StatusBus);
  cp_cmd_status_desc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_event_valid_o && status == StatusDesc);
  cp_cmd_floor_flag :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_event_valid_o && cpl_flags[CplFlagFloorHit]);
  cp_cmd_phase_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_event_valid_o && !cpl_flags[CplFlagPhase]);
  cp_cmd_sq_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sq_head_o == '0 && $past(sq_head_o) != '0);
  cp_cmd_cq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cq_full && busy_o);
  cp_cmd_dispatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acq_valid_o);
  cp_cmd_halt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fatal_o);
  cp_cmd_halt_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(halted_o));
  cp_cmd_disable_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(enable_i) && busy_o);
  cp_cmd_chunk_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bus_err_valid_i);
  cp_cmd_context_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !chunk_room);
  cp_cmd_chunk_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chunk_valid_o && !chunk_ready_i);
  cp_cmd_lanes_done_together :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &lane_done_valid_i);
  cp_cmd_lane_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_req_valid_i && !lane_req_ready_o);

endmodule

bind cgn_cmd cgn_cov_cmd #(
    .Cfg(Cfg)
) u_cov_cmd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .busy_o           (busy_o),
    .sq_head_o        (sq_head_o),
    .cq_tail_o        (cq_tail_o),
    .cq_head_i        (cq_head_i),
    .cq_size_i        (cq_size_i),
    .cpl_event_valid_o(cpl_event_valid_o),
    .cpl_status       (cpl_event_o.status[2:0]),
    .cpl_flags        (cpl_event_o.flags[1:0]),
    .fatal_o          (fatal_o),
    .halted_o         (halted_o),
    .acq_valid_o      (acq_valid_o),
    .bus_err_valid_i  (bus_err_valid_i),
    .chunk_valid_o    (chunk_valid_o),
    .chunk_ready_i    (chunk_ready_i),
    .chunk_room       (chunk_room),
    .lane_done_valid_i(lane_done_valid_i),
    .lane_req_valid_i (lane_req_valid_i),
    .lane_req_ready_o (lane_req_ready_o)
);
