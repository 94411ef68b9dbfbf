// =============================================================================
// cgn_mxu_array.sv
// Weight-stationary INT8 systolic array with skew and de-skew
// =============================================================================

module cgn_mxu_array
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
  parameter int unsigned PsumWidth = $clog2(Cfg.ArrayDim) + 16
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic [        Cfg.ArrayDim*8-1:0] in_vec_i,
  input  logic                              in_bank_i,
  input  logic                              wgt_we_i,
  input  logic                              wgt_bank_i,
  input  logic [  $clog2(Cfg.ArrayDim)-1:0] wgt_row_i,
  input  logic [        Cfg.ArrayDim*8-1:0] wgt_data_i,
  output logic [Cfg.ArrayDim*PsumWidth-1:0] psum_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned RowWidth = $clog2(Dim);
  localparam int unsigned RowPsum = Dim * PsumWidth;

  // Each operand carries the weight bank it multiplies with, so the swap to
  // the next tile moves through the array with the first vector of a pass.
  typedef struct packed {
    logic              bank;
    logic signed [7:0] value;
  } operand_t;

  typedef struct packed {
    logic                valid;
    logic                bank;
    logic [RowWidth-1:0] index;
    logic [Dim*8-1:0]    data;
  } load_t;

  operand_t               feed    [Dim];
  logic     [RowPsum-1:0] row_psum[Dim];
  // verilator lint_off UNUSEDSIGNAL
  // The last row passes its tile word to no one
  load_t                  row_load[Dim];
  // verilator lint_on UNUSEDSIGNAL
  logic     [RowPsum-1:0] bottom;

  // ---------------------------------------------------------------------------
  // Input skew, row r delayed by r cycles
  // ---------------------------------------------------------------------------
  assign feed[0] = '{bank: in_bank_i, value: in_vec_i[7:0]};

  for (genvar row = 1; row < Dim; row++) begin : g_skew
    operand_t chain_q[row];

    always_ff @(posedge clk_i) begin
      chain_q[0] <= '{bank: in_bank_i, value: in_vec_i[8*row+:8]};
      for (int stage = 1; stage < row; stage++) begin
        chain_q[stage] <= chain_q[stage-1];
      end
    end

    assign feed[row] = chain_q[row-1];
  end

  // ---------------------------------------------------------------------------
  // Processing elements, partial sums and tile rows flow down the columns
  // ---------------------------------------------------------------------------
  for (genvar row = 0; row < Dim; row++) begin : g_row
    logic  [RowPsum-1:0] psum_in;
    load_t               load_in;

    if (row == 0) begin : g_top
      assign psum_in = '0;
      assign load_in = '{valid: wgt_we_i, bank: wgt_bank_i, index: wgt_row_i, data: wgt_data_i};
    end else begin : g_chain
      assign psum_in = row_psum[row-1];
      assign load_in = row_load[row-1];
    end

    cgn_mxu_row #(
      .Cfg      (Cfg),
      .PsumWidth(PsumWidth)
    ) u_row (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .feed_bank_i (feed[row].bank),
      .feed_value_i(feed[row].value),
      .wgt_valid_i (load_in.valid),
      .wgt_bank_i  (load_in.bank),
      .wgt_index_i (load_in.index),
      .wgt_data_i  (load_in.data),
      .wgt_valid_o (row_load[row].valid),
      .wgt_bank_o  (row_load[row].bank),
      .wgt_index_o (row_load[row].index),
      .wgt_data_o  (row_load[row].data),
      .psum_i      (psum_in),
      .psum_o      (row_psum[row])
    );
  end

  // ---------------------------------------------------------------------------
  // Output de-skew, column c delayed by Dim-1-c cycles
  // ---------------------------------------------------------------------------
  assign bottom                               = row_psum[Dim-1];
  assign psum_o[PsumWidth*(Dim-1)+:PsumWidth] = bottom[PsumWidth*(Dim-1)+:PsumWidth];

  for (genvar col = 0; col < Dim - 1; col++) begin : g_deskew
    localparam int unsigned Delay = Dim - 1 - col;

    logic signed [PsumWidth-1:0] chain_q[Delay];

    always_ff @(posedge clk_i) begin
      chain_q[0] <= bottom[PsumWidth*col+:PsumWidth];
      for (int stage = 1; stage < Delay; stage++) begin
        chain_q[stage] <= chain_q[stage-1];
      end
    end

    assign psum_o[PsumWidth*col+:PsumWidth] = chain_q[Delay-1];
  end

endmodule
