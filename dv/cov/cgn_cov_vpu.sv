// =============================================================================
// cgn_cov_vpu.sv
// Vector unit cover points
// =============================================================================

module cgn_cov_vpu
  import cgn_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     post_fire,
    input cgn_act_e post_act,
    input logic     post_residual,
    input logic     post_final,
    input logic     dw_fire,
    input logic     param_fire,
    input logic     logit_lane1,
    input logic     logit_bank1,
    input logic     sum_stall,
    input logic     pw_stall
);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_vpu_act_none :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      post_fire && !post_final && post_act == ActNone);
  cp_vpu_act_relu :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      post_fire && !post_final && post_act == ActRelu);
  cp_vpu_act_table :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      post_fire && !post_final && post_act == ActTable);
  cp_vpu_residual :
  cover property (@(posedge clk_i) disable iff (!rst_ni) post_fire && !post_final && post_residual);
  cp_vpu_final_layer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) post_fire && post_final);
  cp_vpu_depthwise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dw_fire);
  cp_vpu_param_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) param_fire);
  cp_vpu_logit_lane1_bank1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logit_lane1 && logit_bank1);
  cp_vpu_sum_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sum_stall);
  cp_vpu_write_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pw_stall);

endmodule

bind cgn_vpu cgn_cov_vpu u_cov_vpu (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .post_fire    (post_valid_i && post_ready_o),
    .post_act     (post_i.act),
    .post_residual(post_i.residual),
    .post_final   (post_i.final_layer),
    .dw_fire      (dw_valid_i && dw_ready_o),
    .param_fire   (param_valid_i && param_ready_o),
    .logit_lane1  (logit_valid_o && logit_lane_o != '0),
    .logit_bank1  (logit_bank_o),
    .sum_stall    (sum_valid_i && !sum_ready_o),
    .pw_stall     (pw_req_valid_o && !pw_req_ready_i)
);
