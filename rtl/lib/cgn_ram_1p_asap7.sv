// =============================================================================
// cgn_ram_1p_asap7.sv
// Single-port RAM mapped onto ASAP7 fakeram macros
// =============================================================================

// Arrays of up to FlopLimit bits stay as flops. Larger arrays are tiled from
// the one single-port macro below that gives the smallest total footprint,
// rows of tiles in depth and columns in width. The footprint is the LEF
// outline grown by the 2 um placement halo on every side, so a few large
// macros win over many small ones of equal bit area.
//
//   Index  Macro             Words  Bits  Footprint (um2)
//   0      fakeram7_256x256    256   256             3278
//   1      fakeram7_64x256      64   256             1892
//   2      fakeram7_128x64     128    64              530
//   3      fakeram7_256x32     256    32              569
//   4      fakeram7_256x34     256    34              595
//   5      fakeram7_2048x39   2048    39             4151
//   6      fakeram7_64x21       64    21              145
//   7      fakeram7_64x25       64    25              171
//   8      fakeram7_64x28       64    28              186
//
// On a tie the lower index wins. The arrays of the design map as follows.
//
//   Array              Width x Depth   Place-and-route      Default
//   cgn_mtab program     256 x 32      10 x 64x28           10 x 64x28
//   cgn_spad bank        128 x 256      4 x 128x64
//   cgn_spad bank        512 x 1024                          8 x 256x256

module cgn_ram_1p_asap7 #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 256
) (
  input  logic                     clk_i,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(Depth)-1:0] addr_i,
  input  logic [        Width-1:0] wdata_i,
  output logic [        Width-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumMacros = 9;
  localparam int unsigned AddrWidth = $clog2(Depth);

  localparam int unsigned MacroWords     [NumMacros] = '{256, 64, 128, 256, 256, 2048, 64, 64, 64};
  localparam int unsigned MacroBits      [NumMacros] = '{256, 256, 64, 32, 34, 39, 21, 25, 28};
  localparam int unsigned MacroFootprint [NumMacros] = '{3278, 1892, 530, 569, 595, 4151, 145, 171, 186};
  // verilog_format: on

  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    int unsigned best_cost = 0;
    for (int unsigned i = 0; i < NumMacros; i++) begin
      int unsigned rows = (Depth + MacroWords[i] - 1) / MacroWords[i];
      int unsigned cols = (Width + MacroBits[i] - 1) / MacroBits[i];
      int unsigned cost = rows * cols * MacroFootprint[i];
      if (i == 0 || cost < best_cost) begin
        best      = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // verilog_format: off
  localparam bit          UseFlops  = (Width * Depth) <= FlopLimit;
  localparam int unsigned Macro     = pick_macro();
  localparam int unsigned Words     = MacroWords[Macro];
  localparam int unsigned Bits      = MacroBits[Macro];
  localparam int unsigned WordWidth = $clog2(Words);
  localparam int unsigned Rows      = (Depth + Words - 1) / Words;
  localparam int unsigned Cols      = (Width + Bits - 1) / Bits;
  localparam int unsigned RowWidth  = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth  = Cols * Bits;
  // verilog_format: on

  if (UseFlops) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    logic [WordWidth-1:0] word_addr;
    logic [ RowWidth-1:0] row;
    logic [ RowWidth-1:0] row_q;
    logic [ PadWidth-1:0] wdata_pad;
    logic [ PadWidth-1:0] row_rdata [Rows];

    if (AddrWidth > WordWidth) begin : g_rows
      assign word_addr = addr_i[WordWidth-1:0];
      assign row       = RowWidth'(addr_i[AddrWidth-1:WordWidth]);
    end else begin : g_one_row
      assign word_addr = WordWidth'(addr_i);
      assign row       = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // The row of the last read steers the output mux, so the output holds
    // across writes and idle cycles like the flop array
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = row_rdata[row_q][Width-1:0];

    // -------------------------------------------------------------------------
    // Tiles
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [Bits-1:0] wd;
        logic [Bits-1:0] rd;

        assign wd                         = wdata_pad[c*Bits+:Bits];
        assign row_rdata[r][c*Bits+:Bits] = rd;

        case (Macro)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(word_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Non-power-of-two depths leave addresses that no tile holds
  assert property (@(posedge clk_i) !req_i || (32'(addr_i) < Depth));
`endif

endmodule
