// =============================================================================
// cgn_sig_recip.sv
// Shift-subtract reciprocal of the MAD divisor
// =============================================================================

module cgn_sig_recip #(
  parameter int unsigned DivWidth = 16,
  parameter int unsigned NumShift = 24
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                start_i,
  input  logic [DivWidth-1:0] divisor_i,
  output logic                done_o,
  output logic [NumShift:0]   quotient_o
);

  localparam int unsigned QuotWidth = NumShift + 1;
  localparam int unsigned RemWidth  = DivWidth + 1;
  localparam int unsigned BitWidth  = $clog2(QuotWidth);

  // Restoring division of 2^NumShift, one quotient bit per cycle from the top
  logic                 busy_q;
  logic [BitWidth-1:0]  bit_q;
  logic [DivWidth-1:0]  rem_q;
  logic [RemWidth-1:0]  rem_shift;
  logic [RemWidth:0]    rem_diff;
  logic [DivWidth-1:0]  divisor_q;
  logic [QuotWidth-1:0] quot_q;

  assign rem_shift = {rem_q, (bit_q == BitWidth'(NumShift))};
  assign rem_diff  = {1'b0, rem_shift} - {2'b00, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      bit_q  <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        bit_q  <= BitWidth'(NumShift);
      end else if (busy_q) begin
        bit_q <= bit_q - 1'b1;
        if (bit_q == '0) begin
          busy_q <= 1'b0;
          done_o <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      divisor_q <= divisor_i;
      rem_q     <= '0;
      quot_q    <= '0;
    end else if (busy_q) begin
      if (!rem_diff[RemWidth]) begin
        rem_q <= rem_diff[DivWidth-1:0];
      end else begin
        rem_q <= rem_shift[DivWidth-1:0];
      end
      quot_q <= {quot_q[QuotWidth-2:0], !rem_diff[RemWidth]};
    end
  end

  assign quotient_o = quot_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_divisor_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> divisor_i != '0);

  a_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
`endif

endmodule
