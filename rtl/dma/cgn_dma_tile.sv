// =============================================================================
// cgn_dma_tile.sv
// Two-tile weight buffer and row streamer
// =============================================================================

module cgn_dma_tile
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  output logic                      alloc_ok_o,
  input  logic                      alloc_i,
  input  logic                      beat_valid_i,
  input  logic [   BeatBytes*8-1:0] beat_data_i,
  output logic                      row_valid_o,
  output logic [Cfg.ArrayDim*8-1:0] row_o,
  input  logic                      row_ready_i,
  output logic                      empty_o
);

  // verilog_format: off
  localparam int unsigned Dim           = Cfg.ArrayDim;
  localparam int unsigned VecWidth      = Dim * 8;
  localparam int unsigned BeatWidth     = BeatBytes * 8;
  localparam int unsigned TileBeats     = Dim * Dim / BeatBytes;
  localparam int unsigned BeatIdxWidth  = $clog2(TileBeats);
  localparam int unsigned RowIdxWidth   = $clog2(Dim);
  localparam int unsigned OutDepth      = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  // verilog_format: on

  typedef logic [VecWidth-1:0] row_t;

  // ---------------------------------------------------------------------------
  // Fill side
  // ---------------------------------------------------------------------------
  logic [              1:0] alloc_count_q;
  logic                     fill_half_q;
  logic [ BeatIdxWidth-1:0] fill_beat_q;
  logic [              1:0] full_q;
  logic                     fill_done;

  // ---------------------------------------------------------------------------
  // Stream side
  // ---------------------------------------------------------------------------
  logic                     stream_half_q;
  logic [  RowIdxWidth-1:0] row_q;
  logic                     inflight_q;
  logic                     read_en;
  logic                     stream_done;
  logic [OutCountWidth-1:0] out_count;
  logic                     out_in_ready;
  row_t                     read_row;

  assign alloc_ok_o = (alloc_count_q != 2'd2);
  assign fill_done = beat_valid_i && (fill_beat_q == BeatIdxWidth'(TileBeats - 1));
  assign read_en     = full_q[stream_half_q] && ((OutCountWidth'(inflight_q) + out_count) < OutCountWidth'(OutDepth));
  assign stream_done = read_en && (row_q == RowIdxWidth'(Dim - 1));
  assign empty_o = (alloc_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q <= '0;
      fill_half_q   <= 1'b0;
      fill_beat_q   <= '0;
      full_q        <= '0;
      stream_half_q <= 1'b0;
      row_q         <= '0;
      inflight_q    <= 1'b0;
    end else begin
      if (alloc_i && !stream_done) begin
        alloc_count_q <= alloc_count_q + 1'b1;
      end else if (stream_done && !alloc_i) begin
        alloc_count_q <= alloc_count_q - 1'b1;
      end

      if (beat_valid_i) begin
        fill_beat_q <= fill_beat_q + 1'b1;
      end
      if (fill_done) begin
        fill_half_q         <= !fill_half_q;
        full_q[fill_half_q] <= 1'b1;
      end

      if (read_en) begin
        row_q <= row_q + 1'b1;
      end
      if (stream_done) begin
        stream_half_q         <= !stream_half_q;
        full_q[stream_half_q] <= 1'b0;
      end
      inflight_q <= read_en;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  if (VecWidth >= BeatWidth) begin : g_wide
    // A row spans one or more beats, one RAM per beat of a row
    // verilog_format: off
    localparam int unsigned Banks     = VecWidth / BeatWidth;
    localparam int unsigned BankWidth = $clog2(Banks);
    localparam int unsigned RamDepth  = 2 * Dim;
    // verilog_format: on

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic                        write_en;
      logic [$clog2(RamDepth)-1:0] write_addr;

      if (Banks > 1) begin : g_sel
        assign write_en   = beat_valid_i && (fill_beat_q[BankWidth-1:0] == BankWidth'(bank));
        assign write_addr = {fill_half_q, fill_beat_q[BeatIdxWidth-1:BankWidth]};
      end else begin : g_one
        assign write_en   = beat_valid_i;
        assign write_addr = {fill_half_q, fill_beat_q};
      end

      cgn_ram_1r1w #(
        .Width(BeatWidth),
        .Depth(RamDepth)
      ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (read_en),
        .rd_addr_i({stream_half_q, row_q}),
        .rd_data_o(read_row[bank*BeatWidth+:BeatWidth]),
        .wr_en_i  (write_en),
        .wr_addr_i(write_addr),
        .wr_data_i(beat_data_i)
      );
    end
  end else begin : g_narrow
    // Several rows share a beat, pick the row after the read
    // verilog_format: off
    localparam int unsigned RowsPerBeat = BeatWidth / VecWidth;
    localparam int unsigned SliceWidth  = $clog2(RowsPerBeat);
    localparam int unsigned RamDepth    = 2 * TileBeats;
    // verilog_format: on

    logic [ BeatWidth-1:0] read_beat;
    logic [SliceWidth-1:0] slice_q;

    always_ff @(posedge clk_i) begin
      if (read_en) begin
        slice_q <= row_q[SliceWidth-1:0];
      end
    end

    cgn_ram_1r1w #(
      .Width(BeatWidth),
      .Depth(RamDepth)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (read_en),
      .rd_addr_i({stream_half_q, row_q[RowIdxWidth-1:SliceWidth]}),
      .rd_data_o(read_beat),
      .wr_en_i  (beat_valid_i),
      .wr_addr_i({fill_half_q, fill_beat_q}),
      .wr_data_i(beat_data_i)
    );

    assign read_row = read_beat[slice_q*VecWidth+:VecWidth];
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  cgn_fifo #(
    .T    (row_t),
    .Depth(OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (inflight_q),
    .in_ready_o (out_in_ready),
    .in_data_i  (read_row),
    .out_valid_o(row_valid_o),
    .out_ready_i(row_ready_i),
    .out_data_o (row_o),
    .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((1 << RowIdxWidth) == Dim && TileBeats >= 2)
    else $fatal(1, "cgn_dma_tile needs a power-of-two array of at least 8");
  end

  // Stability helpers, so every check below is a single expression
  logic row_hold_q;
  row_t row_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_hold_q <= 1'b0;
      row_prev_q <= '0;
    end else begin
      row_hold_q <= row_valid_o && !row_ready_i;
      row_prev_q <= row_o;
    end
  end

  a_alloc_room :
  assert property (@(posedge clk_i) !rst_ni || !alloc_i || alloc_ok_o);

  a_fill_owned :
  assert property (@(posedge clk_i)
    !rst_ni || !beat_valid_i || (!full_q[fill_half_q] && alloc_count_q != '0));

  a_stream_full :
  assert property (@(posedge clk_i) !rst_ni || !read_en || full_q[stream_half_q]);

  a_out_room :
  assert property (@(posedge clk_i) !rst_ni || !inflight_q || out_in_ready);

  a_alloc_bound :
  assert property (@(posedge clk_i) !rst_ni || alloc_count_q <= 2'd2);

  a_row_stable :
  assert property (@(posedge clk_i) !rst_ni || !row_hold_q || (row_valid_o && row_o == row_prev_q));
`endif

endmodule
