// =============================================================================
// cgn_vpu_dw_lane.sv
// Four depthwise MACs and requantization of one channel
// =============================================================================

module cgn_vpu_dw_lane
  import cgn_pkg::*;
#(
  parameter int unsigned Steps     = 4,
  parameter int unsigned DaccWidth = 19
) (
  input  logic                      clk_i,
  input  logic        [  Steps-1:0] mask_i,
  input  logic        [Steps*8-1:0] x_i,
  input  logic signed [        7:0] weight_i,
  input  logic                      acc_en_i,
  input  logic                      acc_first_i,
  input  logic                      acc_last_i,
  input  logic                      shift_i,
  input  logic signed [       31:0] bias_i,
  input  logic        [       15:0] mult_i,
  input  logic        [        5:0] rq_shift_i,
  output logic signed [        7:0] value_o
);

  // Fifteen products of -128 x -128 sum to 245,760, inside 19 bits
  typedef logic signed [DaccWidth-1:0] dacc_t;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // The products load in every cycle, because the accumulators take them only
  // with acc_en_i. Masked steps multiply a zero operand.
  logic signed [15:0] product_q[Steps];

  for (genvar step = 0; step < Steps; step++) begin : g_product
    logic signed [7:0] x;

    assign x = mask_i[step] ? $signed(x_i[8*step+:8]) : 8'sd0;

    always_ff @(posedge clk_i) begin
      product_q[step] <= x * weight_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators and output shift register
  // ---------------------------------------------------------------------------
  dacc_t acc_q [Steps];
  dacc_t hold_q[Steps];
  dacc_t sum   [Steps];

  for (genvar step = 0; step < Steps; step++) begin : g_sum
    assign sum[step] = (acc_first_i ? dacc_t'(0) : acc_q[step]) + DaccWidth'(product_q[step]);
  end

  // A finished quad replaces the shift register. The previous quad has left
  // it by then, because quads start at least Steps cycles apart.
  always_ff @(posedge clk_i) begin
    if (acc_en_i) begin
      for (int step = 0; step < Steps; step++) begin
        acc_q[step] <= sum[step];
      end
    end
    if (acc_en_i && acc_last_i) begin
      for (int step = 0; step < Steps; step++) begin
        hold_q[step] <= sum[step];
      end
    end else if (shift_i) begin
      for (int step = 0; step < Steps - 1; step++) begin
        hold_q[step] <= hold_q[step+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requantization
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Depthwise results never leave as logits or look up a table
  logic [15:0] logit;
  logic [ 4:0] table_addr;
  // verilator lint_on UNUSEDSIGNAL

  cgn_vpu_lane #(
    .StageParams(1'b0)
  ) u_lane (
    .clk_i       (clk_i),
    .acc_i       (32'(hold_q[0])),
    .bias_i      (bias_i),
    .mult_i      (mult_i),
    .shift_i     (rq_shift_i),
    .relu_i      (1'b0),
    .table_en_i  (1'b0),
    .table_addr_o(table_addr),
    .table_word_i('0),
    .residual_i  (1'b0),
    .res_i       (8'sd0),
    .value_o     (value_o),
    .logit_o     (logit)
  );

endmodule
