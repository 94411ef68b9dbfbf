// =============================================================================
// cgn_cov_sig.sv
// Signal normalizer cover points
// =============================================================================

module cgn_cov_sig
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               chunk_fire,
    input sample_cnt_t        chunk_samples,
    input logic               norm_valid_o,
    input logic               norm_floor_hit,
    input logic        [15:0] norm_saturations,
    input logic        [15:0] norm_mad,
    input logic               smp_rsp_error,
    input logic               in_stall
);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_sig_one_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_fire && chunk_samples == sample_cnt_t'(1));
  cp_sig_two_samples :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_fire && chunk_samples == sample_cnt_t'(2));
  cp_sig_max_samples :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_fire && chunk_samples == sample_cnt_t'(Cfg.MaxSamples));
  cp_sig_floor_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) norm_valid_o && norm_floor_hit);
  cp_sig_mad_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) norm_valid_o && norm_mad == '0);
  cp_sig_saturation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) norm_valid_o && norm_saturations != '0);
  cp_sig_sample_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) smp_rsp_error);
  cp_sig_input_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_stall);

endmodule

bind cgn_sig cgn_cov_sig #(
    .Cfg(Cfg)
) u_cov_sig (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .chunk_fire      (chunk_valid_i && chunk_ready_o),
    .chunk_samples   (chunk_i.samples),
    .norm_valid_o    (norm_valid_o),
    .norm_floor_hit  (norm_o.floor_hit),
    .norm_saturations(norm_o.saturations),
    .norm_mad        (norm_o.mad),
    .smp_rsp_error   (smp_rsp_valid_i && smp_rsp_ready_o && smp_rsp_i.err),
    .in_stall        (in_valid_o && !in_ready_i)
);
