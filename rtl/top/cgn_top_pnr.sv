// =============================================================================
// cgn_top_pnr.sv
// Top level in the place-and-route configuration
// =============================================================================

module cgn_top_pnr
  import cgn_pkg::*;
  import cgn_axi_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  output cgn_axi_req_t  axi_req_o,
  input  cgn_axi_rsp_t  axi_rsp_i,
  input  cgn_lite_req_t reg_req_i,
  output cgn_lite_rsp_t reg_rsp_o,
  output logic          irq_o
);

  cgn_top #(
    .Cfg       (CgnPnrCfg),
    .axi_req_t (cgn_axi_req_t),
    .axi_rsp_t (cgn_axi_rsp_t),
    .reg_req_t (cgn_lite_req_t),
    .reg_rsp_t (cgn_lite_rsp_t)
  ) u_top (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .axi_req_o (axi_req_o),
    .axi_rsp_i (axi_rsp_i),
    .reg_req_i (reg_req_i),
    .reg_rsp_o (reg_rsp_o),
    .irq_o     (irq_o)
  );

endmodule
