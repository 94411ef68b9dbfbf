// =============================================================================
// cgn_beam_softmax_logadd.sv
// Two-stage interpolated Q5.13 log-add
// =============================================================================

module cgn_beam_softmax_logadd
  import cgn_beam_pkg::*;
(
    input  logic  clk_i,
    input  logic  enable_i,
    input  logp_t a_i,
    input  logp_t b_i,
    output logp_t sum_o
);

  localparam int unsigned DistanceWidth = LogpWidth;
  localparam int unsigned FractionWidth = 8;
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned ValueWidth = 13;
  localparam int unsigned SlopeWidth = 7;
  localparam int unsigned ProductWidth = SlopeWidth + FractionWidth;
  localparam int unsigned Rounding = 1 << (FractionWidth - 1);

  typedef logic [DistanceWidth-1:0] distance_t;

  logic signed [      LogpWidth:0] a_minus_b;
  distance_t                       b_minus_a;
  logic                            a_is_high;
  logp_t                           high;
  logp_t                           low;
  distance_t                       distance;
  logic                            far;
  logic        [   IndexWidth-1:0] index;
  logic        [   ValueWidth-1:0] value;
  logic        [   SlopeWidth-1:0] slope;

  logp_t                           high_q;
  logic        [   ValueWidth-1:0] value_q;
  logic        [   SlopeWidth-1:0] slope_q;
  logic        [FractionWidth-1:0] fraction_q;
  logic                            bypass_q;
  // The low product bits are the rounded-off part of the correction
  // verilator lint_off UNUSEDSIGNAL
  logic        [ ProductWidth-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  logic        [   SlopeWidth-1:0] correction;
  logp_t                           sum_q;

  // ---------------------------------------------------------------------------
  // Stage 1: order, distance, table read
  // ---------------------------------------------------------------------------
  // The table is read in this stage so that stage 2 holds only the 7x8 multiply and
  // the add, which keeps the log-add at two cycles.
  assign a_minus_b = (LogpWidth + 1)'(a_i) - (LogpWidth + 1)'(b_i);
  assign b_minus_a = distance_t'((LogpWidth + 1)'(b_i) - (LogpWidth + 1)'(a_i));
  assign a_is_high = !a_minus_b[LogpWidth];
  assign high = a_is_high ? a_i : b_i;
  assign low = a_is_high ? b_i : a_i;
  assign distance = a_is_high ? a_minus_b[DistanceWidth-1:0] : b_minus_a;
  assign far = (distance[DistanceWidth-1:FractionWidth+IndexWidth] != '0);
  assign index = distance[FractionWidth+:IndexWidth];

  cgn_beam_softmax_table u_table (
      .index_i(index),
      .value_o(value),
      .slope_o(slope)
  );

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q     <= high;
      value_q    <= value;
      slope_q    <= slope;
      fraction_q <= distance[FractionWidth-1:0];
      bypass_q   <= (low == LogZero) || far;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: interpolation and saturating add
  // ---------------------------------------------------------------------------
  assign product = ProductWidth'(slope_q) * ProductWidth'(fraction_q) + ProductWidth'(Rounding);
  assign correction = product[FractionWidth+:SlopeWidth];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      sum_q <= bypass_q ? high_q : sat_logp(
          logp_wide_t'(high_q) + logp_wide_t'({1'b0, value_q}) - logp_wide_t'({1'b0, correction}));
    end
  end

  assign sum_o = sum_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The correction never exceeds the step, so the result never falls below the high input
  a_correction_range :
  assert property (@(posedge clk_i) correction <= slope_q);
`endif

endmodule
