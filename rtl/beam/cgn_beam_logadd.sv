// =============================================================================
// cgn_beam_logadd.sv
// Two-stage table-driven Q5.10 log-add
// =============================================================================

module cgn_beam_logadd
  import cgn_beam_pkg::*;
(
    input  logic  clk_i,
    input  logic  enable_i,
    input  logp_t a_i,
    input  logp_t b_i,
    output logp_t sum_o
);

  localparam int unsigned IndexWidth = 8;
  localparam int unsigned ShiftBits = 5;
  localparam int unsigned CorrWidth = 10;

  logic signed [   LogpWidth:0] a_minus_b;
  logic signed [   LogpWidth:0] b_minus_a;
  logic                         a_is_high;
  logp_t                        high;
  logp_t                        low;
  // The low bits of the distance select within one table step
  // verilator lint_off UNUSEDSIGNAL
  logic        [   LogpWidth:0] distance;
  // verilator lint_on UNUSEDSIGNAL
  logic        [IndexWidth-1:0] index;

  logp_t                        high_q;
  logic        [IndexWidth-1:0] index_q;
  logic                         bypass_q;
  logic        [ CorrWidth-1:0] correction;
  logp_t                        sum_q;

  // ---------------------------------------------------------------------------
  // Stage 1: order, distance, table index
  // ---------------------------------------------------------------------------
  assign a_minus_b = (LogpWidth + 1)'(a_i) - (LogpWidth + 1)'(b_i);
  assign b_minus_a = (LogpWidth + 1)'(b_i) - (LogpWidth + 1)'(a_i);
  assign a_is_high = !a_minus_b[LogpWidth];
  assign high = a_is_high ? a_i : b_i;
  assign low = a_is_high ? b_i : a_i;
  assign distance = a_is_high ? a_minus_b : b_minus_a;
  assign index     = (distance[LogpWidth:ShiftBits+IndexWidth] != '0) ? '1
                                                                       : distance[ShiftBits+:IndexWidth];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q   <= high;
      index_q  <= index;
      bypass_q <= (low == LogZero);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: correction and saturating add
  // ---------------------------------------------------------------------------
  cgn_beam_logadd_table u_table (
      .index_i(index_q),
      .value_o(correction)
  );

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      sum_q <= bypass_q ? high_q :
          sat_logp(logp_wide_t'(high_q) + logp_wide_t'({1'b0, correction}));
    end
  end

  assign sum_o = sum_q;

endmodule
