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
  input  logic                                  pw_want_valid_i,
  input  logic                                  pw_want_pbuf_i,
  // verilator lint_off UNUSEDSIGNAL
  // Wide arrays need fewer group bits than the commands carry
  input  logic           [       GroupBits-1:0] pw_want_group_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                                  pw_ready_o,
  input  logic                                  pw_swap_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only direct reads need to know when the lanes are done with the records
  input  logic                                  pw_free_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic           [ Cfg.ArrayDim*32-1:0] bias_o,
  output logic           [ Cfg.ArrayDim*16-1:0] mult_o,
  output logic           [  Cfg.ArrayDim*6-1:0] shift_o,
  output logic                                  table_we_o,
  output logic           [  TableAddrWidth-1:0] table_addr_o,
  output logic           [      TableWidth-1:0] table_wdata_o,
  input  logic                                  dw_fill_i,
  input  logic                                  dw_fill_pbuf_i,
  // verilator lint_off UNUSEDSIGNAL
  // Wide arrays need fewer group bits than the commands carry
  input  logic           [       GroupBits-1:0] dw_fill_group_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                                  dw_ready_o,
  input  logic                                  dw_swap_i,
  output logic           [ Cfg.ArrayDim*32-1:0] dw_bias_o,
  output logic           [ Cfg.ArrayDim*16-1:0] dw_mult_o,
  output logic           [  Cfg.ArrayDim*6-1:0] dw_shift_o,
  output logic           [Cfg.ArrayDim*128-1:0] dw_weight_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned BlockBeats = ParamBlockBytes / BeatBytes;
  localparam int unsigned BeatWidth = $clog2(BlockBeats);
  localparam int unsigned RecordsPerBeat = BeatBytes / 8;
  localparam int unsigned RecordBeats = Dim / RecordsPerBeat;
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
  localparam int unsigned WeightBeats = Dim / WeightsPerBeat;
  localparam int unsigned Taps = 15;
  localparam int unsigned SectionWidth = $clog2(ChannelBeats);
  localparam int unsigned WeightSectionWidth = $clog2(DwWeightBeats);

  // At 16 lanes or fewer a bank per beat still fills regfile macros, so a
  // group is read in one cycle and the lanes take it from the RAM read
  // registers, with no stage or record register in between. Wider arrays
  // would leave such banks in flops, so they stage a group in rounds.
  localparam bit DirectRead = (Dim <= 16);
  localparam int unsigned RecordBanks = DirectRead ? RecordBeats : 2;
  localparam int unsigned WeightBanks = DirectRead ? WeightBeats : 4;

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
  // Beat sections
  // ---------------------------------------------------------------------------
  logic [      SectionWidth-1:0] pw_beat;
  logic [      SectionWidth-1:0] dw_beat;
  logic [WeightSectionWidth-1:0] weight_beat;
  logic                          pw_write;
  logic                          dw_write;
  logic                          weight_write;

  assign pw_beat      = SectionWidth'(beat_index_q);
  assign dw_beat      = SectionWidth'(beat_index_q - BeatWidth'(DwBeat));
  assign weight_beat  = WeightSectionWidth'(beat_index_q - BeatWidth'(DwWeightBeat));
  assign pw_write     = beat_valid_q && (beat_index_q < BeatWidth'(ChannelBeats));
  assign dw_write     = beat_valid_q && (beat_index_q >= BeatWidth'(DwBeat))
                        && (beat_index_q < BeatWidth'(DwBeat + ChannelBeats));
  assign weight_write = beat_valid_q && (beat_index_q >= BeatWidth'(DwWeightBeat));

  // Records keep bias, multiplier and shift, weights drop the zero byte 15
  logic [RecordsPerBeat*RecordWidth-1:0] write_records;
  logic [     WeightsPerBeat*Taps*8-1:0] write_weights;

  for (genvar record = 0; record < RecordsPerBeat; record++) begin : g_record
    assign write_records[RecordWidth*record+:RecordWidth] = {
      beat_data_q[64*record+48+:6], beat_data_q[64*record+32+:16], beat_data_q[64*record+:32]
    };
  end

  for (genvar channel = 0; channel < WeightsPerBeat; channel++) begin : g_weight
    assign write_weights[Taps*8*channel+:Taps*8] = beat_data_q[128*channel+:Taps*8];
  end

  // ---------------------------------------------------------------------------
  // Pointwise records
  // ---------------------------------------------------------------------------
  logic                       pw_fill;
  // verilator lint_off UNUSEDSIGNAL
  // Direct reads land in time without a ready
  logic                       pw_staged;
  // verilator lint_on UNUSEDSIGNAL
  logic [Dim*RecordWidth-1:0] pw_next;
  logic [Dim*RecordWidth-1:0] pw_records;

  cgn_vpu_stage #(
    .Width (RecordsPerBeat * RecordWidth),
    .Beats (RecordBeats),
    .Groups(GroupsPerBuf),
    .Banks (RecordBanks),
    .Direct(DirectRead)
  ) u_pw_stage (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_en_i     (pw_write),
    .wr_pbuf_i   (beat_pbuf_q),
    .wr_beat_i   (pw_beat),
    .wr_data_i   (write_records),
    .fill_i      (pw_fill),
    .fill_pbuf_i (pw_want_pbuf_i),
    .fill_group_i(GroupWidth'(pw_want_group_i)),
    .ready_o     (pw_staged),
    .data_o      (pw_next)
  );

  if (DirectRead) begin : g_pw_direct
    // The head command's group is read in every cycle in which no vector of
    // the running command still takes its records. A vector takes them one
    // cycle after its admission and the next command's first vector two
    // cycles after the load, so the read in the load cycle lands in time.
    assign pw_fill    = pw_want_valid_i && pw_free_i;
    assign pw_ready_o = pw_fill;
    assign pw_records = pw_next;

  end else begin : g_pw_staged
    // The group of the command at the queue head is staged while the command
    // before it runs, and moves to the lanes when that command is loaded. A
    // parameter load drops the staged copy of its own buffer.
    logic                       tag_valid_q;
    logic                       tag_pbuf_q;
    logic [     GroupWidth-1:0] tag_group_q;
    logic                       hit;
    logic [Dim*RecordWidth-1:0] current_q;

    assign hit        = tag_valid_q && (tag_pbuf_q == pw_want_pbuf_i)
                        && (tag_group_q == GroupWidth'(pw_want_group_i));
    assign pw_fill    = pw_want_valid_i && !hit;
    assign pw_ready_o = hit && pw_staged;
    assign pw_records = current_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_valid_q <= 1'b0;
        tag_pbuf_q  <= 1'b0;
        tag_group_q <= '0;
      end else if (param_valid_i && param_ready_o && (param_i.pbuf == tag_pbuf_q)) begin
        tag_valid_q <= 1'b0;
      end else if (pw_fill) begin
        tag_valid_q <= 1'b1;
        tag_pbuf_q  <= pw_want_pbuf_i;
        tag_group_q <= GroupWidth'(pw_want_group_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (pw_swap_i) begin
        current_q <= pw_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Depthwise records and weights
  // ---------------------------------------------------------------------------
  // Both are staged once the engine takes a command. The weights go straight
  // to the tap select, which the previous command no longer reads by then.
  // The records wait beside the requantizers until those hold nothing of the
  // previous command.
  logic                       dw_records_ready;
  logic                       dw_weights_ready;
  logic                       dw_records_fill;
  logic [Dim*RecordWidth-1:0] dw_next;
  logic [Dim*RecordWidth-1:0] dw_records;
  logic [     Dim*Taps*8-1:0] weights;

  assign dw_ready_o = dw_records_ready && dw_weights_ready;

  if (DirectRead) begin : g_dw_direct
    // verilator lint_off UNUSEDSIGNAL
    // The records are read when the engine takes them, so they need no ready
    logic records_staged;
    // verilator lint_on UNUSEDSIGNAL

    // The read at the swap lands one cycle later, with the swap's own
    // register in the engine, and the RAM read registers hold the records
    // for the whole command
    assign dw_records_fill  = dw_swap_i;
    assign dw_records_ready = 1'b1;
    assign dw_records       = dw_next;

    cgn_vpu_stage #(
      .Width (RecordsPerBeat * RecordWidth),
      .Beats (RecordBeats),
      .Groups(GroupsPerBuf),
      .Banks (RecordBanks),
      .Direct(1'b1)
    ) u_dw_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (dw_write),
      .wr_pbuf_i   (beat_pbuf_q),
      .wr_beat_i   (dw_beat),
      .wr_data_i   (write_records),
      .fill_i      (dw_records_fill),
      .fill_pbuf_i (dw_fill_pbuf_i),
      .fill_group_i(GroupWidth'(dw_fill_group_i)),
      .ready_o     (records_staged),
      .data_o      (dw_next)
    );

  end else begin : g_dw_staged
    logic [Dim*RecordWidth-1:0] current_q;

    assign dw_records_fill = dw_fill_i;
    assign dw_records      = current_q;

    cgn_vpu_stage #(
      .Width (RecordsPerBeat * RecordWidth),
      .Beats (RecordBeats),
      .Groups(GroupsPerBuf),
      .Banks (RecordBanks)
    ) u_dw_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_en_i     (dw_write),
      .wr_pbuf_i   (beat_pbuf_q),
      .wr_beat_i   (dw_beat),
      .wr_data_i   (write_records),
      .fill_i      (dw_records_fill),
      .fill_pbuf_i (dw_fill_pbuf_i),
      .fill_group_i(GroupWidth'(dw_fill_group_i)),
      .ready_o     (dw_records_ready),
      .data_o      (dw_next)
    );

    always_ff @(posedge clk_i) begin
      if (dw_swap_i) begin
        current_q <= dw_next;
      end
    end
  end

  cgn_vpu_stage #(
    .Width (WeightsPerBeat * Taps * 8),
    .Beats (WeightBeats),
    .Groups(GroupsPerBuf),
    .Banks (WeightBanks),
    .Direct(DirectRead)
  ) u_weight_stage (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_en_i     (weight_write),
    .wr_pbuf_i   (beat_pbuf_q),
    .wr_beat_i   (weight_beat),
    .wr_data_i   (write_weights),
    .fill_i      (dw_fill_i),
    .fill_pbuf_i (dw_fill_pbuf_i),
    .fill_group_i(GroupWidth'(dw_fill_group_i)),
    .ready_o     (dw_weights_ready),
    .data_o      (weights)
  );

  // ---------------------------------------------------------------------------
  // Record fields per lane
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < Dim; lane++) begin : g_lane
    assign bias_o[32*lane+:32]        = pw_records[RecordWidth*lane+:32];
    assign mult_o[16*lane+:16]        = pw_records[RecordWidth*lane+32+:16];
    assign shift_o[6*lane+:6]         = pw_records[RecordWidth*lane+48+:6];
    assign dw_bias_o[32*lane+:32]     = dw_records[RecordWidth*lane+:32];
    assign dw_mult_o[16*lane+:16]     = dw_records[RecordWidth*lane+32+:16];
    assign dw_shift_o[6*lane+:6]      = dw_records[RecordWidth*lane+48+:6];
    assign dw_weight_o[128*lane+:128] = {8'h00, weights[Taps*8*lane+:Taps*8]};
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

  a_pw_swap_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pw_swap_i |-> pw_ready_o);

  a_dw_swap_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dw_swap_i |-> dw_ready_o);

  a_param_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    param_valid_i && !param_ready_o |=> param_valid_i && $stable(
    param_i
  ));
`endif

endmodule
