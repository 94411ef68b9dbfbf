// =============================================================================
// cgn_cov_spad.sv
// Scratchpad cover points
// =============================================================================

module cgn_cov_spad (
    input logic clk_i,
    input logic rst_ni,
    input logic pw_valid,
    input logic pw_stall,
    input logic rr_valid,
    input logic rr_stall,
    input logic dw_valid,
    input logic dw_stall,
    input logic dww_valid,
    input logic dww_stall,
    input logic sg_valid,
    input logic sg_stall,
    input logic win_vec_stall,
    input logic win_cmd_stall
);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_spad_pw_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pw_stall);
  cp_spad_rr_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rr_stall);
  cp_spad_dw_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dw_stall);
  cp_spad_dww_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dww_stall);
  cp_spad_sg_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sg_stall);
  cp_spad_five_ports :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pw_valid && rr_valid && dw_valid && dww_valid && sg_valid);
  cp_spad_window_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) win_vec_stall);
  cp_spad_window_cmd_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) win_cmd_stall);

endmodule

bind cgn_spad cgn_cov_spad u_cov_spad (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pw_valid     (pw_req_valid_i),
    .pw_stall     (pw_req_valid_i && !pw_req_ready_o),
    .rr_valid     (rr_req_valid_i),
    .rr_stall     (rr_req_valid_i && !rr_req_ready_o),
    .dw_valid     (dw_req_valid_i),
    .dw_stall     (dw_req_valid_i && !dw_req_ready_o),
    .dww_valid    (dw_wr_valid_i),
    .dww_stall    (dw_wr_valid_i && !dw_wr_ready_o),
    .sg_valid     (sg_req_valid_i),
    .sg_stall     (sg_req_valid_i && !sg_req_ready_o),
    .win_vec_stall(win_vec_valid_o && !win_vec_ready_i),
    .win_cmd_stall(win_cmd_valid_i && !win_cmd_ready_o)
);
