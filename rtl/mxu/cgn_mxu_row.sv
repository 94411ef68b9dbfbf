// =============================================================================
// cgn_mxu_row.sv
// One row of processing elements of the systolic array
// =============================================================================

module cgn_mxu_row
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
  parameter int unsigned PsumWidth = $clog2(Cfg.ArrayDim) + 16
) (
  input  logic                              clk_i,
  input  logic                              feed_bank_i,
  input  logic [                       7:0] feed_value_i,
  input  logic                              wgt_we_i,
  input  logic                              wgt_bank_i,
  input  logic [        Cfg.ArrayDim*8-1:0] wgt_data_i,
  input  logic [Cfg.ArrayDim*PsumWidth-1:0] psum_i,
  output logic [Cfg.ArrayDim*PsumWidth-1:0] psum_o
);

  // Rows share one model in simulation, which keeps the build small
  /*verilator no_inline_module*/

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned ProdWidth = 16;

  typedef struct packed {
    logic              bank;
    logic signed [7:0] value;
  } operand_t;

  operand_t                    operand_q[Dim];
  logic signed [          7:0] weight_q [  2] [Dim];
  logic signed [ProdWidth-1:0] product_q[Dim];
  logic signed [PsumWidth-1:0] psum_q   [Dim];

  // ---------------------------------------------------------------------------
  // Weights and operands
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < Dim; col++) begin
      if (wgt_we_i) begin
        weight_q[wgt_bank_i][col] <= wgt_data_i[8*col+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    operand_q[0] <= '{bank: feed_bank_i, value: feed_value_i};
    for (int col = 1; col < Dim; col++) begin
      operand_q[col] <= operand_q[col-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < Dim; col++) begin
      product_q[col] <= operand_q[col].value * weight_q[operand_q[col].bank][col];
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < Dim; col++) begin
      psum_q[col] <= $signed(psum_i[PsumWidth*col+:PsumWidth]) + PsumWidth'(product_q[col]);
    end
  end

  always_comb begin
    for (int col = 0; col < Dim; col++) begin
      psum_o[PsumWidth*col+:PsumWidth] = psum_q[col];
    end
  end

endmodule
