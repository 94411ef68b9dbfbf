// =============================================================================
// cgn_beam_logadd.sv
// Two-stage interpolated log-add
// =============================================================================

module cgn_beam_logadd
  import cgn_beam_pkg::*;
#(
    parameter type         value_t       = score_t,
    parameter int unsigned FractionWidth = ScoreFraction,
    parameter int unsigned TableEntries  = ScoreTableEntries
) (
    input  logic   clk_i,
    input  logic   enable_i,
    input  value_t a_i,
    input  value_t b_i,
    output value_t sum_o
);

  // ---------------------------------------------------------------------------
  // Table geometry
  // ---------------------------------------------------------------------------
  // Both tables step 1/32 nat per entry. Entries stay below ln 2 and steps
  // below 1/64 nat, which sets the value and slope widths.
  localparam int unsigned Width = $bits(value_t);
  localparam int unsigned StepShift = 5;
  localparam int unsigned RemainderWidth = FractionWidth - StepShift;
  localparam int unsigned IndexWidth = $clog2(TableEntries);
  localparam int unsigned ValueWidth = FractionWidth;
  localparam int unsigned SlopeWidth = FractionWidth - StepShift - 1;
  localparam int unsigned BlockWidth = Width - RemainderWidth;
  localparam int unsigned ProductWidth = SlopeWidth + RemainderWidth;
  localparam int unsigned Rounding = 1 << (RemainderWidth - 1);

  typedef logic [Width-1:0] distance_t;
  typedef logic signed [Width+1:0] wide_t;

  localparam value_t Zero = value_t'({1'b1, {(Width - 1) {1'b0}}});
  localparam value_t Max = value_t'({1'b0, {(Width - 1) {1'b1}}});
  localparam wide_t TotalMax = wide_t'(Max);

  logic signed [           Width:0] a_minus_b;
  distance_t                        b_minus_a;
  logic                             a_is_high;
  value_t                           high;
  value_t                           low;
  distance_t                        distance;
  logic                             far;
  logic        [    IndexWidth-1:0] index;
  logic        [    ValueWidth-1:0] value;
  logic        [    SlopeWidth-1:0] slope;

  value_t                           high_q;
  logic        [    ValueWidth-1:0] value_q;
  logic        [    SlopeWidth-1:0] slope_q;
  logic        [RemainderWidth-1:0] remainder_q;
  logic                             bypass_q;
  // The low product bits are the rounded-off part of the correction
  // verilator lint_off UNUSEDSIGNAL
  logic        [  ProductWidth-1:0] product;
  // verilator lint_on UNUSEDSIGNAL
  logic        [    SlopeWidth-1:0] correction;
  wide_t                            total;
  value_t                           sum_q;

  // ---------------------------------------------------------------------------
  // Stage 1: order, distance, table read
  // ---------------------------------------------------------------------------
  // The table is read in this stage so that stage 2 holds only the small
  // multiply and the add, which keeps the log-add at two cycles.
  assign a_minus_b = (Width + 1)'(a_i) - (Width + 1)'(b_i);
  assign b_minus_a = distance_t'((Width + 1)'(b_i) - (Width + 1)'(a_i));
  assign a_is_high = !a_minus_b[Width];
  assign high = a_is_high ? a_i : b_i;
  assign low = a_is_high ? b_i : a_i;
  assign distance = a_is_high ? a_minus_b[Width-1:0] : b_minus_a;
  assign far = (distance[Width-1:RemainderWidth] >= BlockWidth'(TableEntries));
  assign index = distance[RemainderWidth+:IndexWidth];

  // Table select
  if (FractionWidth == ScoreFraction && TableEntries == ScoreTableEntries) begin : g_search_table
    cgn_beam_logadd_table u_table (
        .index_i(index),
        .value_o(value),
        .slope_o(slope)
    );
  end else if (FractionWidth == LogpFraction && TableEntries == LogpTableEntries) begin : g_softmax_table
    cgn_beam_softmax_table u_table (
        .index_i(index),
        .value_o(value),
        .slope_o(slope)
    );
  end else begin : g_no_table
    $error("cgn_beam_logadd: no table for this fraction width and length");
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q      <= high;
      value_q     <= value;
      slope_q     <= slope;
      remainder_q <= distance[RemainderWidth-1:0];
      bypass_q    <= (low == Zero) || far;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: interpolation and saturating add
  // ---------------------------------------------------------------------------
  assign product = ProductWidth'(slope_q) * ProductWidth'(remainder_q) + ProductWidth'(Rounding);
  assign correction = product[RemainderWidth+:SlopeWidth];
  assign total = wide_t'(high_q) + wide_t'({1'b0, value_q}) - wide_t'({1'b0, correction});

  // The correction never exceeds the entry, so the sum is never below the high
  // input and only the upper bound is clamped
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (bypass_q) begin
        sum_q <= high_q;
      end else if (total > TotalMax) begin
        sum_q <= Max;
      end else begin
        sum_q <= value_t'(total[Width-1:0]);
      end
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
