// =============================================================================
// cgn_cov_vpu_dw.sv
// Depthwise requantizer cover points
// =============================================================================

module cgn_cov_vpu_dw
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          rq_valid,
    input logic [$clog2(Cfg.ArrayDim):0] rq_lanes
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned CountWidth = $clog2(Dim) + 1;

  // ---------------------------------------------------------------------------
  // Requantizer arms
  // ---------------------------------------------------------------------------
  // As in the pointwise lanes, the arms are read at the shift stage of each
  // lane, for a quad step at that stage and a lane below the step's lane count
  logic [Dim-1:0] rq_live;
  logic [Dim-1:0] rq_high8;
  logic [Dim-1:0] rq_low8;
  logic [Dim-1:0] rq_zero_shift;

  for (genvar lane = 0; lane < Dim; lane++) begin : g_lane
    assign rq_live[lane]       = CountWidth'(lane) < rq_lanes;
    assign rq_high8[lane]      = cgn_vpu_dw.g_lane[lane].u_lane.u_lane.shifted > 127;
    assign rq_low8[lane]       = cgn_vpu_dw.g_lane[lane].u_lane.u_lane.shifted < -128;
    assign rq_zero_shift[lane] = cgn_vpu_dw.g_lane[lane].u_lane.u_lane.k3 == '0;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_vpu_dw_sat8_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rq_valid && |(rq_live & rq_high8));
  cp_vpu_dw_sat8_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rq_valid && |(rq_live & rq_low8));
  cp_vpu_dw_shift_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rq_valid && |(rq_live & rq_zero_shift));

endmodule

bind cgn_vpu_dw cgn_cov_vpu_dw #(
    .Cfg(Cfg)
) u_cov_vpu_dw (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rq_valid(u_out.emit_valid_q[VpuLaneLatency-3]),
    .rq_lanes(u_out.emit_lanes_q[VpuLaneLatency-3])
);
