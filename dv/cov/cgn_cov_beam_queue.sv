// =============================================================================
// cgn_cov_beam_queue.sv
// Survivor queue cover points
// =============================================================================

module cgn_cov_beam_queue
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic                   cand_fire,
    input logic                   merging,
    input logic [Cfg.MaxBeam-1:0] valid_o,
    input logic [  BeamWidth-1:0] width_i
);

  logic full;

  always_comb begin
    full = 1'b1;
    for (int position = 0; position < int'(Cfg.MaxBeam); position++) begin
      if (position < int'(width_i)) full &= valid_o[position];
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_queue_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(merging));
  cp_queue_offer_when_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cand_fire && !clear_i && full && width_i > BeamWidth'(1));
  cp_queue_full_at_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_o);

endmodule

bind cgn_beam_queue cgn_cov_beam_queue #(
    .Cfg(Cfg)
) u_cov_beam_queue (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .clear_i  (clear_i),
    .cand_fire(cand_valid_i && cand_ready_o),
    .merging  (!cand_ready_o),
    .valid_o  (valid_o),
    .width_i  (width_i)
);
