// =============================================================================
// cgn_cov_mxu.sv
// Systolic array cover points
// =============================================================================

module cgn_cov_mxu
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       pass_fire,
    input logic       pass_first,
    input logic       pass_last,
    input logic [9:0] pass_count,
    input logic       vec_stall,
    input logic       tile_stall,
    input logic       sum_stall
);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_mxu_single_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_fire && pass_first && pass_last);
  cp_mxu_accumulate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_fire && !pass_first);
  cp_mxu_full_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pass_fire && 32'(pass_count) == Cfg.AccDepth);
  cp_mxu_one_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_fire && pass_count == 10'd1);
  cp_mxu_vector_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vec_stall);
  cp_mxu_tile_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tile_stall);
  cp_mxu_sum_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sum_stall);

endmodule

bind cgn_mxu cgn_cov_mxu #(
    .Cfg(Cfg)
) u_cov_mxu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pass_fire (pass_valid_i && pass_ready_o),
    .pass_first(pass_i.first),
    .pass_last (pass_i.last),
    .pass_count(pass_i.count),
    .vec_stall (vec_valid_i && !vec_ready_o),
    .tile_stall(tile_row_valid_i && !tile_row_ready_o),
    .sum_stall (sum_valid_o && !sum_ready_i)
);
