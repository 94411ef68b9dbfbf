// =============================================================================
// tb_cgn_beam.sv
// Beam unit testbench against the reference decoder
// =============================================================================

module tb_cgn_beam;
  import cgn_pkg::*;
  import cgn_beam_pkg::*;

  localparam int NumDuts = 3;
  localparam int LaneDut = 2;
  localparam int NarrowHash = 8;
  localparam int MaxFrames = 1024;
  localparam longint Watchdog = 4_000_000;
  localparam int VecWidth = NumClasses * LogitWidth;

  // Chunk kinds
  localparam int KindRandom = 0;
  localparam int KindPeaked = 1;
  localparam int KindBlank = 2;
  localparam int KindRepeat = 3;
  localparam int KindExtreme = 4;
  localparam int KindFold = 5;
  localparam int KindHigh = 6;
  localparam int KindSoftmax = 7;

  // Log-probabilities of the directed softmax frames, taken from the specification
  localparam int LogZero13 = -262144;
  localparam int FiveEqual = -13185;
  localparam int TwoEqual = -5678;

  import "DPI-C" function void beam_ref_set_logit(
    input int frame,
    input int cls,
    input int value
  );
  import "DPI-C" function int beam_ref_run(
    input int width,
    input int hash_width,
    input int frames
  );
  import "DPI-C" function int beam_ref_bp(
    input int frame,
    input int slice
  );
  import "DPI-C" function int beam_ref_lp(
    input int frame,
    input int cls
  );
  import "DPI-C" function int beam_ref_survivors(input int frame);
  import "DPI-C" function int beam_ref_merges(input int frame);
  import "DPI-C" function int beam_ref_folds(input int frame);

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     passed;
  int     failed;

  initial begin
    clk    = 1'b0;
    rst_n  = 1'b0;
    cycle  = 0;
    passed = 0;
    failed = 0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no progress after %0d cycles", Watchdog);
    end
  end

  // ---------------------------------------------------------------------------
  // Devices under test, a full-hash and a narrow-hash build
  // ---------------------------------------------------------------------------
  logic                             logit_valid  [NumDuts];
  logic                             logit_bank   [NumDuts];
  logic            [FrameWidth-2:0] logit_frame  [NumDuts];
  logic            [  VecWidth-1:0] logit_data   [NumDuts];
  logic                             start_valid  [NumDuts];
  cgn_lane_start_t                  start        [NumDuts];
  logic                             start_ready  [NumDuts];
  logic                             bp_we        [NumDuts];
  logic                             bp_bank      [NumDuts];
  logic            [FrameWidth-2:0] bp_frame     [NumDuts];
  logic            [         255:0] bp_data      [NumDuts];
  logic                             bp_free_valid[NumDuts];
  logic                             bp_free_bank [NumDuts];
  logic                             done_valid   [NumDuts];
  cgn_lane_start_t                  done_chunk   [NumDuts];
  logic            [           4:0] done_best    [NumDuts];
  logic                             done_ready   [NumDuts];
  logic                             lp_valid     [NumDuts];
  logic                             lp_bank      [NumDuts];
  logic            [FrameWidth-2:0] lp_frame     [NumDuts];
  logic            [           2:0] lp_class     [NumDuts];
  logic            [ LogpWidth-1:0] lp_data      [NumDuts];

  for (genvar d = 0; d < NumDuts; d++) begin : g_dut
    cgn_beam #(
        .Cfg      (CgnDefaultCfg),
        .HashWidth((d == 1) ? NarrowHash : HashMaxWidth)
    ) u_dut (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .logit_valid_i   (logit_valid[d]),
        .logit_bank_i    (logit_bank[d]),
        .logit_frame_i   (logit_frame[d]),
        .logit_data_i    (logit_data[d]),
        .start_valid_i   (start_valid[d]),
        .start_i         (start[d]),
        .start_ready_o   (start_ready[d]),
        .bp_we_o         (bp_we[d]),
        .bp_bank_o       (bp_bank[d]),
        .bp_frame_o      (bp_frame[d]),
        .bp_data_o       (bp_data[d]),
        .bp_free_valid_i ((d == LaneDut) ? lane_bp_free_valid : bp_free_valid[d]),
        .bp_free_bank_i  ((d == LaneDut) ? lane_bp_free_bank : bp_free_bank[d]),
        .dec_done_valid_o(done_valid[d]),
        .dec_done_chunk_o(done_chunk[d]),
        .dec_done_best_o (done_best[d]),
        .dec_done_ready_i((d == LaneDut) ? lane_done_ready : done_ready[d]),
        .lp_rd_valid_i   ((d == LaneDut) ? lane_lp_valid : lp_valid[d]),
        .lp_rd_bank_i    ((d == LaneDut) ? lane_lp_bank : lp_bank[d]),
        .lp_rd_frame_i   ((d == LaneDut) ? lane_lp_frame : lp_frame[d]),
        .lp_rd_class_i   ((d == LaneDut) ? lane_lp_class : lp_class[d]),
        .lp_rd_data_o    (lp_data[d])
    );
  end

  // ---------------------------------------------------------------------------
  // Lane: a full-hash beam unit driving a trace unit
  // ---------------------------------------------------------------------------
  logic           [          15:0] lane_ctx_err;
  logic                            lane_bp_free_valid;
  logic                            lane_bp_free_bank;
  logic                            lane_done_ready;
  logic                            lane_lp_valid;
  logic                            lane_lp_bank;
  logic           [FrameWidth-2:0] lane_lp_frame;
  logic           [           2:0] lane_lp_class;
  logic                            qual_valid;
  slot_id_t                        qual_slot;
  logic           [           7:0] qual_index;
  logic           [           7:0] qual_rsp;
  logic                            res_req_valid;
  cgn_dma_req_t                    res_req;
  logic                            res_req_ready;
  logic                            res_wdat_valid;
  cgn_dma_wdata_t                  res_wdat;
  logic                            res_wdat_ready;
  logic                            res_wrsp_valid;
  cgn_dma_wrsp_t                   res_wrsp;
  logic                            lane_bank_free_valid;
  logic                            lane_bank_free_bank;
  logic                            lane_done_valid;
  cgn_lane_done_t                  lane_done;
  logic                            res_wrsp_ready;

  cgn_trace #(
      .Cfg(CgnDefaultCfg)
  ) u_trace (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bp_we_i          (bp_we[LaneDut]),
      .bp_bank_i        (bp_bank[LaneDut]),
      .bp_frame_i       (bp_frame[LaneDut]),
      .bp_data_i        (bp_data[LaneDut]),
      .bp_free_valid_o  (lane_bp_free_valid),
      .bp_free_bank_o   (lane_bp_free_bank),
      .dec_done_valid_i (done_valid[LaneDut]),
      .dec_done_chunk_i (done_chunk[LaneDut]),
      .dec_done_best_i  (done_best[LaneDut]),
      .dec_done_ready_o (lane_done_ready),
      .lp_rd_valid_o    (lane_lp_valid),
      .lp_rd_bank_o     (lane_lp_bank),
      .lp_rd_frame_o    (lane_lp_frame),
      .lp_rd_class_o    (lane_lp_class),
      .lp_rd_data_i     (lp_data[LaneDut]),
      .qual_req_valid_o (qual_valid),
      .qual_req_slot_o  (qual_slot),
      .qual_req_index_o (qual_index),
      .qual_rsp_i       (qual_rsp),
      .ctx_err_i        (lane_ctx_err),
      .res_req_valid_o  (res_req_valid),
      .res_req_o        (res_req),
      .res_req_ready_i  (res_req_ready),
      .res_wdat_valid_o (res_wdat_valid),
      .res_wdat_o       (res_wdat),
      .res_wdat_ready_i (res_wdat_ready),
      .res_wrsp_valid_i (res_wrsp_valid),
      .res_wrsp_i       (res_wrsp),
      .res_wrsp_ready_o (res_wrsp_ready),
      .bank_free_valid_o(lane_bank_free_valid),
      .bank_free_bank_o (lane_bank_free_bank),
      .done_valid_o     (lane_done_valid),
      .done_o           (lane_done)
  );

  // Quality tables and a write client with backpressure
  logic           [7:0] qual_table      [ 4] [256];
  cgn_dma_req_t         lane_reqs       [ $];
  cgn_dma_wdata_t       lane_beats      [ $];
  int                   rsp_due         [ $];
  logic                 lane_bank_freed [ 2];
  logic                 rsp_err         [ $];
  int                   fail_by_ctx     [16];
  int                   lane_errors;
  int                   lane_bus_chunks;
  int                   exp_err         [ 2];

  always @(posedge clk) begin
    if (qual_valid) begin
      qual_rsp <= qual_table[qual_slot][qual_index];
    end
  end

  always @(negedge clk) begin
    res_req_ready  = ($urandom_range(3) != 0);
    res_wdat_ready = ($urandom_range(2) != 0);
    res_wrsp_valid = rst_n && rsp_due.size() > 0 && rsp_due[0] <= int'(cycle);
    res_wrsp       = '0;
    if (rsp_due.size() > 0) begin
      res_wrsp.ctx = lane_reqs[lane_reqs.size()-1].ctx;
      res_wrsp.err = rsp_err[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (res_req_valid && res_req_ready) begin
        rsp_err.push_back(lane_reqs.size() == fail_by_ctx[res_req.ctx]);
        lane_reqs.push_back(res_req);
      end
      if (res_wdat_valid && res_wdat_ready) begin
        lane_beats.push_back(res_wdat);
        if (res_wdat.last) rsp_due.push_back(int'(cycle) + int'($urandom_range(1, 20)));
      end
      if (res_wrsp_valid && res_wrsp_ready) begin
        void'(rsp_due.pop_front());
        void'(rsp_err.pop_front());
      end
    end
  end

  // Merges of the narrow-hash build on the last candidate of a frame, and merges
  // of the candidate that follows a merge
  int   last_merges;
  int   chained_merges;
  logic reinsert_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      reinsert_seen <= 1'b0;
    end else begin
      if (g_dut[1].u_dut.u_queue.remove) begin
        if (g_dut[1].u_dut.u_search.last_slot_q[5]) last_merges++;
        if (reinsert_seen) chained_merges++;
      end
      reinsert_seen <= g_dut[1].u_dut.u_queue.reinsert;
    end
  end

  // Cycles in which a finished chunk waits for a busy trace unit
  int lane_done_waits;

  always @(posedge clk) begin
    if (rst_n && done_valid[LaneDut] && !lane_done_ready) lane_done_waits++;
  end

  // The trace unit frees the logit bank for the next chunk
  always @(negedge clk) begin
    if (rst_n && lane_bank_free_valid) begin
      lane_bank_freed[lane_bank_free_bank] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Back-pointer capture
  // ---------------------------------------------------------------------------
  logic   [255:0] seen_bp   [NumDuts][2] [MaxFrames];
  longint         seen_cycle[NumDuts][2] [MaxFrames];
  int             seen_count[NumDuts][2];

  always @(negedge clk) begin
    for (int d = 0; d < NumDuts; d++) begin
      if (rst_n && bp_we[d]) begin
        seen_bp[d][bp_bank[d]][bp_frame[d]]    = bp_data[d];
        seen_cycle[d][bp_bank[d]][bp_frame[d]] = cycle;
        seen_count[d][bp_bank[d]]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected values per bank
  // ---------------------------------------------------------------------------
  int   exp_bp        [  NumDuts] [         2] [MaxFrames] [         8];
  int   exp_lp        [  NumDuts] [         2] [MaxFrames] [NumClasses];
  int   exp_surv      [  NumDuts] [         2] [MaxFrames];
  int   exp_merges    [  NumDuts] [         2] [MaxFrames];
  int   exp_frames    [  NumDuts] [         2];
  int   exp_width     [  NumDuts] [         2];
  int   exp_kind      [  NumDuts] [         2];
  int   exp_tag       [  NumDuts] [         2];
  int   exp_bases     [  NumDuts] [         2] [        $];
  logic bank_ready    [  NumDuts] [         2];

  int   logits        [MaxFrames] [NumClasses];
  int   total_merges  [  NumDuts];
  int   total_folds   [  NumDuts];
  int   max_period    [       33];
  int   chunk_tag = 0;
  int   gen_bases     [        $];
  int   high_frames   [         3];
  int   gen_lp        [MaxFrames] [NumClasses];
  int   hand_lp       [  NumDuts] [         2] [MaxFrames] [NumClasses];
  logic hand_set      [  NumDuts] [         2];
  int   hand_checked;

  function automatic int clamp_width(int beam);
    if (beam < 1) return 1;
    if (beam > 32) return 32;
    return beam;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // ---------------------------------------------------------------------------
  // Chunk generation
  // ---------------------------------------------------------------------------
  // Peaked frames put 4.0 on one class and at most 0 on the others, so that class
  // has probability 0.93 or more.
  task automatic peaked_frame(int f, int cls);
    for (int c = 0; c < NumClasses; c++) begin
      logits[f][c] = (c == cls) ? 4096 : rand_range(-3072, 0);
    end
  endtask

  task automatic make_chunk(int kind, int frames);
    int path [$];
    int prev;
    gen_bases.delete();
    case (kind)
      KindRandom: begin
        for (int f = 0; f < frames; f++) begin
          for (int c = 0; c < NumClasses; c++) begin
            logits[f][c] = rand_range(-4096, 4096);
          end
        end
      end
      KindExtreme: begin
        for (int f = 0; f < frames; f++) begin
          for (int c = 0; c < NumClasses; c++) begin
            case ($urandom_range(
                3
            ))
              0: logits[f][c] = -32768;
              1: logits[f][c] = 32767;
              default: logits[f][c] = rand_range(-32768, 32767);
            endcase
          end
        end
      end
      KindHigh: begin
        // Two to five classes near the top of the range, the others over the full
        // range; some frames with 32767 on several classes, some with five -32768
        for (int f = 0; f < frames; f++) begin
          int pick;
          logic [NumClasses-1:0] high;
          pick = int'($urandom_range(7));
          do high = NumClasses'($urandom); while ($countones(high) < 2);
          for (int c = 0; c < NumClasses; c++) begin
            if (high[c]) logits[f][c] = (pick == 1) ? 32767 : rand_range(32000, 32767);
            else logits[f][c] = ($urandom_range(3) == 0) ? -32768 : rand_range(-32768, 32767);
          end
          if (pick == 0) begin
            for (int c = 0; c < NumClasses; c++) logits[f][c] = -32768;
          end
          // Frames made: with two or more logits at 32000 or above, with two or
          // more at 32767, with five -32768
          begin
            int top;
            int full;
            int empty;
            top   = 0;
            full  = 0;
            empty = 0;
            for (int c = 0; c < NumClasses; c++) begin
              if (logits[f][c] >= 32000) top++;
              if (logits[f][c] == 32767) full++;
              if (logits[f][c] == -32768) empty++;
            end
            if (top >= 2) high_frames[0]++;
            if (full >= 2) high_frames[1]++;
            if (empty == NumClasses) high_frames[2]++;
          end
        end
      end
      KindPeaked: begin
        for (int f = 0; f < frames; f++) begin
          path.push_back(($urandom_range(9) < 4) ? 0 : rand_range(1, 4));
        end
      end
      KindSoftmax: begin
        // Frames whose log-probabilities follow from the rules by hand: log zeros,
        // offsets at and just inside 32 nats, five and two equal logits
        for (int f = 0; f < frames; f++) begin
          int one;
          int two;
          one = (f / 7) % NumClasses;
          two = (one + 1 + (f / 35) % (NumClasses - 1)) % NumClasses;
          for (int c = 0; c < NumClasses; c++) begin
            logits[f][c] = -32768;
            gen_lp[f][c] = LogZero13;
          end
          case (f % 7)
            0: begin
              for (int c = 0; c < NumClasses; c++) gen_lp[f][c] = FiveEqual;
            end
            1: begin
              logits[f][one] = rand_range(-32767, 32767);
              gen_lp[f][one] = 0;
            end
            2: begin
              logits[f][one] = 16384;
              logits[f][two] = -16384;
              gen_lp[f][one] = 0;
            end
            3: begin
              logits[f][one] = 16384;
              logits[f][two] = -16383;
              gen_lp[f][one] = 0;
              gen_lp[f][two] = -262136;
            end
            4: begin
              for (int c = 0; c < NumClasses; c++) begin
                logits[f][c] = 32767;
                gen_lp[f][c] = FiveEqual;
              end
            end
            5: begin
              logits[f][one] = 32767;
              logits[f][two] = 32767;
              gen_lp[f][one] = TwoEqual;
              gen_lp[f][two] = TwoEqual;
            end
            default: begin
              int level;
              level = rand_range(-32767, 32767);
              logits[f][one] = level;
              logits[f][two] = level;
              gen_lp[f][one] = TwoEqual;
              gen_lp[f][two] = TwoEqual;
            end
          endcase
        end
      end
      KindBlank: begin
        for (int f = 0; f < frames; f++) begin
          path.push_back(0);
        end
      end
      KindFold: begin
        // Blank at 0.96 and each base at 0.01, then A at 0.96 in frame 10: the base
        // must be traced to frame 10 through the folded extension
        for (int f = 0; f < frames; f++) begin
          for (int c = 0; c < NumClasses; c++) begin
            logits[f][c] = (c == ((f == 10) ? 1 : 0)) ? 4673 : 0;
          end
        end
        if (frames > 10) gen_bases.push_back(1);
      end
      default: begin
        // Runs of one base, split by runs of blank, often repeating the base
        int base = rand_range(1, 4);
        while (path.size() < frames) begin
          int run = rand_range(1, 3);
          for (int i = 0; i < run && path.size() < frames; i++) path.push_back(base);
          run = rand_range(1, 2);
          for (int i = 0; i < run && path.size() < frames; i++) path.push_back(0);
          if ($urandom_range(2) == 0) base = rand_range(1, 4);
        end
      end
    endcase
    if (kind == KindPeaked || kind == KindBlank || kind == KindRepeat) begin
      prev = 0;
      for (int f = 0; f < frames; f++) begin
        peaked_frame(f, path[f]);
        if (path[f] != 0 && path[f] != prev) gen_bases.push_back(path[f]);
        prev = path[f];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Producer: logits, reference, start
  // ---------------------------------------------------------------------------
  task automatic produce(int d, int bank, int kind, int frames, int beam);
    cgn_lane_start_t s;
    int width;
    int merges;
    width = clamp_width(beam);
    while (!bank_ready[d][bank]) @(negedge clk);
    bank_ready[d][bank] = 1'b0;
    make_chunk(kind, frames);
    exp_bases[d][bank] = gen_bases;
    hand_set[d][bank]  = (kind == KindSoftmax);
    if (kind == KindSoftmax) begin
      for (int f = 0; f < frames; f++) begin
        for (int c = 0; c < NumClasses; c++) hand_lp[d][bank][f][c] = gen_lp[f][c];
      end
    end

    for (int f = 0; f < frames; f++) begin
      for (int c = 0; c < NumClasses; c++) begin
        beam_ref_set_logit(f, c, logits[f][c]);
      end
    end
    merges = beam_ref_run(width, (d == 1) ? NarrowHash : HashMaxWidth, frames);
    total_merges[d] += merges;
    for (int f = 0; f < frames; f++) begin
      for (int i = 0; i < 8; i++) exp_bp[d][bank][f][i] = beam_ref_bp(f, i);
      for (int c = 0; c < NumClasses; c++) exp_lp[d][bank][f][c] = beam_ref_lp(f, c);
      exp_surv[d][bank][f]   = beam_ref_survivors(f);
      exp_merges[d][bank][f] = beam_ref_merges(f);
      total_folds[d] += beam_ref_folds(f);
    end
    exp_frames[d][bank] = frames;
    exp_width[d][bank]  = width;
    exp_kind[d][bank]   = kind;
    chunk_tag++;
    exp_tag[d][bank] = chunk_tag;
    if (d == LaneDut) begin
      exp_err[bank] = (lane_errors != 0) ? int'($urandom_range(2)) : 0;
      fail_by_ctx[chunk_tag%16] = (exp_err[bank] == 2) ? int'($urandom_range(2)) : -1;
      lane_ctx_err[chunk_tag%16] = (exp_err[bank] == 1);
    end
    seen_count[d][bank] = 0;

    // Logit writes with gaps
    for (int f = 0; f < frames; f++) begin
      while ($urandom_range(3) == 0) @(negedge clk);
      logit_valid[d] = 1'b1;
      logit_bank[d]  = bank[0];
      logit_frame[d] = (FrameWidth - 1)'(f);
      for (int c = 0; c < NumClasses; c++) begin
        logit_data[d][c*LogitWidth+:LogitWidth] = 16'(logits[f][c]);
      end
      @(negedge clk);
      logit_valid[d] = 1'b0;
    end

    // Start, held until taken
    s                   = '0;
    s.chunk.tag         = 32'(chunk_tag);
    s.chunk.slot        = 2'(chunk_tag % 4);
    s.chunk.ctx         = 4'(chunk_tag % 16);
    s.chunk.result_addr = 40'h40_0000_0000 + 40'(chunk_tag) * 40'h1000;
    s.chunk.beam        = BeamWidth'(beam);
    s.bank              = bank[0];
    s.frames            = FrameWidth'(frames);
    repeat ($urandom_range(3)) @(negedge clk);
    start_valid[d] = 1'b1;
    start[d]       = s;
    forever begin
      if (start_ready[d]) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    start_valid[d] = 1'b0;
    start[d]       = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Consumer: done, checks, log-probability reads, bank release
  // ---------------------------------------------------------------------------
  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  task automatic check_decode(int d, int bank, cgn_lane_start_t got);
    int frames;
    int width;
    int bp_errors;
    int period_errors;
    int worst;
    int rank;
    int cls;
    int bases[$];


    frames = exp_frames[d][bank];
    width  = exp_width[d][bank];
    check(
        got.bank == bank[0] && int'(got.frames) == frames && int'(got.chunk.tag) == exp_tag[d][bank],
        $sformatf(
        "dut %0d done record bank %0d frames %0d tag %0d", d, got.bank, got.frames, got.chunk.tag));
    check(seen_count[d][bank] == frames, $sformatf(
          "dut %0d bank %0d: %0d back-pointer writes for %0d frames",
          d,
          bank,
          seen_count[d][bank],
          frames
          ));

    // Back-pointer words and frame periods
    bp_errors     = 0;
    period_errors = 0;
    worst         = 0;
    for (int f = 0; f < frames; f++) begin
      for (int i = 0; i < 8; i++) begin
        if (seen_bp[d][bank][f][32*i+:32] !== 32'(exp_bp[d][bank][f][i])) begin
          if (bp_errors < 4) begin
            $display("  dut %0d frame %0d slice %0d: got %08h expected %08h", d, f, i,
                     seen_bp[d][bank][f][32*i+:32], exp_bp[d][bank][f][i]);
          end
          bp_errors++;
        end
      end
      if (f > 0) begin
        int period;
        int expected;
        period   = int'(seen_cycle[d][bank][f] - seen_cycle[d][bank][f-1]);
        expected = 5 * exp_surv[d][bank][f-1] + 7 + 5 * exp_merges[d][bank][f];
        if (period != expected) begin
          if (period_errors < 4) begin
            $display("  dut %0d frame %0d: period %0d expected %0d", d, f, period, expected);
          end
          period_errors++;
        end
        if (exp_merges[d][bank][f] == 0 && period > worst) worst = period;
      end
    end
    check(bp_errors == 0, $sformatf(
          "dut %0d W %0d F %0d: %0d back-pointer slices differ", d, width, frames, bp_errors));
    check(period_errors == 0, $sformatf(
          "dut %0d W %0d: %0d frame periods differ", d, width, period_errors));
    if (d == 0 && worst > max_period[width]) max_period[width] = worst;

    // Bases from the device's back-pointers
    if (exp_kind[d][bank] != KindRandom && exp_kind[d][bank] != KindExtreme &&
        exp_kind[d][bank] != KindHigh && exp_kind[d][bank] != KindSoftmax && frames > 0) begin
      rank = 0;
      for (int f = frames - 1; f >= 0; f--) begin
        logic [7:0] entry;
        entry = seen_bp[d][bank][f][8*rank+:8];
        cls   = int'(entry[7:5]);
        if (cls != 0) bases.push_front(cls);
        rank = int'(entry[4:0]);
      end
      check(bases == exp_bases[d][bank], $sformatf(
            "dut %0d kind %0d W %0d: %0d bases, expected %0d",
            d,
            exp_kind[d][bank],
            width,
            bases.size(),
            exp_bases[d][bank].size()
            ));
    end

  endtask

  task automatic consume(int d, int bank);
    cgn_lane_start_t got;
    int frames;
    int lp_errors;
    int hand_errors;
    int pend_frame;
    int pend_class;
    logic pend;

    forever begin
      done_ready[d] = ($urandom_range(3) != 0);
      if (done_valid[d] && done_ready[d]) begin
        got = done_chunk[d];
        check(done_best[d] == '0, $sformatf("dut %0d best rank %0d", d, done_best[d]));
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    done_ready[d] = 1'b0;

    check_decode(d, bank, got);
    frames    = exp_frames[d][bank];

    // Log-probability read-back with gaps
    lp_errors   = 0;
    hand_errors = 0;
    pend        = 1'b0;
    for (int f = 0; f <= frames; f++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (f == frames && c > 0) break;
        if (pend) begin
          if (int'($signed(lp_data[d])) != exp_lp[d][bank][pend_frame][pend_class]) begin
            if (lp_errors < 4) begin
              $display("  dut %0d lp frame %0d class %0d: got %0d expected %0d", d, pend_frame,
                       pend_class, $signed(lp_data[d]), exp_lp[d][bank][pend_frame][pend_class]);
            end
            lp_errors++;
          end
          if (hand_set[d][bank]) hand_checked++;
          if (hand_set[d][bank] &&
              int'($signed(lp_data[d])) != hand_lp[d][bank][pend_frame][pend_class]) begin
            if (hand_errors < 4) begin
              $display("  dut %0d lp frame %0d class %0d: got %0d, rules give %0d", d, pend_frame,
                       pend_class, $signed(lp_data[d]), hand_lp[d][bank][pend_frame][pend_class]);
            end
            hand_errors++;
          end
          pend = 1'b0;
        end
        lp_valid[d] = 1'b0;
        if (f < frames) begin
          while ($urandom_range(4) == 0) @(negedge clk);
          lp_valid[d] = 1'b1;
          lp_bank[d]  = bank[0];
          lp_frame[d] = (FrameWidth - 1)'(f);
          lp_class[d] = 3'(c);
          pend        = 1'b1;
          pend_frame  = f;
          pend_class  = c;
          @(negedge clk);
          lp_valid[d] = 1'b0;
        end
      end
    end
    check(lp_errors == 0, $sformatf(
          "dut %0d F %0d: %0d log-probabilities differ", d, frames, lp_errors));
    if (hand_set[d][bank]) begin
      check(hand_errors == 0, $sformatf(
            "dut %0d F %0d: %0d log-probabilities differ from the directed frames", d, frames,
            hand_errors));
    end

    // Release the back-pointer bank, then the logit bank
    repeat ($urandom_range(4)) @(negedge clk);
    bp_free_valid[d] = 1'b1;
    bp_free_bank[d]  = bank[0];
    @(negedge clk);
    bp_free_valid[d] = 1'b0;
    bank_ready[d][bank] = 1'b1;
  endtask

  function automatic int quality_index(int lp);
    if (lp >= 0) return 0;
    if (-lp / 32 > 255) return 255;
    return -lp / 32;
  endfunction

  task automatic consume_lane(int bank);
    int                     d;
    int                     frames;
    int                     slot;
    int                     rank;
    int                     path        [MaxFrames];
    logic            [ 7:0] base_bytes  [        $];
    logic            [ 7:0] qual_bytes  [        $];
    cgn_dma_req_t           exp_req     [        $];
    cgn_dma_wdata_t         exp_beat    [        $];
    cgn_dma_req_t           got_req     [        $];
    cgn_dma_wdata_t         got_beat    [        $];
    cgn_lane_done_t         got_done;
    logic                   expect_bus;
    cgn_lane_start_t        record;
    logic            [39:0] base_addr;
    int                     beat_errors;

    d = LaneDut;
    while (!lane_done_valid) @(negedge clk);
    got_done = lane_done;
    got_req  = lane_reqs;
    got_beat = lane_beats;
    lane_reqs.delete();
    lane_beats.delete();
    @(negedge clk);

    frames = exp_frames[d][bank];
    record = '0;
    record.bank = bank[0];
    record.frames = FrameWidth'(frames);
    record.chunk.tag = 32'(exp_tag[d][bank]);
    check_decode(d, bank, record);

    // Reference traceback from the reference back-pointers
    slot = exp_tag[d][bank] % 4;
    rank = 0;
    for (int f = frames - 1; f >= 0; f--) begin
      int entry;
      entry   = (exp_bp[d][bank][f][rank/4] >> (8 * (rank % 4))) & 255;
      path[f] = entry >> 5;
      rank    = entry & 31;
    end
    for (int f = 0; f < frames; f++) begin
      if (path[f] != 0) begin
        base_bytes.push_back(
            (path[f] == 1) ? 8'h41 : (path[f] == 2) ? 8'h43 : (path[f] == 3) ? 8'h47 : 8'h54);
        qual_bytes.push_back(qual_table[slot][quality_index(exp_lp[d][bank][f][path[f]])]);
      end
    end
    base_addr = 40'h40_0000_0000 + 40'(exp_tag[d][bank]) * 40'h1000;
    for (int section = 0; section < 3; section++) begin
      cgn_dma_req_t r;
      int beats;
      beats = (section == 2) ? (frames + 255) / 256 : (base_bytes.size() + 31) / 32;
      if (beats == 0) continue;
      r.addr  = base_addr + 40'((section == 0) ? 0 : (section == 1) ? 1024 : 2048);
      r.beats = 16'(beats);
      r.ctx   = 4'(exp_tag[d][bank] % 16);
      exp_req.push_back(r);
      for (int b = 0; b < beats; b++) begin
        cgn_dma_wdata_t w;
        w.data = '0;
        w.strb = '1;
        w.last = (b == beats - 1);
        for (int i = 0; i < 256 && section == 2; i++) begin
          if (b * 256 + i < frames) w.data[i] = (path[b*256+i] != 0);
        end
        for (int i = 0; i < 32 && section != 2; i++) begin
          if (b * 32 + i < base_bytes.size()) begin
            w.data[8*i+:8] = (section == 0) ? base_bytes[b*32+i] : qual_bytes[b*32+i];
          end
        end
        exp_beat.push_back(w);
      end
    end

    // A context error writes nothing, a failed write ends the writes after it
    expect_bus = 1'b0;
    if (exp_err[bank] == 1) begin
      expect_bus = 1'b1;
      exp_req.delete();
      exp_beat.delete();
    end else if (exp_err[bank] == 2 && fail_by_ctx[exp_tag[d][bank]%16] < exp_req.size()) begin
      expect_bus = 1'b1;
      while (exp_req.size() > fail_by_ctx[exp_tag[d][bank]%16] + 1) begin
        repeat (exp_req[exp_req.size()-1].beats) void'(exp_beat.pop_back());
        void'(exp_req.pop_back());
      end
    end
    if (expect_bus) lane_bus_chunks++;
    lane_ctx_err[exp_tag[d][bank]%16] = 1'b0;
    fail_by_ctx[exp_tag[d][bank]%16]  = -1;

    check(
        got_done.status == (expect_bus ? StatusBus : StatusOk) &&
          int'(got_done.bases) == base_bytes.size() &&
          int'(got_done.frames) == frames && int'(got_done.ctx) == exp_tag[d][bank] % 16,
        $sformatf(
        "lane done: status %0d bases %0d frames %0d, expected bases %0d frames %0d",
        got_done.status,
        got_done.bases,
        got_done.frames,
        base_bytes.size(),
        frames
        ));
    check(got_req == exp_req, $sformatf(
          "lane: %0d requests, expected %0d", got_req.size(), exp_req.size()));
    beat_errors = 0;
    foreach (exp_beat[i]) begin
      if (i >= got_beat.size() || got_beat[i] != exp_beat[i]) beat_errors++;
    end
    while (!lane_bank_freed[bank]) @(negedge clk);
    lane_bank_freed[bank] = 1'b0;
    bank_ready[d][bank]   = 1'b1;
    check(beat_errors == 0 && got_beat.size() == exp_beat.size(), $sformatf(
          "lane F %0d: %0d of %0d result beats differ (%0d received)",
          frames,
          beat_errors,
          exp_beat.size(),
          got_beat.size()
          ));
  endtask

  // Reset with every lane idle in the testbench, then free every bank again. The
  // write client of the lane is reset with it.
  task automatic pulse_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    lane_reqs.delete();
    lane_beats.delete();
    rsp_due.delete();
    rsp_err.delete();
    lane_bank_freed[0] = 1'b0;
    lane_bank_freed[1] = 1'b0;
    rst_n = 1'b1;
    for (int d = 0; d < NumDuts; d++) begin
      bank_ready[d][0] = 1'b1;
      bank_ready[d][1] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  typedef struct {
    int kind;
    int frames;
    int beam;
  } chunk_spec_t;

  task automatic run_chunks(int d, chunk_spec_t specs[$]);
    fork
      begin
        for (int k = 0; k < specs.size(); k++) begin
          produce(d, k % 2, specs[k].kind, specs[k].frames, specs[k].beam);
        end
      end
      begin
        for (int k = 0; k < specs.size(); k++) begin
          if (d == LaneDut) consume_lane(k % 2);
          else consume(d, k % 2);
        end
      end
    join
  endtask

  function automatic chunk_spec_t spec(int kind, int frames, int beam);
    chunk_spec_t s;
    s.kind   = kind;
    s.frames = frames;
    s.beam   = beam;
    return s;
  endfunction

  initial begin
    chunk_spec_t specs[$];
    int merges_before;
    int reset_delays[$] = '{0, 1, 3, 9, 13, 14, 15, 20, 33, 60};
    hand_checked = 0;
    last_merges = 0;
    chained_merges = 0;

    for (int d = 0; d < NumDuts; d++) begin
      logit_valid[d]   = 1'b0;
      logit_bank[d]    = 1'b0;
      logit_frame[d]   = '0;
      logit_data[d]    = '0;
      start_valid[d]   = 1'b0;
      start[d]         = '0;
      bp_free_valid[d] = 1'b0;
      bp_free_bank[d]  = 1'b0;
      done_ready[d]    = 1'b0;
      lp_valid[d]      = 1'b0;
      lp_bank[d]       = 1'b0;
      lp_frame[d]      = '0;
      lp_class[d]      = '0;
      bank_ready[d][0] = 1'b1;
      bank_ready[d][1] = 1'b1;
      total_merges[d]  = 0;
      total_folds[d]   = 0;
      hand_set[d][0]   = 1'b0;
      hand_set[d][1]   = 1'b0;
    end
    for (int w = 0; w <= 32; w++) max_period[w] = 0;
    for (int i = 0; i < 3; i++) high_frames[i] = 0;
    lane_bank_freed[0] = 1'b0;
    lane_ctx_err = '0;
    lane_errors = 0;
    lane_bus_chunks = 0;
    for (int c = 0; c < 16; c++) fail_by_ctx[c] = -1;
    lane_bank_freed[1] = 1'b0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Width 1: random, greedy on peaked chunks, blank, repeats
    specs = {
      spec(KindRandom, 60, 1),
      spec(KindPeaked, 120, 1),
      spec(KindPeaked, 200, 1),
      spec(KindPeaked, 90, 1),
      spec(KindBlank, 50, 1),
      spec(KindRepeat, 150, 1),
      spec(KindRandom, 1, 1),
      spec(KindPeaked, 333, 1)
    };
    run_chunks(0, specs);

    // Width 2 and 8
    specs = {
      spec(KindRandom, 80, 2),
      spec(KindRandom, 120, 2),
      spec(KindRepeat, 100, 2),
      spec(KindRandom, 150, 8),
      spec(KindRandom, 90, 8),
      spec(KindRepeat, 200, 8),
      spec(KindBlank, 64, 8),
      spec(KindRandom, 0, 8),
      spec(KindRandom, 110, 8)
    };
    run_chunks(0, specs);

    // Width 32, including a full-length chunk
    specs = {
      spec(KindRandom, 150, 32),
      spec(KindRepeat, 120, 32),
      spec(KindRandom, 1024, 32),
      spec(KindBlank, 40, 32)
    };
    run_chunks(0, specs);

    // Saturating logits, clamped widths, mixed widths
    specs = {
      spec(KindExtreme, 100, 4),
      spec(KindExtreme, 100, 32),
      spec(KindRandom, 70, 0),
      spec(KindRandom, 70, 45),
      spec(KindRandom, 100, 5),
      spec(KindRandom, 100, 17)
    };
    run_chunks(0, specs);

    // Two or more logits near +32767 and all-(-32768) frames, where the normalizer
    // of the logits themselves would pass the Q5.13 maximum
    specs = {
      spec(KindHigh, 100, 1),
      spec(KindHigh, 150, 8),
      spec(KindHigh, 200, 32),
      spec(KindHigh, 60, 1),
      spec(KindHigh, 90, 8),
      spec(KindHigh, 120, 32)
    };
    run_chunks(0, specs);
    $display("high-logit frames: %0d with 2+ logits >= 32000, %0d with 2+ at 32767, %0d all -32768",
             high_frames[0], high_frames[1], high_frames[2]);
    check(high_frames[0] > 0 && high_frames[1] > 0 && high_frames[2] > 0,
          "high-logit chunks lack frames near +32767, at 32767 or all -32768");

    // Narrow hash: collisions through the queue merge
    merges_before = total_merges[1];
    specs = {
      spec(KindRandom, 120, 8),
      spec(KindRandom, 120, 32),
      spec(KindRandom, 200, 32),
      spec(KindRepeat, 150, 16),
      spec(KindExtreme, 100, 32),
      spec(KindHigh, 100, 8),
      spec(KindRandom, 80, 1)
    };
    run_chunks(1, specs);
    check(total_merges[1] - merges_before > 0, "narrow hash build saw no queue merge");
    check(last_merges > 0 && chained_merges > 0, $sformatf(
          "narrow hash build: %0d merges on a frame's last candidate, %0d right after a merge",
          last_merges, chained_merges));
    $display("narrow hash merges: %0d on a frame's last candidate, %0d right after a merge",
             last_merges, chained_merges);

    // Beam and trace units together, result areas against the reference
    for (int t = 0; t < 4; t++) begin
      for (int i = 0; i < 256; i++) qual_table[t][i] = 8'($urandom);
    end
    specs = {
      spec(KindRandom, 300, 8),
      spec(KindPeaked, 257, 1),
      spec(KindBlank, 40, 4),
      spec(KindRepeat, 500, 32),
      spec(KindFold, 14, 32),
      spec(KindRandom, 1, 2),
      spec(KindRandom, 0, 8),
      spec(KindRandom, 1024, 3),
      spec(KindExtreme, 200, 16),
      spec(KindHigh, 150, 32)
    };
    run_chunks(LaneDut, specs);

    // Lane with context errors and failed result writes
    lane_errors = 1;
    specs = {
      spec(KindRandom, 300, 8),
      spec(KindRandom, 600, 4),
      spec(KindRepeat, 200, 8),
      spec(KindRandom, 257, 2),
      spec(KindRandom, 100, 16),
      spec(KindRandom, 40, 8),
      spec(KindPeaked, 500, 1),
      spec(KindRandom, 64, 32)
    };
    run_chunks(LaneDut, specs);
    lane_errors = 0;
    check(lane_bus_chunks > 0, "no lane chunk ended with status BUS");
    $display("lane chunks with status BUS: %0d", lane_bus_chunks);

    // Reset in mid-decode, then a start in the first cycle after reset
    produce(0, 0, KindRandom, 300, 32);
    repeat (3000) @(negedge clk);
    check(seen_count[0][0] > 0 && seen_count[0][0] < 300, "reset did not fall in mid-decode");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    bank_ready[0][0] = 1'b1;
    start_valid[0] = 1'b1;
    start[0] = '0;
    start[0].frames = FrameWidth'(0);
    start[0].chunk.tag = 32'(chunk_tag + 1);
    check(start_ready[0], "start not ready in the first cycle after reset");
    @(negedge clk);
    start_valid[0] = 1'b0;
    repeat (5) @(negedge clk);
    check(done_valid[0] && done_chunk[0].frames == '0, "empty chunk after reset not reported");
    done_ready[0] = 1'b1;
    @(negedge clk);
    done_ready[0] = 1'b0;
    bp_free_valid[0] = 1'b1;
    bp_free_bank[0] = 1'b0;
    @(negedge clk);
    bp_free_valid[0] = 1'b0;
    specs = {spec(KindRandom, 120, 32), spec(KindRepeat, 90, 8), spec(KindRandom, 60, 1)};
    run_chunks(0, specs);
    specs = {spec(KindRandom, 100, 8), spec(KindPeaked, 80, 2)};
    run_chunks(LaneDut, specs);

    // A start waits while its back-pointer bank is still held by the trace side
    begin
      cgn_lane_start_t got;
      produce(0, 0, KindRandom, 30, 4);
      while (!done_valid[0]) @(negedge clk);
      got           = done_chunk[0];
      done_ready[0] = 1'b1;
      @(negedge clk);
      done_ready[0] = 1'b0;
      check_decode(0, 0, got);
      bank_ready[0][0] = 1'b1;
      produce(0, 0, KindRepeat, 25, 4);
      repeat (200) @(negedge clk);
      check(seen_count[0][0] == 0 && g_dut[0].u_dut.start_count == 2'd1,
            "start taken while its back-pointer bank was busy");
      bp_free_valid[0] = 1'b1;
      bp_free_bank[0]  = 1'b0;
      @(negedge clk);
      bp_free_valid[0] = 1'b0;
      consume(0, 0);
    end

    // Reset during a queue merge of the narrow-hash build
    produce(1, 0, KindRandom, 300, 32);
    for (int i = 0; i < 20000 && g_dut[1].u_dut.u_queue.merge_step_q == '0; i++) @(negedge clk);
    check(g_dut[1].u_dut.u_queue.merge_step_q != '0, "reset did not fall in a queue merge");
    pulse_reset();
    specs = {spec(KindRandom, 120, 32), spec(KindRepeat, 90, 8)};
    run_chunks(1, specs);

    // Reset while a finished chunk waits for dec_done_ready and the next start is queued
    produce(0, 0, KindRandom, 40, 8);
    produce(0, 1, KindRandom, 40, 8);
    for (int i = 0; i < 20000 && !done_valid[0]; i++) @(negedge clk);
    check(done_valid[0] && g_dut[0].u_dut.start_count == 2'd1,
          "reset did not fall with dec_done held and a start queued");
    pulse_reset();
    check(!done_valid[0] && start_ready[0] && g_dut[0].u_dut.start_count == '0,
          "dec_done or the queued start survived the reset");
    specs = {spec(KindRandom, 60, 8), spec(KindPeaked, 70, 1), spec(KindRandom, 50, 32)};
    run_chunks(0, specs);

    // Chunk edges: one and two frames at W = 32, one frame at W = 1 and clamped 0,
    // 1,024 frames at W = 1, 1,023 and 513 frames
    specs = {
      spec(KindRandom, 1, 32),
      spec(KindRandom, 2, 32),
      spec(KindPeaked, 1, 1),
      spec(KindRandom, 1, 0),
      spec(KindRandom, 1024, 1),
      spec(KindRepeat, 1023, 5),
      spec(KindRandom, 513, 8),
      spec(KindExtreme, 2, 32)
    };
    run_chunks(0, specs);
    specs = {spec(KindRandom, 1, 32), spec(KindRandom, 1024, 2), spec(KindExtreme, 3, 32)};
    run_chunks(1, specs);

    // Log-probabilities of directed frames against the rules, then searched
    specs = {
      spec(KindSoftmax, 210, 1),
      spec(KindSoftmax, 140, 8),
      spec(KindSoftmax, 350, 32),
      spec(KindSoftmax, 7, 4)
    };
    run_chunks(0, specs);
    specs = {spec(KindSoftmax, 210, 32), spec(KindSoftmax, 70, 16)};
    run_chunks(1, specs);
    check(hand_checked == 5 * (210 + 140 + 350 + 7 + 210 + 70), $sformatf(
          "%0d directed log-probabilities read back", hand_checked));

    // dec_done held for 300 cycles with the next start queued for the other bank
    begin
      int writes;
      produce(0, 0, KindRandom, 60, 8);
      produce(0, 1, KindRandom, 50, 8);
      while (!done_valid[0]) @(negedge clk);
      writes = seen_count[0][1];
      repeat (300) begin
        if (!done_valid[0]) break;
        @(negedge clk);
      end
      check(done_valid[0] && seen_count[0][1] == writes && writes == 0 &&
              g_dut[0].u_dut.start_count == 2'd1,
            "next start taken, or dec_done dropped, while dec_done was held");
      consume(0, 0);
      consume(0, 1);
    end

    // Resets 0 to 60 cycles after a start, in the log-softmax fill and the first
    // frames, each followed by chunks on both banks
    foreach (reset_delays[i]) begin
      int d;
      d = i % 2;
      produce(d, i % 2, KindRandom, 80, (d == 1) ? 32 : 8);
      repeat (reset_delays[i]) @(negedge clk);
      check(seen_count[d][i%2] < 80, $sformatf("dut %0d: chunk ended before the reset", d));
      pulse_reset();
      specs = {spec(KindRandom, 40, 8), spec(KindRepeat, 30, 32)};
      run_chunks(d, specs);
    end

    // Short chunks behind a long one, so that dec_done waits for the trace unit
    lane_done_waits = 0;
    specs = {
      spec(KindPeaked, 1024, 1),
      spec(KindRandom, 1, 1),
      spec(KindRandom, 0, 8),
      spec(KindRandom, 2, 32),
      spec(KindRandom, 1, 32),
      spec(KindRepeat, 700, 1),
      spec(KindRandom, 0, 1)
    };
    run_chunks(LaneDut, specs);
    check(lane_done_waits > 0, "lane: no chunk waited for the trace unit");
    $display("lane: %0d cycles of dec_done waiting for the trace unit", lane_done_waits);

    // Lane reset while the trace unit writes, then lane chunks checked in full
    for (int st = 1; st <= 6; st++) begin
      produce(LaneDut, 0, KindRandom, 300, 8);
      for (int i = 0; i < 200000 && int'(u_trace.state_q) != st; i++) @(negedge clk);
      check(int'(u_trace.state_q) == st, $sformatf("lane: trace state %0d not reached", st));
      pulse_reset();
      specs = {spec(KindRandom, 90, 8), spec(KindPeaked, 70, 1)};
      run_chunks(LaneDut, specs);
    end

    $display(
        "reference folds: full hash %0d, narrow hash %0d; queue merges: full hash %0d, narrow hash %0d",
        total_folds[0], total_folds[1], total_merges[0], total_merges[1]);
    foreach (max_period[w]) begin
      if (max_period[w] != 0) begin
        $display("TARGET beam_cycles_per_frame_w%0d measured=%0d limit=%0d %s", w, max_period[w],
                 5 * w + 8, (max_period[w] <= 5 * w + 8) ? "PASS" : "FAIL");
        check(max_period[w] <= 5 * w + 8, $sformatf("W = %0d frame period above bound", w));
      end
    end
    check(max_period[1] != 0 && max_period[8] != 0 && max_period[32] != 0,
          "cycles per frame not measured at W = 1, 8, 32");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_cgn_beam failed");
    end
    $finish;
  end

endmodule
