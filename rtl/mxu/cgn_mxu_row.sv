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
  input  logic                              rst_ni,
  input  logic                              feed_bank_i,
  input  logic [                       7:0] feed_value_i,
  input  logic                              wgt_valid_i,
  input  logic                              wgt_bank_i,
  input  logic [  $clog2(Cfg.ArrayDim)-1:0] wgt_index_i,
  input  logic [        Cfg.ArrayDim*8-1:0] wgt_data_i,
  output logic                              wgt_valid_o,
  output logic                              wgt_bank_o,
  output logic [  $clog2(Cfg.ArrayDim)-1:0] wgt_index_o,
  output logic [        Cfg.ArrayDim*8-1:0] wgt_data_o,
  input  logic [Cfg.ArrayDim*PsumWidth-1:0] psum_i,
  output logic [Cfg.ArrayDim*PsumWidth-1:0] psum_o
);

  // Rows share one model in simulation, which keeps the build small
  /*verilator no_inline_module*/

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned ProdWidth = 16;
  localparam int unsigned IndexWidth = $clog2(Dim);

  typedef struct packed {
    logic              bank;
    logic signed [7:0] value;
  } operand_t;

  operand_t                     operand_q    [Dim];
  logic signed [           7:0] weight_q     [  2] [Dim];
  logic signed [ ProdWidth-1:0] product_q    [Dim];
  logic signed [ PsumWidth-1:0] psum_q       [Dim];

  // ---------------------------------------------------------------------------
  // Weight chain
  // ---------------------------------------------------------------------------
  // Tile rows pass down the array one row per cycle with a row count that
  // drops by one at every row, and the row that receives a count of zero
  // keeps the word. Row r is written r + 1 cycles after the loader, which is
  // exactly in time for the first vector of the bank in the last row.
  logic                         load_valid_q;
  logic                         load_bank_q;
  logic        [IndexWidth-1:0] load_index_q;
  logic        [     8*Dim-1:0] load_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= wgt_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    load_bank_q  <= wgt_bank_i;
    load_index_q <= wgt_index_i - 1'b1;
    load_data_q  <= wgt_data_i;
  end

  assign wgt_valid_o = load_valid_q;
  assign wgt_bank_o  = load_bank_q;
  assign wgt_index_o = load_index_q;
  assign wgt_data_o  = load_data_q;

  // ---------------------------------------------------------------------------
  // Weights and operands
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < Dim; col++) begin
      if (load_valid_q && (load_index_q == '1)) begin
        weight_q[load_bank_q][col] <= load_data_q[8*col+:8];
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
