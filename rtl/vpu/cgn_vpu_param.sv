// =============================================================================
// cgn_vpu_param.sv
// Two parameter buffers filled from the parameter stream
// =============================================================================

module cgn_vpu_param
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg            = CgnBuildCfg,
  parameter int unsigned GroupBits      = 4,
  parameter int unsigned TableWidth     = 64,
  parameter int unsigned TableAddrWidth = 6
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  param_valid_i,
  input  cgn_param_cmd_t                        param_i,
  output logic                                  param_ready_o,
  output logic                                  param_done_o,
  input  logic                                  prm_rsp_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Beats are counted, so last is not needed, and errors are handled upstream
  input  cgn_dma_rdata_t                        prm_rsp_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                                  prm_rsp_ready_o,
  output logic                                  busy_o,
  input  logic                                  rd_en_i,
  input  logic                                  rd_pbuf_i,
  // verilator lint_off UNUSEDSIGNAL
  // Wide arrays need fewer group bits than the commands carry
  input  logic           [       GroupBits-1:0] rd_group_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic           [ Cfg.ArrayDim*32-1:0] bias_o,
  output logic           [ Cfg.ArrayDim*16-1:0] mult_o,
  output logic           [  Cfg.ArrayDim*6-1:0] shift_o,
  output logic                                  table_we_o,
  output logic           [  TableAddrWidth-1:0] table_addr_o,
  output logic           [      TableWidth-1:0] table_wdata_o,
  input  logic                                  dw_rd_en_i,
  input  logic                                  dw_rd_pbuf_i,
  // verilator lint_off UNUSEDSIGNAL
  // Wide arrays need fewer group bits than the commands carry
  input  logic           [       GroupBits-1:0] dw_rd_group_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic           [ Cfg.ArrayDim*32-1:0] dw_bias_o,
  output logic           [ Cfg.ArrayDim*16-1:0] dw_mult_o,
  output logic           [  Cfg.ArrayDim*6-1:0] dw_shift_o,
  output logic           [Cfg.ArrayDim*128-1:0] dw_weight_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned BlockBeats = ParamBlockBytes / BeatBytes;
  localparam int unsigned BeatWidth = $clog2(BlockBeats);
  localparam int unsigned RecordsPerBeat = BeatBytes / 8;
  localparam int unsigned NumBanks = Dim / RecordsPerBeat;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned GroupsPerBuf = 256 / Dim;
  localparam int unsigned GroupWidth = $clog2(GroupsPerBuf);
  localparam int unsigned RecordWidth = 32 + 16 + 6;
  localparam int unsigned ChannelBeats = 256 * 8 / BeatBytes;
  localparam int unsigned TableBeat = ParamTableOffset / BeatBytes;
  localparam int unsigned TableBeats = 256 / BeatBytes;
  localparam int unsigned DwBeat = ParamDwOffset / BeatBytes;
  localparam int unsigned DwWeightBeat = ParamDwWOffset / BeatBytes;
  localparam int unsigned DwWeightBeats = 256 * 16 / BeatBytes;
  localparam int unsigned WeightsPerBeat = BeatBytes / 16;
  localparam int unsigned NumWBanks = Dim / WeightsPerBeat;
  localparam int unsigned WBankWidth = $clog2(NumWBanks);

  // ---------------------------------------------------------------------------
  // Command and beat counter
  // ---------------------------------------------------------------------------
  logic                   active_q;
  logic                   pbuf_q;
  logic [  BeatWidth-1:0] beat_q;
  logic                   take_now;
  logic                   block_end;
  logic                   beat_valid_q;
  logic                   beat_last_q;
  logic [  BeatWidth-1:0] beat_index_q;
  logic                   beat_pbuf_q;
  logic [BeatBytes*8-1:0] beat_data_q;

  logic                   table_stall;
  logic                   table_busy;

  assign param_ready_o   = !active_q;
  assign prm_rsp_ready_o = active_q && !table_stall;
  assign take_now        = prm_rsp_valid_i && prm_rsp_ready_o;
  assign block_end       = take_now && (beat_q == BeatWidth'(BlockBeats - 1));
  assign busy_o          = active_q || beat_valid_q || table_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      pbuf_q       <= 1'b0;
      beat_q       <= '0;
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      param_done_o <= 1'b0;
    end else begin
      beat_valid_q <= take_now;
      beat_last_q  <= block_end;
      param_done_o <= beat_last_q;
      if (param_valid_i && param_ready_o) begin
        active_q <= 1'b1;
        pbuf_q   <= param_i.pbuf;
        beat_q   <= '0;
      end else if (block_end) begin
        active_q <= 1'b0;
      end else if (take_now) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Beats are registered before they fan out to the buffers
  always_ff @(posedge clk_i) begin
    if (take_now) begin
      beat_index_q <= beat_q;
      beat_pbuf_q  <= pbuf_q;
      beat_data_q  <= prm_rsp_i.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-channel records, one RAM per four channels of a group
  // ---------------------------------------------------------------------------
  logic [RecordsPerBeat*RecordWidth-1:0] write_records;

  for (genvar record = 0; record < RecordsPerBeat; record++) begin : g_record
    assign write_records[RecordWidth*record+:RecordWidth] = {
      beat_data_q[64*record+48+:6], beat_data_q[64*record+32+:16], beat_data_q[64*record+:32]
    };
  end

  // Set 0 holds the pointwise records, set 1 the depthwise records
  for (genvar set = 0; set < 2; set++) begin : g_set
    localparam int unsigned FirstBeat = (set == 0) ? 0 : DwBeat;

    logic [BankWidth+GroupWidth-1:0] rel_beat;
    logic                            set_beat;
    logic [            GroupWidth:0] read_addr;
    logic                            read_en;
    logic [              Dim*32-1:0] bias;
    logic [              Dim*16-1:0] mult;
    logic [               Dim*6-1:0] shift;

    assign rel_beat = (BankWidth + GroupWidth)'(beat_q - BeatWidth'(FirstBeat));
    assign set_beat   = take_now && (beat_q < BeatWidth'(FirstBeat + ChannelBeats))
                        && ((set == 0) || (beat_q >= BeatWidth'(FirstBeat)));
    assign read_addr  = (set == 0) ? {rd_pbuf_i, GroupWidth'(rd_group_i)}
                                   : {dw_rd_pbuf_i, GroupWidth'(dw_rd_group_i)};
    assign read_en = (set == 0) ? rd_en_i : dw_rd_en_i;

    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      logic                                  hit;
      logic                                  write_q;
      logic [                  GroupWidth:0] write_addr_q;
      logic [RecordsPerBeat*RecordWidth-1:0] records;

      assign hit = set_beat && (rel_beat[BankWidth-1:0] == BankWidth'(bank));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_q <= 1'b0;
        end else begin
          write_q <= hit;
        end
      end

      // Each bank keeps its own write address, zero between its beats, so no
      // address bit drives the macros of more than one bank
      always_ff @(posedge clk_i) begin
        write_addr_q <= hit ? {pbuf_q, rel_beat[BankWidth+:GroupWidth]} : '0;
      end

      cgn_ram_1r1w #(
        .Width(RecordsPerBeat * RecordWidth),
        .Depth(2 * GroupsPerBuf)
      ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (read_en),
        .rd_addr_i(read_addr),
        .rd_data_o(records),
        .wr_en_i  (write_q),
        .wr_addr_i(write_addr_q),
        .wr_data_i(write_records)
      );

      for (genvar record = 0; record < RecordsPerBeat; record++) begin : g_split
        localparam int unsigned Lane = bank * RecordsPerBeat + record;

        assign bias[32*Lane+:32] = records[RecordWidth*record+:32];
        assign mult[16*Lane+:16] = records[RecordWidth*record+32+:16];
        assign shift[6*Lane+:6]  = records[RecordWidth*record+48+:6];
      end
    end

    if (set == 0) begin : g_pointwise
      assign bias_o  = bias;
      assign mult_o  = mult;
      assign shift_o = shift;
    end else begin : g_depthwise
      assign dw_bias_o  = bias;
      assign dw_mult_o  = mult;
      assign dw_shift_o = shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Depthwise weights, one RAM per two channels of a group
  // ---------------------------------------------------------------------------
  logic [WBankWidth+GroupWidth-1:0] weight_beat;
  logic                             weight_take;

  assign weight_beat = (WBankWidth + GroupWidth)'(beat_q - BeatWidth'(DwWeightBeat));
  assign weight_take = take_now && (beat_q >= BeatWidth'(DwWeightBeat))
                       && (beat_q < BeatWidth'(DwWeightBeat + DwWeightBeats));

  for (genvar bank = 0; bank < NumWBanks; bank++) begin : g_wbank
    logic                hit;
    logic                write_q;
    logic [GroupWidth:0] write_addr_q;

    assign hit = weight_take && (weight_beat[WBankWidth-1:0] == WBankWidth'(bank));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
      end else begin
        write_q <= hit;
      end
    end

    always_ff @(posedge clk_i) begin
      write_addr_q <= hit ? {pbuf_q, weight_beat[WBankWidth+:GroupWidth]} : '0;
    end

    cgn_ram_1r1w #(
      .Width(BeatBytes * 8),
      .Depth(2 * GroupsPerBuf)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (dw_rd_en_i),
      .rd_addr_i({dw_rd_pbuf_i, GroupWidth'(dw_rd_group_i)}),
      .rd_data_o(dw_weight_o[BeatBytes*8*bank+:BeatBytes*8]),
      .wr_en_i  (write_q),
      .wr_addr_i(write_addr_q),
      .wr_data_i(beat_data_q)
    );
  end

  // ---------------------------------------------------------------------------
  // Activation tables
  // ---------------------------------------------------------------------------
  // Each lane keeps both tables in a RAM of its own. A table beat is written as
  // WordsPerBeat words in consecutive cycles, and the stream is held off until
  // the last word goes out, because beat_data_q takes the next beat.
  localparam int unsigned WordsPerBeat = BeatBytes * 8 / TableWidth;
  localparam int unsigned WordWidth = $clog2(WordsPerBeat);
  localparam int unsigned PartWidth = $clog2(TableBeats);

  logic                 table_beat;
  logic [PartWidth-1:0] table_part;
  logic [WordWidth-1:0] table_word;
  logic [WordWidth-1:0] table_word_q;
  logic [PartWidth-1:0] table_part_q;
  logic                 table_pbuf_q;
  logic                 table_write;

  assign table_beat  = beat_valid_q && (beat_index_q >= BeatWidth'(TableBeat))
                       && (beat_index_q < BeatWidth'(TableBeat + TableBeats));
  assign table_part = PartWidth'(beat_index_q - BeatWidth'(TableBeat));
  assign table_write = table_beat || (table_word_q != '0);
  assign table_word = table_beat ? '0 : table_word_q;
  assign table_stall = table_write && (table_word != WordWidth'(WordsPerBeat - 1));
  assign table_busy = table_write || table_we_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_word_q <= '0;
      table_we_o   <= 1'b0;
    end else begin
      table_word_q <= table_write ? table_word + 1'b1 : '0;
      table_we_o   <= table_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_beat) begin
      table_part_q <= table_part;
      table_pbuf_q <= beat_pbuf_q;
    end
  end

  // Write address and data are registered once more ahead of their fanout to
  // every lane
  always_ff @(posedge clk_i) begin
    if (table_write) begin
      table_addr_o <= {
        table_beat ? beat_pbuf_q : table_pbuf_q, table_beat ? table_part : table_part_q, table_word
      };
      table_wdata_o <= beat_data_q[TableWidth*table_word+:TableWidth];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_beat_bound :
  assert property (@(posedge clk_i) !rst_ni || (beat_q < BeatWidth'(BlockBeats)));

  a_table_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_beat |-> (table_word_q == '0));

  a_param_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    param_valid_i && !param_ready_o |=> param_valid_i && $stable(
    param_i
  ));
`endif

endmodule
