// =============================================================================
// cgn_cov_vpu.sv
// Vector unit cover points
// =============================================================================

module cgn_cov_vpu
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           post_fire,
    input cgn_act_e       post_act,
    input logic           post_residual,
    input logic           post_final,
    input logic           dw_fire,
    input logic           param_fire,
    input logic           logit_lane1,
    input logic           logit_bank1,
    input logic           sum_stall,
    input logic           pw_stall,
    input logic           rq_valid,
    input logic           rq_final,
    input logic     [3:0] rq_group,
    input logic     [8:0] rq_cout
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned ByteWidth = $clog2(Dim);

  // ---------------------------------------------------------------------------
  // Requantizer arms
  // ---------------------------------------------------------------------------
  // The saturation and zero-shift arms sit in functions of cgn_vpu_lane, whose
  // line counters Verilator folds away, so each lane's shift stage is read
  // here. A lane counts only for a vector at that stage and a live channel.
  logic [Dim-1:0] rq_live;
  logic [Dim-1:0] rq_high8;
  logic [Dim-1:0] rq_low8;
  logic [Dim-1:0] rq_high16;
  logic [Dim-1:0] rq_low16;
  logic [Dim-1:0] rq_zero_shift;

  for (genvar lane = 0; lane < Dim; lane++) begin : g_lane
    assign rq_live[lane]       = (9'(lane) + 9'({rq_group, ByteWidth'(0)})) < rq_cout;
    assign rq_high8[lane]      = cgn_vpu.g_lane[lane].u_lane.shifted > 127;
    assign rq_low8[lane]       = cgn_vpu.g_lane[lane].u_lane.shifted < -128;
    assign rq_high16[lane]     = cgn_vpu.g_lane[lane].u_lane.shifted > 32767;
    assign rq_low16[lane]      = cgn_vpu.g_lane[lane].u_lane.shifted < -32768;
    assign rq_zero_shift[lane] = cgn_vpu.g_lane[lane].u_lane.k3 == '0;
  end

  // ---------------------------------------------------------------------------
  // Residual add arms
  // ---------------------------------------------------------------------------
  // The residual stage, two stages after the shift stage, gives sat8(y + r)
  // of the activated value y and the residual byte r (Interface Specification,
  // section 8.3). y is rebuilt here from the value entering saturation and the
  // lane's ReLU input at the shift stage and its table word one stage later,
  // and the live lanes of a non-final vector follow it to the residual stage.
  // A lane counts while its residual input is set there.
  logic [Dim-1:0] rs_live;
  logic [Dim-1:0] rs_live_q;
  logic [Dim-1:0] rs_live_qq;
  logic [Dim-1:0] rs_high8;
  logic [Dim-1:0] rs_low8;

  assign rs_live = (rq_valid && !rq_final) ? rq_live : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_live_q  <= '0;
      rs_live_qq <= '0;
    end else begin
      rs_live_q  <= rs_live;
      rs_live_qq <= rs_live_q;
    end
  end

  for (genvar lane = 0; lane < Dim; lane++) begin : g_res
    logic signed [7:0] sat_value;
    logic signed [7:0] act_value;
    logic signed [7:0] act_q;
    logic        [2:0] entry_q;
    logic signed [7:0] table_value;
    logic signed [7:0] res_operand_q;
    logic signed [7:0] res_byte;

    assign sat_value = rq_high8[lane] ? 8'sd127 : rq_low8[lane] ? 8'sh80 :
                       8'(cgn_vpu.g_lane[lane].u_lane.shifted);
    assign act_value = (cgn_vpu.g_lane[lane].u_lane.relu_i && sat_value < 0) ? 8'sd0 : sat_value;

    // The table word is read at the saturated value, and its byte is picked one cycle later
    assign table_value = cgn_vpu.g_lane[lane].u_lane.table_word_i[8*entry_q+:8];
    assign res_byte    = cgn_vpu.g_lane[lane].u_lane.res_i;

    always_ff @(posedge clk_i) begin
      act_q         <= act_value;
      entry_q       <= sat_value[2:0];
      res_operand_q <= cgn_vpu.g_lane[lane].u_lane.table_en_i ? table_value : act_q;
    end

    assign rs_high8[lane] = cgn_vpu.g_lane[lane].u_lane.residual_i &&
                            (int'(res_operand_q) + int'(res_byte) > 127);
    assign rs_low8[lane]  = cgn_vpu.g_lane[lane].u_lane.residual_i &&
                            (int'(res_operand_q) + int'(res_byte) < -128);
  end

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
  cp_vpu_sat8_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rq_valid && !rq_final && |(rq_live & rq_high8));
  cp_vpu_sat8_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rq_valid && !rq_final && |(rq_live & rq_low8));
  cp_vpu_sat16_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rq_valid && rq_final && |(rq_live & rq_high16));
  cp_vpu_sat16_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rq_valid && rq_final && |(rq_live & rq_low16));
  cp_vpu_shift_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rq_valid && |(rq_live & rq_zero_shift));
  cp_vpu_res_sat_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(rs_live_qq & rs_high8));
  cp_vpu_res_sat_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(rs_live_qq & rs_low8));

endmodule

bind cgn_vpu cgn_cov_vpu #(
    .Cfg(Cfg)
) u_cov_vpu (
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
    .pw_stall     (pw_req_valid_o && !pw_req_ready_i),
    .rq_valid     (tag_q[ReluStage].valid && !tag_q[ReluStage].tail),
    .rq_final     (tag_q[ReluStage].final_layer),
    .rq_group     (tag_q[ReluStage].group),
    .rq_cout      (tag_q[ReluStage].cout)
);
