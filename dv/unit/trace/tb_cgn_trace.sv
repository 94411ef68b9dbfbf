// =============================================================================
// tb_cgn_trace.sv
// Trace unit testbench with a result-area reference
// =============================================================================

module tb_cgn_trace;
  import cgn_pkg::*;

  localparam int MaxFrames = 1024;
  localparam longint Watchdog = 3_000_000;
  localparam int NumChunks = 40;

  // A buffered request has every beat ready once it is accepted. Its last beat
  // is due BurstSlack cycles after the beat count, one cycle for the buffer
  // read and one for the output register, plus any cycle in which a beat was
  // offered and refused.
  localparam int BurstSlack = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     passed;
  int     failed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no progress after %0d cycles", Watchdog);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                               bp_we;
  logic                               bp_bank;
  logic            [  FrameWidth-2:0] bp_frame;
  logic            [           255:0] bp_data;
  logic                               bp_free_valid;
  logic                               bp_free_bank;
  logic                               dd_valid;
  cgn_lane_start_t                    dd_chunk;
  logic            [             4:0] dd_best;
  logic                               dd_ready;
  logic                               lp_valid;
  logic                               lp_bank;
  logic            [  FrameWidth-2:0] lp_frame;
  logic            [             2:0] lp_class;
  logic            [LogProbWidth-1:0] lp_data;
  logic                               qual_valid;
  slot_id_t                           qual_slot;
  logic            [             7:0] qual_index;
  logic            [             7:0] qual_rsp;
  logic            [            15:0] ctx_err;
  logic                               req_valid;
  cgn_dma_req_t                       req;
  logic                               req_ready;
  logic                               wdat_valid;
  cgn_dma_wdata_t                     wdat;
  logic                               wdat_ready;
  logic                               wrsp_valid;
  cgn_dma_wrsp_t                      wrsp;
  logic                               wrsp_ready;
  logic                               bank_free_valid;
  logic                               bank_free_bank;
  logic                               done_valid;
  cgn_lane_done_t                     done;

  cgn_trace #(
      .Cfg(CgnDefaultCfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bp_we_i          (bp_we),
      .bp_bank_i        (bp_bank),
      .bp_frame_i       (bp_frame),
      .bp_data_i        (bp_data),
      .bp_free_valid_o  (bp_free_valid),
      .bp_free_bank_o   (bp_free_bank),
      .dec_done_valid_i (dd_valid),
      .dec_done_chunk_i (dd_chunk),
      .dec_done_best_i  (dd_best),
      .dec_done_ready_o (dd_ready),
      .lp_rd_valid_o    (lp_valid),
      .lp_rd_bank_o     (lp_bank),
      .lp_rd_frame_o    (lp_frame),
      .lp_rd_class_o    (lp_class),
      .lp_rd_data_i     (lp_data),
      .qual_req_valid_o (qual_valid),
      .qual_req_slot_o  (qual_slot),
      .qual_req_index_o (qual_index),
      .qual_rsp_i       (qual_rsp),
      .ctx_err_i        (ctx_err),
      .res_req_valid_o  (req_valid),
      .res_req_o        (req),
      .res_req_ready_i  (req_ready),
      .res_wdat_valid_o (wdat_valid),
      .res_wdat_o       (wdat),
      .res_wdat_ready_i (wdat_ready),
      .res_wrsp_valid_i (wrsp_valid),
      .res_wrsp_i       (wrsp),
      .res_wrsp_ready_o (wrsp_ready),
      .bank_free_valid_o(bank_free_valid),
      .bank_free_bank_o (bank_free_bank),
      .done_valid_o     (done_valid),
      .done_o           (done)
  );

  // ---------------------------------------------------------------------------
  // Log-probability and quality tables, one-cycle reads
  // ---------------------------------------------------------------------------
  int         lp_table  [2][MaxFrames] [5];
  logic [7:0] qual_table[4][      256];

  always @(posedge clk) begin
    if (lp_valid) begin
      lp_data <= LogProbWidth'(lp_table[lp_bank][lp_frame][lp_class]);
    end
    if (qual_valid) begin
      qual_rsp <= qual_table[qual_slot][qual_index];
    end
  end

  // ---------------------------------------------------------------------------
  // DMA write client model with backpressure and error injection
  // ---------------------------------------------------------------------------
  cgn_dma_req_t   seen_req       [$];
  cgn_dma_wdata_t seen_beat      [$];
  int             fail_request;
  int             requests;
  int             rsp_due        [$];
  logic           rsp_err        [$];
  int             bp_free_seen;
  int             bank_free_seen;
  logic           bp_free_last;
  logic           bank_free_last;
  int             done_seen;
  cgn_lane_done_t done_last;
  logic           wdat_always;

  // Directed case controls
  logic           stall_long;
  logic           all_bases;
  logic           overlap_writes;
  int             abort_state;
  logic           aborted;
  logic           lp_closed;
  int             late_reads;

  // Long stalls hold each channel low for 50 cycles in every 170 or 200
  always @(negedge clk) begin
    if (stall_long) begin
      req_ready  = (cycle % 170) >= 50;
      wdat_ready = (cycle % 200) >= 50;
    end else begin
      req_ready  = ($urandom_range(3) != 0);
      wdat_ready = wdat_always || ($urandom_range(3) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Write latency of every request
  // ---------------------------------------------------------------------------
  logic   burst_open;
  longint burst_start;
  int     burst_beats;
  int     burst_stalls;
  int     bursts_late;
  int     beats_early;
  int     bursts_timed;
  int     worst_excess;
  int     worst_excess_all;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_open = 1'b0;
    end else begin
      if (burst_open && wdat_valid && !wdat_ready) begin
        burst_stalls++;
      end
      if (req_valid && req_ready) begin
        burst_open   = 1'b1;
        burst_start  = cycle;
        burst_beats  = int'(req.beats);
        burst_stalls = 0;
      end
      if (wdat_valid && wdat_ready) begin
        if (!burst_open) begin
          beats_early++;
        end else if (wdat.last) begin
          int excess;
          excess = int'(cycle - burst_start) - burst_beats - burst_stalls;
          if (excess > worst_excess) worst_excess = excess;
          if (excess > worst_excess_all) worst_excess_all = excess;
          if (excess > BurstSlack) begin
            bursts_late++;
          end
          bursts_timed++;
          burst_open = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        seen_req.push_back(req);
        rsp_due.push_back(int'(cycle) + 1000000);
        rsp_err.push_back(requests == fail_request);
        requests++;
      end
      if (wdat_valid && wdat_ready) begin
        seen_beat.push_back(wdat);
        if (wdat.last) begin
          foreach (rsp_due[i]) begin
            if (rsp_due[i] >= 1000000) begin
              rsp_due[i] = int'(cycle) + int'($urandom_range(1, 12));
              break;
            end
          end
        end
      end
      if (wrsp_valid && wrsp_ready) begin
        void'(rsp_due.pop_front());
        void'(rsp_err.pop_front());
      end
      if (bp_free_valid) begin
        bp_free_seen++;
        bp_free_last = bp_free_bank;
      end
      if (bank_free_valid) begin
        bank_free_seen++;
        bank_free_last = bank_free_bank;
        lp_closed      = 1'b1;
      end
      if (lp_valid && lp_closed) begin
        late_reads++;
      end
      if (done_valid) begin
        done_seen++;
        done_last = done;
      end
    end
  end

  always @(negedge clk) begin
    wrsp_valid = rst_n && rsp_due.size() > 0 && rsp_due[0] <= int'(cycle);
    wrsp       = '0;
    if (wrsp_valid) begin
      wrsp.err = rsp_err[0];
      wrsp.ctx = seen_req[0].ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference traceback and result area
  // ---------------------------------------------------------------------------
  logic [255:0] words[MaxFrames];

  function automatic logic [7:0] ascii(int cls);
    case (cls)
      1: return 8'h41;
      2: return 8'h43;
      3: return 8'h47;
      default: return 8'h54;
    endcase
  endfunction

  function automatic int qual_index_of(int lp);
    if (lp >= 0) return 0;
    if (-lp / 32 > 255) return 255;
    return -lp / 32;
  endfunction

  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  task automatic run_chunk(int index, int frames, int width, int bank, int slot, int ctx,
                           int err_mode, logic full_rate);
    cgn_lane_start_t s;
    int path[MaxFrames];
    int bases;
    int rank;
    int best;
    logic [7:0] base_bytes[$];
    logic [7:0] qual_bytes[$];
    cgn_dma_req_t exp_req[$];
    cgn_dma_wdata_t exp_beat[$];
    logic expect_bus;
    logic [39:0] base_addr;
    int total_beats;
    int beat_errors;

    // Back-pointer words and tables
    for (int f = 0; f < frames; f++) begin
      words[f] = '0;
      for (int r = 0; r < width; r++) begin
        int parent;
        int cls;
        parent = (f == 0) ? 0 : int'($urandom_range(width - 1));
        cls    = (!all_bases && $urandom_range(1) == 0) ? 0 : int'($urandom_range(1, 4));
        words[f][8*r+:8] = {3'(cls), 5'(parent)};
      end
      for (int c = 0; c < 5; c++) begin
        case ($urandom_range(
            7
        ))
          0: lp_table[bank][f][c] = 0;
          1: lp_table[bank][f][c] = int'($urandom_range(1, 50));
          2: lp_table[bank][f][c] = -262144;
          default: lp_table[bank][f][c] = -int'($urandom_range(0, 16000));
        endcase
      end
    end
    for (int i = 0; i < 256; i++) qual_table[slot][i] = 8'($urandom);
    best  = int'($urandom_range(width - 1));

    // Expected result
    rank  = best;
    bases = 0;
    for (int f = frames - 1; f >= 0; f--) begin
      path[f] = int'(words[f][8*rank+5+:3]);
      rank    = int'(words[f][8*rank+:5]);
      if (path[f] != 0) bases++;
    end
    for (int f = 0; f < frames; f++) begin
      if (path[f] != 0) begin
        base_bytes.push_back(ascii(path[f]));
        qual_bytes.push_back(qual_table[slot][qual_index_of(lp_table[bank][f][path[f]])]);
      end
    end
    base_addr = 40'h12_3456_7800 + 40'(index) * 40'h1000;
    for (int section = 0; section < 3; section++) begin
      cgn_dma_req_t r;
      int beats;
      beats = (section == 2) ? (frames + 255) / 256 : (bases + 31) / 32;
      if (beats == 0) continue;
      r.addr  = base_addr + 40'((section == 0) ? 0 : (section == 1) ? 1024 : 2048);
      r.beats = 16'(beats);
      r.ctx   = 4'(ctx);
      exp_req.push_back(r);
      for (int b = 0; b < beats; b++) begin
        cgn_dma_wdata_t w;
        w.data = '0;
        w.strb = '1;
        w.last = (b == beats - 1);
        if (section == 2) begin
          for (int i = 0; i < 256; i++) begin
            if (b * 256 + i < frames) w.data[i] = (path[b*256+i] != 0);
          end
        end else begin
          for (int i = 0; i < 32; i++) begin
            if (b * 32 + i < bases) begin
              w.data[8*i+:8] = (section == 0) ? base_bytes[b*32+i] : qual_bytes[b*32+i];
            end
          end
        end
        exp_beat.push_back(w);
      end
    end

    // Error plan: 0 none, 1 context error before the first write, 2 failed write,
    // 3 context errors on every other context, 4 failed last write
    fail_request = -1;
    expect_bus   = 1'b0;
    ctx_err      = '0;
    if (err_mode == 1) begin
      ctx_err[ctx] = 1'b1;
      expect_bus   = 1'b1;
      exp_req.delete();
      exp_beat.delete();
    end else if (err_mode == 3) begin
      ctx_err      = '1;
      ctx_err[ctx] = 1'b0;
    end else if ((err_mode == 2 || err_mode == 4) && exp_req.size() > 0) begin
      int keep;
      int drop_beats;
      fail_request = (err_mode == 4) ? exp_req.size() - 1 : int'($urandom_range(exp_req.size() - 1));
      expect_bus   = 1'b1;
      keep         = fail_request + 1;
      drop_beats   = 0;
      while (exp_req.size() > keep) begin
        drop_beats += int'(exp_req[exp_req.size()-1].beats);
        void'(exp_req.pop_back());
      end
      repeat (drop_beats) void'(exp_beat.pop_back());
    end
    total_beats = exp_beat.size();
    wdat_always = full_rate;

    // Back-pointer writes with gaps, then the done record
    for (int f = 0; f < frames; f++) begin
      while ($urandom_range(3) == 0) @(negedge clk);
      bp_we    = 1'b1;
      bp_bank  = bank[0];
      bp_frame = 10'(f);
      bp_data  = words[f];
      @(negedge clk);
      bp_we = 1'b0;
    end

    seen_req.delete();
    seen_beat.delete();
    requests            = 0;
    late_reads          = 0;
    bursts_late         = 0;
    beats_early         = 0;
    worst_excess        = 0;
    bp_free_seen        = 0;
    bank_free_seen      = 0;
    done_seen           = 0;

    s                   = '0;
    s.chunk.ctx         = 4'(ctx);
    s.chunk.slot        = 2'(slot);
    s.chunk.result_addr = base_addr;
    s.bank              = bank[0];
    s.frames            = 11'(frames);
    repeat ($urandom_range(3)) @(negedge clk);
    dd_valid = 1'b1;
    dd_chunk = s;
    dd_best  = 5'(best);
    forever begin
      if (dd_ready) begin
        lp_closed = 1'b0;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    dd_valid = 1'b0;

    // Back-pointer words of a later chunk written into the other bank during the walk
    if (overlap_writes) begin
      for (int f = 0; f < frames; f++) begin
        bp_we    = 1'b1;
        bp_bank  = !bank[0];
        bp_frame = 10'($urandom_range(MaxFrames - 1));
        bp_data  = {8{$urandom}};
        @(negedge clk);
      end
      bp_we = 1'b0;
    end

    // Reset once the unit reaches the given state, and leave the checks to the next chunk
    if (abort_state >= 0) begin
      // In the send state the reset waits for beats held in the beat FIFO
      for (int i = 0; i < 20000; i++) begin
        if (int'(u_dut.state_q) == abort_state && (abort_state != 5 || u_dut.beat_count >= 2)) break;
        @(negedge clk);
      end
      check(int'(u_dut.state_q) == abort_state, $sformatf(
            "chunk %0d: state %0d not reached for the reset", index, abort_state));
      // In the send and wait states the reset falls at once, while beats and a response are due
      if (abort_state < 5) repeat ($urandom_range(2)) @(negedge clk);
      $display("reset in state %0d: %0d beats queued, %0d responses due, %0d requests", abort_state,
               u_dut.beat_count, rsp_due.size(), requests);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rsp_due.delete();
      rsp_err.delete();
      rst_n = 1'b1;
      check(done_seen == 0 && dd_ready, $sformatf(
            "chunk %0d: done %0d before the reset, or not idle after it", index, done_seen));
      aborted = 1'b1;
      return;
    end

    while (done_seen == 0) @(negedge clk);
    repeat (20) @(negedge clk);

    check(done_seen == 1 && bp_free_seen == 1 && bank_free_seen == 1, $sformatf(
          "chunk %0d: done %0d, bp_free %0d, bank_free %0d pulses",
          index,
          done_seen,
          bp_free_seen,
          bank_free_seen
          ));
    check(
        bp_free_last == bank[0] && bank_free_last == bank[0], $sformatf(
        "chunk %0d: released banks %0d %0d, expected %0d", index, bp_free_last, bank_free_last, bank
        ));
    check(
        int'(done_last.ctx) == ctx && done_last.status == (expect_bus ? StatusBus : StatusOk) &&
          int'(done_last.bases) == bases && int'(done_last.frames) == frames,
        $sformatf(
        "chunk %0d: done ctx %0d status %0d bases %0d frames %0d, expected %0d %0d %0d %0d",
        index,
        done_last.ctx,
        done_last.status,
        done_last.bases,
        done_last.frames,
        ctx,
        expect_bus ? 3 : 0,
        bases,
        frames
        ));
    check(seen_req.size() == exp_req.size(), $sformatf(
          "chunk %0d: %0d requests, expected %0d", index, seen_req.size(), exp_req.size()));
    for (int i = 0; i < seen_req.size() && i < exp_req.size(); i++) begin
      check(seen_req[i] == exp_req[i], $sformatf(
            "chunk %0d request %0d: addr %h beats %0d, expected %h %0d",
            index,
            i,
            seen_req[i].addr,
            seen_req[i].beats,
            exp_req[i].addr,
            exp_req[i].beats
            ));
    end
    beat_errors = 0;
    for (int i = 0; i < seen_beat.size() && i < total_beats; i++) begin
      if (seen_beat[i] != exp_beat[i]) begin
        if (beat_errors < 3) begin
          $display("  chunk %0d beat %0d: got %h last %0d, expected %h last %0d", index, i,
                   seen_beat[i].data, seen_beat[i].last, exp_beat[i].data, exp_beat[i].last);
        end
        beat_errors++;
      end
    end
    check(seen_beat.size() == total_beats && beat_errors == 0, $sformatf(
          "chunk %0d: %0d beats (%0d differ), expected %0d",
          index,
          seen_beat.size(),
          beat_errors,
          total_beats
          ));
    check(late_reads == 0, $sformatf(
          "chunk %0d: %0d log-probability reads after the logit bank was released", index, late_reads));
    check(bursts_late == 0 && beats_early == 0, $sformatf(
          "chunk %0d: %0d requests ended more than %0d cycles after their beats (worst %0d), %0d beats before a request",
          index,
          bursts_late,
          BurstSlack,
          worst_excess,
          beats_early
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  initial begin
    int frame_list[$];
    rst_n    = 1'b0;
    cycle    = 0;
    passed   = 0;
    failed   = 0;
    bp_we    = 1'b0;
    bp_bank  = 1'b0;
    bp_frame = '0;
    bp_data  = '0;
    dd_valid = 1'b0;
    dd_chunk = '0;
    dd_best  = '0;
    ctx_err  = '0;
    requests = 0;
    fail_request = -1;
    wdat_always = 1'b0;
    stall_long = 1'b0;
    all_bases = 1'b0;
    overlap_writes = 1'b0;
    abort_state = -1;
    aborted = 1'b0;
    lp_closed = 1'b0;
    late_reads = 0;
    bursts_timed = 0;
    worst_excess_all = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    frame_list = {1, 0, 2, 31, 32, 33, 255, 256, 257, 1024, 700, 5};
    for (int k = 0; k < NumChunks; k++) begin
      int frames;
      int err_mode;
      frames   = (k < frame_list.size()) ? frame_list[k] : int'($urandom_range(1, 1024));
      err_mode = (k % 5 == 3) ? 1 : (k % 5 == 4) ? 2 : 0;
      run_chunk(k, frames, int'($urandom_range(1, 32)), k % 2, int'($urandom_range(3)),
                int'($urandom_range(15)), err_mode, k % 3 == 2);
    end

    // Every frame a base: 1,024 bases fill the section buffer, and 32 survivors
    all_bases = 1'b1;
    run_chunk(100, 1024, 32, 0, 1, 3, 0, 1'b0);
    run_chunk(101, 1024, 1, 1, 2, 4, 0, 1'b1);
    run_chunk(102, 1, 1, 0, 0, 5, 0, 1'b0);
    run_chunk(103, 33, 32, 1, 3, 6, 4, 1'b0);
    all_bases = 1'b0;

    // Context errors of every other context, a failed last write
    run_chunk(104, 300, 8, 0, 0, 7, 3, 1'b0);
    run_chunk(105, 0, 8, 1, 0, 8, 3, 1'b0);
    run_chunk(106, 500, 4, 0, 1, 9, 4, 1'b0);
    run_chunk(107, 256, 4, 1, 1, 10, 4, 1'b1);

    // Long stalls of the request and data channels
    stall_long = 1'b1;
    run_chunk(108, 1024, 16, 0, 2, 11, 0, 1'b0);
    run_chunk(109, 700, 2, 1, 3, 12, 2, 1'b0);
    stall_long = 1'b0;

    // Writes into the other back-pointer bank during the walk
    overlap_writes = 1'b1;
    run_chunk(110, 400, 8, 0, 0, 13, 0, 1'b0);
    run_chunk(111, 1024, 32, 1, 1, 14, 0, 1'b0);
    overlap_writes = 1'b0;

    // Reset in each state, each followed by a chunk checked in full
    for (int st = 1; st <= 6; st++) begin
      aborted     = 1'b0;
      abort_state = st;
      stall_long  = (st == 5);
      run_chunk(120 + 2 * st, 600, 8, st % 2, 1, 15, 0, 1'b0);
      abort_state = -1;
      stall_long  = 1'b0;
      check(aborted, $sformatf("no reset in state %0d", st));
      run_chunk(121 + 2 * st, 300, 8, st % 2, 2, 15, 0, 1'b0);
      run_chunk(140 + st, 200, 4, 1 - st % 2, 3, 1, 0, 1'b0);
    end

    $display("write latency: %0d requests, last beat at most %0d cycles past the beat count and stalls",
             bursts_timed, worst_excess_all);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_cgn_trace failed");
    end
    $finish;
  end

endmodule
