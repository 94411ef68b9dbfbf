// =============================================================================
// cgn_ram_1r1w_asap7.sv
// Two-port RAM mapped onto ASAP7 fakeregfile macros
// =============================================================================

// Arrays of up to FlopLimit bits stay as flops. Larger arrays are tiled from
// the one regfile macro below that gives the smallest total footprint (LEF
// outline plus the 2 um halo). Two single-port macros cannot give a read and
// a write in every cycle, so every macro-backed array is built from regfile
// tiles.
//
//   Index  Macro                Words  Bits  Footprint (um2)
//   0      fakeregfile_128x64     128    64              465
//   1      fakeregfile_64x64       64    64              396
//   2      fakeregfile_32x46       32    46              210
//
// On a tie the lower index wins. The write mask is driven all ones. The
// tiling of each array follows from its width and depth by this rule alone.

module cgn_ram_1r1w_asap7 #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 256
) (
  input  logic                     clk_i,
  input  logic                     rd_en_i,
  input  logic [$clog2(Depth)-1:0] rd_addr_i,
  output logic [        Width-1:0] rd_data_o,
  input  logic                     wr_en_i,
  input  logic [$clog2(Depth)-1:0] wr_addr_i,
  input  logic [        Width-1:0] wr_data_i
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumMacros = 3;
  localparam int unsigned AddrWidth = $clog2(Depth);

  localparam int unsigned MacroWords     [NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroBits      [NumMacros] = '{64, 64, 46};
  localparam int unsigned MacroFootprint [NumMacros] = '{465, 396, 210};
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
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    logic [WordWidth-1:0] rd_word;
    logic [WordWidth-1:0] wr_word;
    logic [RowWidth-1:0] rd_row;
    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] rd_row_q;
    logic [PadWidth-1:0] wr_data_pad;
    logic [PadWidth-1:0] row_rdata[Rows];

    if (AddrWidth > WordWidth) begin : g_rows
      assign rd_word = rd_addr_i[WordWidth-1:0];
      assign wr_word = wr_addr_i[WordWidth-1:0];
      assign rd_row  = RowWidth'(rd_addr_i[AddrWidth-1:WordWidth]);
      assign wr_row  = RowWidth'(wr_addr_i[AddrWidth-1:WordWidth]);
    end else begin : g_one_row
      assign rd_word = WordWidth'(rd_addr_i);
      assign wr_word = WordWidth'(wr_addr_i);
      assign rd_row  = '0;
      assign wr_row  = '0;
    end

    assign wr_data_pad = PadWidth'(wr_data_i);

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = row_rdata[rd_row_q][Width-1:0];

    // -------------------------------------------------------------------------
    // Tiles
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ren;
      logic wen;

      assign ren = rd_en_i && (rd_row == RowWidth'(r));
      assign wen = wr_en_i && (wr_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [Bits-1:0] wd;
        logic [Bits-1:0] rd;

        assign wd                         = wr_data_pad[c*Bits+:Bits];
        assign row_rdata[r][c*Bits+:Bits] = rd;

        case (Macro)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (rd_word),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (wr_word),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (rd_word),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (wr_word),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (rd_word),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (wr_word),
                .wdata_in (wd),
                .wmask_in ('1)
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
  assert property (@(posedge clk_i) !rd_en_i || (32'(rd_addr_i) < Depth));
  assert property (@(posedge clk_i) !wr_en_i || (32'(wr_addr_i) < Depth));
`endif

endmodule
