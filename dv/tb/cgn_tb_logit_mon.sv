// =============================================================================
// cgn_tb_logit_mon.sv
// Logits of every decoder lane against the model
// =============================================================================

// The chunk in a bank is named by the lane's start record, and its logits are taken at dec_done, after
// which the bank is never written until it is freed. A chunk that completes with status BUS is skipped,
// because a failed read returns data the model does not know. Where a COMMIT met the dispatch, the
// dispatched MAD floor differs from the scoreboard's, so the model is run again with the dispatched floor.

// Monitors look at a few fields of the wide channel structs.
// verilator lint_off UNUSEDSIGNAL
module cgn_tb_logit_mon
  import cgn_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // Logit write port of each lane's beam unit
    input logic                                  logit_valid_i    [Cfg.NumLanes],
    input logic                                  logit_bank_i     [Cfg.NumLanes],
    input logic            [     FrameWidth-2:0] logit_frame_i    [Cfg.NumLanes],
    input logic            [NumClasses*LogitWidth-1:0] logit_data_i [Cfg.NumLanes],
    // Start and dec_done of each lane's beam unit
    input logic            [   Cfg.NumLanes-1:0] start_valid_i,
    input logic            [   Cfg.NumLanes-1:0] start_ready_i,
    input cgn_lane_start_t                       start_i,
    input logic                                  dec_done_valid_i [Cfg.NumLanes],
    input logic                                  dec_done_ready_i [Cfg.NumLanes],
    input cgn_lane_start_t                       dec_done_chunk_i [Cfg.NumLanes],
    // Bank release and done pulse of each lane's trace unit
    input logic            [   Cfg.NumLanes-1:0] bank_free_valid_i,
    input logic            [   Cfg.NumLanes-1:0] bank_free_bank_i,
    input logic            [   Cfg.NumLanes-1:0] done_valid_i,
    input cgn_lane_done_t                        done_i           [Cfg.NumLanes],
    // Completion event of cgn_cmd, one per completion written with OKAY
    input logic                                  cpl_valid_i,
    input cgn_cpl_t                              cpl_i
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned BankFrames = 1 << (FrameWidth - 1);
  localparam int unsigned WordBits = NumClasses * LogitWidth;

  cgn_tb_sb sb;

  // Writes of each bank since it was last taken, frame by frame. A frame holds a write of the
  // current fill when its generation equals the bank's.
  logic            [WordBits-1:0] bank_data   [NumLanes][2][BankFrames];
  int unsigned                    bank_wgen   [NumLanes][2][BankFrames];
  int unsigned                    bank_gen    [NumLanes][2];
  int unsigned                    bank_rewrite[NumLanes][2];
  bit                             bank_held   [NumLanes][2];
  int unsigned                    held_writes [NumLanes][2];

  // Starts taken by each lane, decoded in order
  cgn_lane_start_t                starts      [NumLanes][$];

  // The decoded chunk of each lane between dec_done and the trace unit's done pulse. The trace
  // unit takes dec_done only when it is idle, so there is at most one.
  bit                             rec_valid   [NumLanes];
  cgn_lane_start_t                rec_start   [NumLanes];
  logic            [WordBits-1:0] rec_data    [NumLanes][BankFrames];
  bit                             rec_written [NumLanes][BankFrames];
  int unsigned                    rec_rewrite [NumLanes];
  int unsigned                    rec_beyond  [NumLanes];
  int unsigned                    rec_first_beyond[NumLanes];

  // Chunks compared and not yet seen completing, by tag
  int unsigned                    compared_tags[logic [31:0]];

  // Summary
  int unsigned     chunks_compared;
  int unsigned     lane_chunks      [NumLanes];
  longint unsigned logits_compared;
  int unsigned     chunks_failed;
  int unsigned     chunks_bus;
  int unsigned     chunks_dropped;
  int unsigned     chunks_repredicted;
  int unsigned     cpl_checked;
  int unsigned     frames_rewritten;

  function automatic void attach(cgn_tb_sb scoreboard);
    sb = scoreboard;
  endfunction

  function automatic string class_name(int unsigned c);
    case (c)
      0: return "blank";
      1: return "A";
      2: return "C";
      3: return "G";
      default: return "T";
    endcase
  endfunction

  function automatic string where(int unsigned lane, cgn_lane_start_t s);
    return $sformatf("chunk tag %h (lane %0d, logit bank %0d, context %0d, %0d frames)", s.chunk.tag,
                     lane, s.bank, s.chunk.ctx, s.frames);
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison of a decoded chunk with the model
  // ---------------------------------------------------------------------------
  function automatic void compare(int unsigned lane);
    cgn_lane_start_t             s = rec_start[lane];
    cgn_tb_chunk                 chunk;
    cgn_cpl_t                    predicted;
    bit          [        255:0] cpl_bits;
    bit          [WordBits-1:0]  expected;
    int                          handle;
    bit                          own = 0;
    int unsigned                 frames = 32'(s.frames);
    int unsigned                 model_frames;
    int unsigned                 missing = 0;
    int unsigned                 first_missing = 0;
    int unsigned                 differ = 0;
    int unsigned                 bad_frame = 0;
    int unsigned                 bad_class = 0;
    logic        [LogitWidth-1:0] bad_expected;
    logic        [LogitWidth-1:0] bad_observed;
    int unsigned                 compared = 0;
    string                       problems = "";

    chunk = null;
    if (sb != null) begin
      for (int unsigned i = 0; i < sb.pending.size(); i++) begin
        if (sb.pending[i].desc.tag == s.chunk.tag && sb.pending[i].handle >= 0) begin
          chunk = sb.pending[i];
          break;
        end
      end
    end
    if (chunk == null) begin
      chunks_failed++;
      tb_fail($sformatf("logit check: %s decoded with status OK, but the scoreboard holds no prediction for it",
                        where(lane, s)));
      return;
    end

    handle    = chunk.handle;
    predicted = chunk.predicted;
    if (32'(s.chunk.mad_floor) != chunk.mad_floor) begin
      handle = cgn_model_predict(sb.slot_model[chunk.desc.slot], chunk.desc.sample_addr,
                                 32'(chunk.desc.samples), 32'(s.chunk.beam), 32'(s.chunk.mad_floor),
                                 Cfg.ArrayDim, Cfg.AccDepth, cpl_bits);
      predicted = cpl_bits;
      own       = 1;
      chunks_repredicted++;
    end
    model_frames = 32'(predicted.frames);

    for (int unsigned f = 0; f < frames && f < BankFrames; f++) begin
      if (!rec_written[lane][f]) begin
        if (missing == 0) first_missing = f;
        missing++;
        continue;
      end
      cgn_model_logits(handle, int'(f), expected);
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (f < model_frames && rec_data[lane][f][LogitWidth*c+:LogitWidth] == expected[LogitWidth*c+:LogitWidth]) begin
          compared++;
          continue;
        end
        if (differ == 0) begin
          bad_frame    = f;
          bad_class    = c;
          bad_expected = expected[LogitWidth*c+:LogitWidth];
          bad_observed = rec_data[lane][f][LogitWidth*c+:LogitWidth];
        end
        differ++;
      end
    end
    if (own) cgn_model_free(handle);

    chunks_compared++;
    lane_chunks[lane]++;
    logits_compared += 64'(compared + differ);
    frames_rewritten += rec_rewrite[lane];
    if (compared_tags.exists(s.chunk.tag)) compared_tags[s.chunk.tag]++;
    else compared_tags[s.chunk.tag] = 1;

    if (frames != model_frames) begin
      problems = {problems, $sformatf("; the start carries %0d frames, the model gives %0d", frames, model_frames)};
    end
    if (missing > 0) begin
      problems = {problems, $sformatf("; %0d of the %0d frames have no logit write, the first frame %0d", missing,
                                      frames, first_missing)};
    end
    if (rec_beyond[lane] > 0) begin
      problems = {problems, $sformatf("; %0d frames at or past the last frame were written, the first frame %0d",
                                      rec_beyond[lane], rec_first_beyond[lane])};
    end
    if (differ > 0) begin
      chunks_failed++;
      tb_fail($sformatf("logit check: %s frame %0d class %0d (%s): expected %0d (0x%04h), observed %0d (0x%04h); %0d of %0d logits differ%s",
                        where(lane, s), bad_frame, bad_class, class_name(bad_class),
                        $signed(bad_expected), bad_expected, $signed(bad_observed), bad_observed, differ,
                        compared + differ, problems));
    end else if (problems != "") begin
      chunks_failed++;
      tb_fail($sformatf("logit check: %s:%s", where(lane, s), problems.substr(1, problems.len() - 1)));
    end else begin
      tb_pass();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Port events
  // ---------------------------------------------------------------------------
  function automatic void clear_all();
    for (int unsigned l = 0; l < NumLanes; l++) begin
      chunks_dropped += 32'(starts[l].size());
      if (rec_valid[l]) chunks_dropped++;
      starts[l].delete();
      rec_valid[l] = 0;
      for (int unsigned b = 0; b < 2; b++) begin
        bank_gen[l][b]++;
        bank_rewrite[l][b] = 0;
        bank_held[l][b]    = 0;
        held_writes[l][b]  = 0;
      end
    end
    compared_tags.delete();
  endfunction

  function automatic void logit_write(int unsigned lane);
    int unsigned b = 32'(logit_bank_i[lane]);
    int unsigned f = 32'(logit_frame_i[lane]);
    if (bank_held[lane][b]) begin
      if (held_writes[lane][b] == 0) begin
        tb_fail($sformatf("logit check: lane %0d logit bank %0d written at frame %0d after its chunk was decoded and before the trace unit freed it",
                          lane, b, f));
      end
      held_writes[lane][b]++;
      return;
    end
    if (bank_wgen[lane][b][f] == bank_gen[lane][b]) bank_rewrite[lane][b]++;
    bank_wgen[lane][b][f] = bank_gen[lane][b];
    bank_data[lane][b][f] = logit_data_i[lane];
  endfunction

  function automatic void decoded(int unsigned lane);
    cgn_lane_start_t s;
    int unsigned     b;
    if (starts[lane].size() == 0) begin
      tb_fail($sformatf("logit check: lane %0d dec_done for tag %h with no start taken", lane,
                        dec_done_chunk_i[lane].chunk.tag));
      s = dec_done_chunk_i[lane];
    end else begin
      s = starts[lane].pop_front();
      if (s != dec_done_chunk_i[lane]) begin
        tb_fail($sformatf("logit check: lane %0d dec_done names tag %h, bank %0d, %0d frames; its start named tag %h, bank %0d, %0d frames",
                          lane, dec_done_chunk_i[lane].chunk.tag, dec_done_chunk_i[lane].bank,
                          dec_done_chunk_i[lane].frames, s.chunk.tag, s.bank, s.frames));
      end
    end
    if (rec_valid[lane]) begin
      tb_fail($sformatf("logit check: lane %0d decoded tag %h before the trace unit finished tag %h", lane,
                        s.chunk.tag, rec_start[lane].chunk.tag));
    end
    b = 32'(s.bank);
    rec_valid[lane]        = 1;
    rec_start[lane]        = s;
    rec_rewrite[lane]      = bank_rewrite[lane][b];
    rec_beyond[lane]       = 0;
    rec_first_beyond[lane] = 0;
    for (int unsigned f = 0; f < BankFrames; f++) begin
      bit written = (bank_wgen[lane][b][f] == bank_gen[lane][b]);
      rec_written[lane][f] = written;
      rec_data[lane][f]    = bank_data[lane][b][f];
      if (written && f >= 32'(s.frames)) begin
        if (rec_beyond[lane] == 0) rec_first_beyond[lane] = f;
        rec_beyond[lane]++;
      end
    end
    bank_gen[lane][b]++;
    bank_rewrite[lane][b] = 0;
    bank_held[lane][b]    = 1;
    held_writes[lane][b]  = 0;
  endfunction

  function automatic void lane_done(int unsigned lane);
    if (!rec_valid[lane]) begin
      tb_fail($sformatf("logit check: lane %0d done for context %0d with no decoded chunk", lane, done_i[lane].ctx));
      return;
    end
    rec_valid[lane] = 0;
    if (done_i[lane].ctx != rec_start[lane].chunk.ctx) begin
      tb_fail($sformatf("logit check: lane %0d done for context %0d, but it decoded %s", lane, done_i[lane].ctx,
                        where(lane, rec_start[lane])));
      return;
    end
    if (done_i[lane].status != StatusOk) begin
      chunks_bus++;
      return;
    end
    compare(lane);
  endfunction

  function automatic void completion();
    if (cpl_i.status != 8'(StatusOk) || cpl_i.frames == 0) return;
    if (compared_tags.exists(cpl_i.tag) && compared_tags[cpl_i.tag] > 0) begin
      compared_tags[cpl_i.tag]--;
      cpl_checked++;
    end else begin
      tb_fail($sformatf("logit check: completion of tag %h with status OK and %0d frames, but no logit of it was compared",
                        cpl_i.tag, cpl_i.frames));
    end
  endfunction

  initial begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        bank_gen[l][b] = 1;
        for (int unsigned f = 0; f < BankFrames; f++) bank_wgen[l][b][f] = 0;
      end
      rec_valid[l]   = 0;
      lane_chunks[l] = 0;
    end
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        clear_all();
      end else begin
        for (int unsigned l = 0; l < NumLanes; l++) begin
          if (logit_valid_i[l]) logit_write(l);
          if (start_valid_i[l] && start_ready_i[l]) starts[l].push_back(start_i);
          if (dec_done_valid_i[l] && dec_done_ready_i[l]) decoded(l);
          if (done_valid_i[l]) lane_done(l);
          if (bank_free_valid_i[l]) bank_held[l][bank_free_bank_i[l]] = 0;
        end
        if (cpl_valid_i) completion();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function automatic void report();
    string lanes = "";
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (l > 0) lanes = {lanes, " and "};
      lanes = {lanes, $sformatf("%0d", lane_chunks[l])};
    end
    tb_info($sformatf("logit check: %0d chunks and %0d logits compared (lanes %s), %0d failed, %0d OK completions matched; skipped %0d BUS, %0d dropped by reset; %0d predicted again with the dispatched MAD floor, %0d frames written twice",
                      chunks_compared, logits_compared, lanes, chunks_failed, cpl_checked, chunks_bus,
                      chunks_dropped, chunks_repredicted, frames_rewritten));
  endfunction

endmodule
// verilator lint_on UNUSEDSIGNAL
