// =============================================================================
// cgn_beam_logadd.sv
// Two-stage interpolated Q5.16 log-add
// =============================================================================

module cgn_beam_logadd
  import cgn_beam_pkg::*;
(
    input  logic   clk_i,
    input  logic   enable_i,
    input  score_t a_i,
    input  score_t b_i,
    output score_t sum_o
);

  localparam int unsigned DistanceWidth = ScoreWidth;
  localparam int unsigned FractionWidth = 11;
  localparam int unsigned IndexWidth = 9;
  localparam int unsigned ValueWidth = 16;
  localparam int unsigned SlopeWidth = 10;
  localparam int unsigned TableEntries = 384;
  localparam int unsigned BlockWidth = DistanceWidth - FractionWidth;
  localparam int unsigned ProductWidth = SlopeWidth + FractionWidth;
  localparam int unsigned Rounding = 1 << (FractionWidth - 1);

  typedef logic [DistanceWidth-1:0] distance_t;

  logic signed [     ScoreWidth:0] a_minus_b;
  distance_t                       b_minus_a;
  logic                            a_is_high;
  score_t                          high;
  score_t                          low;
  distance_t                       distance;
  logic                            far;
  logic        [   IndexWidth-1:0] index;
  logic        [   ValueWidth-1:0] value;
  logic        [   SlopeWidth-1:0] slope;

  score_t                          high_q;
  logic        [   ValueWidth-1:0] value_q;
  logic        [   SlopeWidth-1:0] slope_q;
  logic        [FractionWidth-1:0] fraction_q;
  logic                            bypass_q;
  // The low product bits are the rounded-off part of the correction
  // verilator lint_off UNUSEDSIGNAL
  logic        [ ProductWidth-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  logic        [   SlopeWidth-1:0] correction;
  score_t                          sum_q;

  // ---------------------------------------------------------------------------
  // Stage 1: order, distance, table read
  // ---------------------------------------------------------------------------
  // The table is read in this stage so that stage 2 holds only the 10x11 multiply and
  // the add, which keeps the log-add at two cycles.
  assign a_minus_b = (ScoreWidth + 1)'(a_i) - (ScoreWidth + 1)'(b_i);
  assign b_minus_a = distance_t'((ScoreWidth + 1)'(b_i) - (ScoreWidth + 1)'(a_i));
  assign a_is_high = !a_minus_b[ScoreWidth];
  assign high = a_is_high ? a_i : b_i;
  assign low = a_is_high ? b_i : a_i;
  assign distance = a_is_high ? a_minus_b[DistanceWidth-1:0] : b_minus_a;
  assign far = (distance[DistanceWidth-1:FractionWidth] >= BlockWidth'(TableEntries));
  assign index = distance[FractionWidth+:IndexWidth];

  cgn_beam_logadd_table u_table (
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
      bypass_q   <= (low == ScoreZero) || far;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: interpolation and saturating add
  // ---------------------------------------------------------------------------
  assign product = ProductWidth'(slope_q) * ProductWidth'(fraction_q) + ProductWidth'(Rounding);
  assign correction = product[FractionWidth+:SlopeWidth];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      sum_q <= bypass_q ? high_q : sat_score(score_wide_t'(high_q) + score_wide_t'({1'b0, value_q})
                                             - score_wide_t'({1'b0, correction}));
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
