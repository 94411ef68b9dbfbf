// =============================================================================
// cgn_trace.sv
// Decoder lane traceback and result area writer
// =============================================================================

module cgn_trace
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               bp_we_i,
    input  logic                               bp_bank_i,
    input  logic            [  FrameWidth-2:0] bp_frame_i,
    input  logic            [           255:0] bp_data_i,
    output logic                               bp_free_valid_o,
    output logic                               bp_free_bank_o,
    input  logic                               dec_done_valid_i,
    input  cgn_lane_start_t                    dec_done_chunk_i,
    input  logic            [             4:0] dec_done_best_i,
    output logic                               dec_done_ready_o,
    output logic                               lp_rd_valid_o,
    output logic                               lp_rd_bank_o,
    output logic            [  FrameWidth-2:0] lp_rd_frame_o,
    output logic            [             2:0] lp_rd_class_o,
    input  logic            [LogProbWidth-1:0] lp_rd_data_i,
    output logic                               qual_req_valid_o,
    output slot_id_t                           qual_req_slot_o,
    output logic            [             7:0] qual_req_index_o,
    input  logic            [             7:0] qual_rsp_i,
    input  logic            [Cfg.RobDepth-1:0] ctx_err_i,
    output logic                               res_req_valid_o,
    output cgn_dma_req_t                       res_req_o,
    input  logic                               res_req_ready_i,
    output logic                               res_wdat_valid_o,
    output cgn_dma_wdata_t                     res_wdat_o,
    input  logic                               res_wdat_ready_i,
    input  logic                               res_wrsp_valid_i,
    input  cgn_dma_wrsp_t                      res_wrsp_i,
    output logic                               res_wrsp_ready_o,
    output logic                               bank_free_valid_o,
    output logic                               bank_free_bank_o,
    output logic                               done_valid_o,
    output cgn_lane_done_t                     done_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BpWidth = 256;
  localparam int unsigned EntryWidth = 8;
  localparam int unsigned RankWidth = 5;
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned BeatBits = BeatBytes * 8;
  localparam int unsigned ByteIdxBits = $clog2(BeatBytes);
  localparam int unsigned MoveIdxBits = $clog2(BeatBits);
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned CountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned BufDepth = (Cfg.MaxFrames + BeatBytes - 1) / BeatBytes;
  localparam int unsigned BufAddrWidth = $clog2(BufDepth);
  localparam int unsigned PendWidth = 3;
  localparam int unsigned QualShift = 5;

  localparam logic [7:0] AsciiA = 8'h41;
  localparam logic [7:0] AsciiC = 8'h43;
  localparam logic [7:0] AsciiG = 8'h47;
  localparam logic [7:0] AsciiT = 8'h54;

  typedef logic [FrameWidth-2:0] frame_t;
  typedef logic [FrameWidth-1:0] count_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [BufAddrWidth-1:0] buf_addr_t;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic                last;
  } beat_t;

  typedef enum logic [2:0] {
    TraceIdle,
    TraceWalk,
    TraceCheck,
    TraceFill,
    TraceReq,
    TraceSend,
    TraceWait
  } trace_state_e;

  typedef enum logic [1:0] {
    SectionBases,
    SectionQuals,
    SectionMoves
  } section_e;

  trace_state_e                     state_q;
  section_e                         section_q;
  cgn_lane_start_t                  chunk_q;
  logic                             err_q;
  logic                             bank_freed_q;
  logic            [ PendWidth-1:0] pending_q;
  count_t                           bases_q;

  // Walk
  count_t                           walk_issue_q;
  logic                             walk_valid_q;
  frame_t                           walk_frame_q;
  rank_t                            rank_q;
  logic            [   BpWidth-1:0] bp_rd_data      [NumBanks];
  logic            [   BpWidth-1:0] walk_word;
  logic            [EntryWidth-1:0] walk_entry;
  class_t                           walk_class;
  logic                             walk_issue;

  // Forward pass over the path
  count_t                           fwd_issue_q;
  logic                             fwd_issue;
  class_t                           path_rd_data;
  logic                             p1_valid_q;
  frame_t                           p1_frame_q;
  logic                             p2_valid_q;
  logic                             p2_base_q;
  frame_t                           p2_frame_q;
  logic            [           7:0] p2_ascii_q;
  logic                             p3_valid_q;
  logic                             p3_base_q;
  frame_t                           p3_frame_q;
  logic            [           7:0] p3_ascii_q;
  logic            [           7:0] p3_qual_index_q;
  logic                             p4_valid_q;
  logic                             p4_base_q;
  frame_t                           p4_frame_q;
  logic            [           7:0] p4_ascii_q;
  logic            [           7:0] qual_index;
  logic            [           7:0] p4_byte;

  // Beat assembly
  logic            [  BeatBits-1:0] beat_q;
  count_t                           placed_q;
  logic                             beat_push;
  logic                             beat_last;
  logic            [  BeatBits-1:0] beat_data;
  logic                             fill_end;
  logic                             fill_done_q;
  logic                             fwd_idle;
  logic            [BeatsWidth-1:0] beats_made_q;
  logic            [BeatsWidth-1:0] section_beats;

  // Section buffer and write-out
  logic                             buf_we_q;
  buf_addr_t                        buf_wr_addr_q;
  logic            [  BeatBits-1:0] buf_wr_data_q;
  logic            [  BeatBits-1:0] buf_rd_data;
  logic            [BufAddrWidth:0] out_index_q;
  logic                             out_read;
  logic                             out_room;
  logic                             buf_rd_en_q;
  buf_addr_t                        buf_rd_addr_q;
  logic                             buf_rd_last_q;
  logic                             buf_data_valid_q;
  logic                             buf_data_last_q;
  logic                             send_end;
  logic                             burst_open_q;
  beat_t                            beat_in;
  beat_t                            beat_out;
  logic                             beat_ready;
  logic                             beat_valid;
  logic            [CountWidth-1:0] beat_count;

  logic                             req_fire;
  logic                             wdat_fire;
  logic                             wrsp_fire;
  logic                             walk_end;
  logic                             start;

  function automatic logic [7:0] ascii(class_t cls);
    unique case (cls)
      3'd1:    return AsciiA;
      3'd2:    return AsciiC;
      3'd3:    return AsciiG;
      3'd4:    return AsciiT;
      default: return 8'h00;
    endcase
  endfunction

  function automatic logic [BeatsWidth-1:0] beats_of(section_e section, count_t bases,
                                                     count_t frames);
    if (section == SectionMoves) begin
      return BeatsWidth'((32'(frames) + BeatBits - 1) >> MoveIdxBits);
    end
    return BeatsWidth'((32'(bases) + BeatBytes - 1) >> ByteIdxBits);
  endfunction

  function automatic logic [31:0] section_offset(section_e section);
    unique case (section)
      SectionBases: return ResultBaseOffset;
      SectionQuals: return ResultQualOffset;
      default:      return ResultMoveOffset;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Back-pointer banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    frame_t rd_addr_q;

    // Each bank keeps its own copy of the walk address, with no reset and no
    // other load. Synthesis does not buffer the macro address pins, and on the
    // walk counter itself they cost 360 ps.
    always_ff @(posedge clk_i) begin
      if (start && (dec_done_chunk_i.bank == b[0])) begin
        rd_addr_q <= frame_t'(dec_done_chunk_i.frames - 1'b1);
      end else if (walk_issue && (chunk_q.bank == b[0])) begin
        rd_addr_q <= rd_addr_q - 1'b1;
      end
    end

    cgn_ram_1r1w #(
        .Width(BpWidth),
        .Depth(Cfg.MaxFrames)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (walk_issue && (chunk_q.bank == b[0])),
        .rd_addr_i(rd_addr_q),
        .rd_data_o(bp_rd_data[b]),
        .wr_en_i  (bp_we_i && (bp_bank_i == b[0])),
        .wr_addr_i(bp_frame_i),
        .wr_data_i(bp_data_i)
    );
  end

  // ---------------------------------------------------------------------------
  // Chunk control
  // ---------------------------------------------------------------------------
  assign start            = dec_done_valid_i && dec_done_ready_o;
  assign dec_done_ready_o = (state_q == TraceIdle);
  assign req_fire         = res_req_valid_o && res_req_ready_i;
  assign wdat_fire        = res_wdat_valid_o && res_wdat_ready_i;
  assign wrsp_fire        = res_wrsp_valid_i && res_wrsp_ready_o;
  assign res_wrsp_ready_o = 1'b1;
  assign section_beats    = beats_of(section_q, bases_q, chunk_q.frames);
  assign fill_end         = beat_push && beat_last;
  assign send_end         = (state_q == TraceSend) && (BeatsWidth'(out_index_q) == section_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= TraceIdle;
      section_q      <= SectionBases;
      err_q          <= 1'b0;
      bank_freed_q   <= 1'b0;
      fill_done_q    <= 1'b0;
    end else begin
      unique case (state_q)
        TraceIdle: begin
          if (start) begin
            err_q        <= 1'b0;
            bank_freed_q <= 1'b0;
            section_q    <= SectionBases;
            state_q      <= (dec_done_chunk_i.frames == '0) ? TraceCheck : TraceWalk;
          end
        end
        TraceWalk: begin
          if (walk_end) begin
            state_q <= TraceCheck;
          end
        end
        TraceCheck: begin
          if (ctx_err_i[chunk_q.chunk.ctx]) begin
            err_q   <= 1'b1;
            state_q <= TraceWait;
          end else begin
            state_q <= TraceFill;
          end
        end
        TraceFill: begin
          if (section_beats == '0) begin
            if (section_q == SectionMoves) begin
              state_q <= TraceWait;
            end else begin
              section_q <= section_e'(section_q + 1'b1);
            end
          end else if ((fill_end || fill_done_q || err_q) && fwd_idle) begin
            state_q <= TraceReq;
          end
        end
        TraceReq: begin
          if (err_q) begin
            state_q <= TraceWait;
          end else if (req_fire) begin
            state_q <= TraceSend;
          end
        end
        TraceSend: begin
          if (send_end) begin
            if (section_q == SectionMoves) begin
              state_q <= TraceWait;
            end else begin
              section_q <= section_e'(section_q + 1'b1);
              state_q   <= TraceFill;
            end
          end
        end
        TraceWait: begin
          if (pending_q == '0) begin
            state_q <= TraceIdle;
          end
        end
        default: state_q <= TraceIdle;
      endcase

      if (state_q != TraceFill) begin
        fill_done_q <= 1'b0;
      end else if (fill_end) begin
        fill_done_q <= 1'b1;
      end
      if (wrsp_fire && res_wrsp_i.err) begin
        err_q <= 1'b1;
      end
      if (bank_free_valid_o) begin
        bank_freed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
    end else if (start) begin
      chunk_q <= dec_done_chunk_i;
    end
  end

  // Outstanding write responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (req_fire && !wrsp_fire) begin
      pending_q <= pending_q + 1'b1;
    end else if (wrsp_fire && !req_fire) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Traceback walk, last frame first
  // ---------------------------------------------------------------------------
  assign walk_issue = (state_q == TraceWalk) && (walk_issue_q != '1);
  assign walk_word  = bp_rd_data[chunk_q.bank];
  assign walk_entry = walk_word[int'(rank_q)*EntryWidth+:EntryWidth];
  assign walk_class = walk_entry[EntryWidth-1-:ClassWidth];
  assign walk_end   = walk_valid_q && (walk_frame_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_issue_q <= '1;
      walk_valid_q <= 1'b0;
      rank_q       <= '0;
      bases_q      <= '0;
    end else begin
      walk_valid_q <= walk_issue;
      if (start) begin
        walk_issue_q <= dec_done_chunk_i.frames - 1'b1;
        rank_q       <= dec_done_best_i;
        bases_q      <= '0;
      end else begin
        if (walk_issue) begin
          walk_issue_q <= walk_issue_q - 1'b1;
        end
        if (walk_valid_q) begin
          rank_q <= walk_entry[RankWidth-1:0];
          if (walk_class != '0) begin
            bases_q <= bases_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_issue) begin
      walk_frame_q <= walk_issue_q[FrameWidth-2:0];
    end
  end

  cgn_ram_1r1w #(
      .Width(ClassWidth),
      .Depth(Cfg.MaxFrames)
  ) u_path (
      .clk_i    (clk_i),
      .rd_en_i  (fwd_issue),
      .rd_addr_i(fwd_issue_q[FrameWidth-2:0]),
      .rd_data_o(path_rd_data),
      .wr_en_i  (walk_valid_q),
      .wr_addr_i(walk_frame_q),
      .wr_data_i(walk_class)
  );

  assign bp_free_valid_o = walk_end || (start && dec_done_chunk_i.frames == '0);
  assign bp_free_bank_o = walk_end ? chunk_q.bank : dec_done_chunk_i.bank;

  // ---------------------------------------------------------------------------
  // Forward pass: path, log-probability, quality
  // ---------------------------------------------------------------------------
  assign fwd_issue = (state_q == TraceFill) && !err_q && (fwd_issue_q != chunk_q.frames) &&
                     (beats_made_q != section_beats);
  assign fwd_idle = !(fwd_issue || p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_issue_q <= '0;
      p1_valid_q  <= 1'b0;
      p2_valid_q  <= 1'b0;
      p3_valid_q  <= 1'b0;
      p4_valid_q  <= 1'b0;
    end else begin
      if (state_q != TraceFill) begin
        fwd_issue_q <= '0;
      end else if (fwd_issue) begin
        fwd_issue_q <= fwd_issue_q + 1'b1;
      end
      p1_valid_q <= fwd_issue;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_frame_q <= fwd_issue_q[FrameWidth-2:0];
    p2_frame_q <= p1_frame_q;
    p2_base_q  <= (path_rd_data != '0);
    p2_ascii_q <= ascii(path_rd_data);
    p3_frame_q <= p2_frame_q;
    p3_base_q  <= p2_base_q;
    p3_ascii_q <= p2_ascii_q;
    p4_frame_q <= p3_frame_q;
    p4_base_q  <= p3_base_q;
    p4_ascii_q <= p3_ascii_q;
  end

  assign lp_rd_valid_o = p1_valid_q && (section_q == SectionQuals) && (path_rd_data != '0);
  assign lp_rd_bank_o  = chunk_q.bank;
  assign lp_rd_frame_o = p1_frame_q;
  assign lp_rd_class_o = path_rd_data;

  // Index 0 for a log-probability of 0 or above, else min(255, -y / 32)
  always_comb begin
    logic signed [LogProbWidth:0] negated;
    negated = -(LogProbWidth + 1)'($signed(lp_rd_data_i));
    if (negated[LogProbWidth]) begin
      qual_index = '0;
    end else if (negated[LogProbWidth-1:QualShift+8] != '0) begin
      qual_index = '1;
    end else begin
      qual_index = negated[QualShift+:8];
    end
  end

  // The index is registered so that no path runs from the logit bank of the
  // beam unit through this unit into the quality table
  always_ff @(posedge clk_i) begin
    p3_qual_index_q <= qual_index;
  end

  assign qual_req_valid_o = p3_valid_q && (section_q == SectionQuals) && p3_base_q;
  assign qual_req_slot_o = chunk_q.chunk.slot;
  assign qual_req_index_o = p3_qual_index_q;

  assign p4_byte = (section_q == SectionQuals) ? qual_rsp_i : p4_ascii_q;

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------
  always_comb begin
    beat_data = beat_q;
    beat_push = 1'b0;
    beat_last = 1'b0;
    if (p4_valid_q) begin
      if (section_q == SectionMoves) begin
        beat_data[p4_frame_q[MoveIdxBits-1:0]] = p4_base_q;
        beat_push = (p4_frame_q[MoveIdxBits-1:0] == '1) ||
                    (count_t'(p4_frame_q) + 1'b1 == chunk_q.frames);
      end else if (p4_base_q) begin
        beat_data[placed_q[ByteIdxBits-1:0]*8+:8] = p4_byte;
        beat_push = (placed_q[ByteIdxBits-1:0] == '1) || (placed_q + 1'b1 == bases_q);
      end
    end
    if (beat_push) begin
      beat_last = (beats_made_q + 1'b1 == section_beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q     <= '0;
      beats_made_q <= '0;
    end else if (state_q != TraceFill) begin
      placed_q     <= '0;
      beats_made_q <= '0;
    end else begin
      if (p4_valid_q && p4_base_q && section_q != SectionMoves) begin
        placed_q <= placed_q + 1'b1;
      end
      if (beat_push) begin
        beats_made_q <= beats_made_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q != TraceFill) || beat_push) begin
      beat_q <= '0;
    end else begin
      beat_q <= beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Section buffer
  // ---------------------------------------------------------------------------
  // A section is held whole before its request goes out, so that its beats
  // follow the request at one per cycle and never hold the write channel of
  // the DMA. The macro pins are driven from registers of their own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_we_q <= 1'b0;
    end else begin
      buf_we_q <= beat_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      buf_wr_addr_q <= buf_addr_t'(beats_made_q);
      buf_wr_data_q <= beat_data;
    end
  end

  cgn_ram_1r1w #(
      .Width(BeatBits),
      .Depth(BufDepth)
  ) u_buf (
      .clk_i    (clk_i),
      .rd_en_i  (buf_rd_en_q),
      .rd_addr_i(buf_rd_addr_q),
      .rd_data_o(buf_rd_data),
      .wr_en_i  (buf_we_q),
      .wr_addr_i(buf_wr_addr_q),
      .wr_data_i(buf_wr_data_q)
  );

  // ---------------------------------------------------------------------------
  // Write-out
  // ---------------------------------------------------------------------------
  // Reads start once the request is valid, since it cannot be withdrawn, and
  // a read is started only while the beat FIFO has room for it and for the
  // two reads still in flight.
  assign out_room = (32'(beat_count) + 32'(buf_rd_en_q) + 32'(buf_data_valid_q)) < BeatDepth;
  assign out_read = (((state_q == TraceReq) && res_req_valid_o) || (state_q == TraceSend)) &&
                    (BeatsWidth'(out_index_q) != section_beats) && out_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q      <= '0;
      buf_rd_en_q      <= 1'b0;
      buf_rd_last_q    <= 1'b0;
      buf_data_valid_q <= 1'b0;
      buf_data_last_q  <= 1'b0;
      burst_open_q     <= 1'b0;
    end else begin
      if (state_q == TraceFill) begin
        out_index_q <= '0;
      end else if (out_read) begin
        out_index_q <= out_index_q + 1'b1;
      end
      buf_rd_en_q      <= out_read;
      buf_data_valid_q <= buf_rd_en_q;
      buf_data_last_q  <= buf_rd_last_q;
      if (out_read) begin
        buf_rd_last_q <= (BeatsWidth'(out_index_q) + 1'b1 == section_beats);
      end
      if (req_fire) begin
        burst_open_q <= 1'b1;
      end else if (wdat_fire && res_wdat_o.last) begin
        burst_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_read) begin
      buf_rd_addr_q <= buf_addr_t'(out_index_q);
    end
  end

  assign beat_in = '{data: buf_rd_data, last: buf_data_last_q};

  cgn_fifo #(
      .T    (beat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (buf_data_valid_q),
      .in_ready_o (beat_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(res_wdat_ready_i && burst_open_q),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  // Beats read ahead of the request wait until it is accepted
  assign res_wdat_valid_o = beat_valid && burst_open_q;
  assign res_wdat_o       = '{data: beat_out.data, strb: '1, last: beat_out.last};

  // ---------------------------------------------------------------------------
  // Requests, bank release, completion
  // ---------------------------------------------------------------------------
  // One request at a time, so a failed write stops every later one
  assign res_req_valid_o = (state_q == TraceReq) && !err_q && (pending_q == '0) &&
                           (section_beats != '0);
  assign res_req_o = '{
          addr: chunk_q.chunk.result_addr + dram_addr_t'(section_offset(section_q)),
          beats: section_beats,
          ctx: chunk_q.chunk.ctx
      };

  // The logit bank is released once the quality section is past, or skipped
  assign bank_free_valid_o = !bank_freed_q &&
                             (((state_q == TraceFill || state_q == TraceReq || state_q == TraceSend) &&
                               section_q == SectionMoves) || (state_q == TraceWait));
  assign bank_free_bank_o = chunk_q.bank;

  assign done_valid_o = (state_q == TraceWait) && (pending_q == '0);
  assign done_o = '{
          ctx: chunk_q.chunk.ctx,
          status: err_q ? StatusBus : StatusOk,
          bases: bases_q,
          frames: chunk_q.frames
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wrsp_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrsp_fire |-> res_wrsp_i.ctx == chunk_q.chunk.ctx);

  a_beat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_data_valid_q |-> beat_ready);

  a_buf_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == TraceFill |-> 32'(section_beats) <= BufDepth);

  a_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> !burst_open_q);

  a_burst_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdat_fire && res_wdat_o.last |-> beat_count == 1 && !buf_rd_en_q && !buf_data_valid_q);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_o && !res_req_ready_i |=> res_req_valid_o && $stable(
      res_req_o
  ));

  a_wdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_wdat_valid_o && !res_wdat_ready_i |=> res_wdat_valid_o && $stable(
      res_wdat_o
  ));

  a_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wrsp_fire && pending_q == '0 && !req_fire));

  a_bp_write_idle_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bp_we_i && state_q == TraceWalk |-> bp_bank_i != chunk_q.bank);

  for (genvar b = 0; b < NumBanks; b++) begin : g_assert_bank
    a_rd_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_issue && chunk_q.bank == b[0] |-> g_bank[b].rd_addr_q == walk_issue_q[FrameWidth-2:0]);
  end

  a_walk_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_q |-> int'(walk_class) < NumClasses);

  a_bank_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_free_valid_o |=> !bank_free_valid_o);

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |=> !done_valid_o);

  a_no_data_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> state_q == TraceFill);
`endif

endmodule
