// =============================================================================
// cgn_seq_div.sv
// Serial restoring divider for layer geometry
// =============================================================================

module cgn_seq_div #(
  parameter int unsigned Width = 16
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             start_i,
  input  logic [Width-1:0] num_i,
  input  logic [Width-1:0] den_i,
  output logic             busy_o,
  output logic             done_o,
  output logic [Width-1:0] quot_o
);

  localparam int unsigned CntWidth = $clog2(Width + 1);

  logic                busy_q;
  logic                done_q;
  logic [CntWidth-1:0] left_q;
  logic [   Width-1:0] den_q;
  logic [   Width-1:0] quot_q;
  logic [   Width-1:0] rem_q;
  logic [     Width:0] rem_shift;
  logic [     Width:0] rem_diff;
  logic                fits;

  assign rem_shift = {rem_q, quot_q[Width-1]};
  assign rem_diff  = rem_shift - {1'b0, den_q};
  assign fits      = !rem_diff[Width];

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      left_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        left_q <= CntWidth'(Width);
      end else if (busy_q) begin
        left_q <= left_q - 1'b1;
        if (left_q == CntWidth'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quotient and remainder
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i && !busy_q) begin
      den_q  <= den_i;
      quot_q <= num_i;
      rem_q  <= '0;
    end else if (busy_q) begin
      quot_q <= {quot_q[Width-2:0], fits};
      rem_q  <= fits ? rem_diff[Width-1:0] : rem_shift[Width-1:0];
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quot_o = quot_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  a_den_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> den_i != '0);
`endif

endmodule
