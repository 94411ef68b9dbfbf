// =============================================================================
// cgn_tb_dram.svh
// AXI4 DRAM slave model with error injection
// =============================================================================

class cgn_tb_dram;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int unsigned min_latency   = 4;
  int unsigned max_latency   = 60;
  int unsigned ready_percent = 70;
  int unsigned valid_percent = 80;
  bit          fixed_mode    = 0;
  int unsigned fixed_latency = 200;
  bit          interleave    = 1;

  // Order of responses across IDs: 0 random, 1 newest burst first, 2 lowest ID first, 3 highest ID first,
  // 4 oldest burst first, 5 newest burst of an ID other than the one served last. At a fixed latency mode 4
  // returns bursts in AR order. Mode 5 takes the newest waiting burst of another ID ahead of older ones, so
  // no ID is served twice running while another waits.
  int unsigned pick_mode     = 0;

  // Stretches of ready or valid held low, started per channel with this chance in 1,000 cycles
  int unsigned stall_permille = 0;
  int unsigned stall_max      = 0;

  // Model load beats (ID 4) at least this many cycles apart, also set by +load_beat_gap=<cycles>
  int unsigned load_beat_gap  = 0;

  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned NumIds = 16;

  // Model load reads allowed from the answer of an ERASE, and of them raised after its cycle
  localparam int unsigned AbortTakenMax = 2;
  localparam int unsigned AbortRaisedMax = 1;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              on_read;
    bit              on_write;
    logic [1:0]      resp;
    int              hits;
  } err_range_t;

  err_range_t err_ranges[$];

  // ---------------------------------------------------------------------------
  // Transaction state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_at;
    longint unsigned order;
  } rd_burst_t;

  typedef struct {
    axi_id_t         id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    logic [7:0]      status;
    bit              hold_b;
  } wr_burst_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned ready_at;
    longint unsigned addr;
    logic [7:0]      status;
    longint unsigned order;
  } b_entry_t;

  // Write responses, with byte 4 of the first beat (the status of a completion entry)
  typedef struct {
    longint unsigned cycle;
    axi_id_t         id;
    longint unsigned addr;
    logic [1:0]      resp;
    logic [7:0]      status;
  } b_rec_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } window_t;

  typedef enum int {
    StallAr = 0,
    StallAw = 1,
    StallW  = 2,
    StallR  = 3,
    StallB  = 4
  } stall_e;

  typedef struct {
    longint unsigned cycle;
    axi_id_t         id;
    longint unsigned addr;
    int unsigned     len;
    bit              write;
    longint unsigned valid_cycle;
  } ax_rec_t;

  rd_burst_t       rd_q            [NumIds] [$];
  wr_burst_t       aw_q            [     $];
  cgn_axi_w_t      w_early         [     $];
  b_entry_t        b_q             [NumIds] [$];
  int unsigned     rd_outstanding;
  int unsigned     wr_outstanding;
  int              r_id;
  int              b_id;
  int              r_last_id;
  int              b_last_id;

  cgn_axi_rsp_t    rsp;

  // Held-channel checks
  bit              ar_held;
  bit              aw_held;
  bit              w_held;
  cgn_axi_ax_t     ar_prev;
  cgn_axi_ax_t     aw_prev;
  cgn_axi_w_t      w_prev;
  longint unsigned ar_since;
  longint unsigned aw_since;

  // Logs and statistics; rd_log takes the cycle of each read burst's last beat
  ax_rec_t         ax_log          [     $];
  ax_rec_t         rd_log          [     $];
  bit              log_enable;
  longint unsigned read_beats;
  longint unsigned write_beats;
  int unsigned     protocol_errors;
  int unsigned     reset_cycles;
  longint unsigned accepted;
  int unsigned     rd_peak;
  int unsigned     wr_peak;
  int unsigned     stall_left      [5];
  longint unsigned stall_cycles    [5];

  // Address windows per ID, checked on every burst while check_windows is set
  bit              check_windows;
  window_t         windows         [NumIds] [$];

  // Write response log, and the successful completion writes by cycle and status
  bit              b_log_enable;
  b_rec_t          b_log           [     $];
  b_rec_t          cpl_history     [     $];

  // Completion bursts allowed by the ring room, checked while check_cq_room is set
  bit              check_cq_room;
  longint unsigned cq_aw_count;
  longint unsigned cq_limit;
  longint unsigned cq_b_ok;

  // Last cycle with no transaction outstanding or offered
  longint unsigned last_quiet;

  // Write path timing for directed tests: the B of an ID held until a cycle, AW closed, and AW
  // closed for aw_gap cycles after each address
  longint unsigned b_hold_until    [NumIds];
  longint unsigned r_hold_until    [NumIds];

  // AR gate for directed tests: while set, ARREADY is high only for ar_allow more addresses. With
  // ar_release_armed the gate opens ar_release_offset cycles after the answer of the next watched
  // ERASE (before it when negative), and ar_released_at takes the first cycle of ARREADY high.
  bit              ar_gate;
  int unsigned     ar_allow;
  bit              ar_release_armed;
  int              ar_release_offset;
  longint unsigned ar_released_at;
  bit              aw_hold;
  int unsigned     aw_gap;
  longint unsigned aw_open_at;

  // Area watch for directed tests: once area_beats beats of write bursts into the area have been
  // taken, AW closes and the response of the burst that reached the count is held until
  // release_held is called.
  bit              area_close;
  longint unsigned area_lo;
  longint unsigned area_hi;
  int unsigned     area_beats;

  // Slot commands seen on the register port, for the reads of an aborted LOAD or VERIFY
  typedef struct {
    logic [31:0]     addr;
    logic [31:0]     data;
    bit              slot_cmd;
    bit              opened;
    longint unsigned taken;
  } lite_wr_t;

  logic            [31:0] lite_aw_q         [$];
  logic            [31:0] lite_w_q          [$];
  logic            [ 3:0] lite_strb_q       [$];
  lite_wr_t               lite_taken_q      [$];
  logic            [31:0] lite_ar_q         [$];
  longint unsigned        lite_ar_cycle     [$];
  bit                     cmd_pending;
  cgn_slot_cmd_e          cmd_op;
  int unsigned            cmd_slot;
  longint unsigned        cmd_answer_after;
  int                     load_slot;

  // Window of the ERASE watched last: its write and answer cycles, and the model load reads taken
  // from the answer on, of which abort_raised raised ARVALID after the answer cycle
  bit                     abort_open;
  longint unsigned        abort_write;
  longint unsigned        abort_answer;
  int unsigned            abort_slot;
  int unsigned            abort_taken;
  int unsigned            abort_raised;
  bit                     abort_held;
  longint unsigned        abort_held_since;
  ax_rec_t                abort_held_reads  [$];

  // Totals over every window
  int unsigned            aborts_seen;
  int unsigned            abort_reads;
  int unsigned            abort_taken_peak;
  int unsigned            abort_raised_peak;

  // R handshakes of model load beats, logged while log_load_beats is set
  bit                     log_load_beats;
  longint unsigned        load_beats       [$];
  longint unsigned        load_beat_last;

  function new();
    reset_state();
    reset_lite_watch();
    void'($value$plusargs("load_beat_gap=%d", load_beat_gap));
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration helpers
  // ---------------------------------------------------------------------------
  function void set_fixed(bit on);
    fixed_mode = on;
  endfunction

  // hits limits the number of beats that fail, and a negative count fails every beat in the range.
  function void add_error(longint unsigned lo, longint unsigned bytes, bit on_read, bit on_write,
                          logic [1:0] resp, int hits = -1);
    err_range_t range;
    range.lo       = lo;
    range.hi       = lo + bytes;
    range.on_read  = on_read;
    range.on_write = on_write;
    range.resp     = resp;
    range.hits     = hits;
    err_ranges.push_back(range);
  endfunction

  // Beats that an error range has still to fail, summed over every limited range
  function int unsigned errors_armed();
    int unsigned left = 0;
    foreach (err_ranges[i]) if (err_ranges[i].hits > 0) left += 32'(err_ranges[i].hits);
    return left;
  endfunction

  function void add_window(axi_id_t id, longint unsigned lo, longint unsigned bytes);
    windows[id].push_back('{lo, lo + bytes});
  endfunction

  function void remove_window(axi_id_t id, longint unsigned lo);
    foreach (windows[id][i]) begin
      if (windows[id][i].lo == lo) begin
        windows[id].delete(i);
        return;
      end
    end
  endfunction

  function void clear_windows();
    foreach (windows[i]) windows[i].delete();
  endfunction

  function void check_window(cgn_axi_ax_t ax, string channel);
    longint unsigned first = longint'(ax.addr);
    longint unsigned last = first + (longint'(ax.len) + 1) * 64'(BeatBytes);
    foreach (windows[ax.id][i]) begin
      if (first >= windows[ax.id][i].lo && last <= windows[ax.id][i].hi) return;
    end
    protocol_error($sformatf("%s ID %0d burst at %h, %0d beats, outside every window of its ID",
                             channel, ax.id, first, ax.len + 1));
  endfunction

  function void release_held(longint unsigned now);
    foreach (b_q[id]) begin
      foreach (b_q[id][i]) if (b_q[id][i].ready_at == '1) b_q[id][i].ready_at = now;
    end
  endfunction

  function void clear_errors();
    err_ranges.delete();
  endfunction

  function logic [1:0] beat_resp(longint unsigned addr, bit write);
    foreach (err_ranges[i]) begin
      if (addr + 64'(BeatBytes) > err_ranges[i].lo && addr < err_ranges[i].hi &&
          (write ? err_ranges[i].on_write : err_ranges[i].on_read) && err_ranges[i].hits != 0) begin
        if (err_ranges[i].hits > 0) err_ranges[i].hits--;
        return err_ranges[i].resp;
      end
    end
    return AxiRespOkay;
  endfunction

  // Drops every transaction, as the interconnect does when the block is reset.
  function void reset_state();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_early.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
    r_id           = -1;
    b_id           = -1;
    r_last_id      = -1;
    b_last_id      = -1;
    rsp            = '0;
    ar_held        = 0;
    aw_held        = 0;
    w_held         = 0;
    stall_left     = '{default: 0};
  endfunction

  function void reset_lite_watch();
    lite_aw_q.delete();
    lite_w_q.delete();
    lite_strb_q.delete();
    lite_taken_q.delete();
    lite_ar_q.delete();
    lite_ar_cycle.delete();
    cmd_pending = 0;
    load_slot   = -1;
    close_abort();
  endfunction

  function void draw_stalls();
    for (int c = 0; c < 5; c++) begin
      if (stall_left[c] > 0) begin
        stall_left[c]--;
        stall_cycles[c]++;
      end else if (stall_permille > 0 && $urandom_range(999, 0) < stall_permille) begin
        stall_left[c] = $urandom_range(stall_max, 1);
      end
    end
  endfunction

  function int unsigned latency();
    if (fixed_mode) return fixed_latency;
    return $urandom_range(max_latency, min_latency);
  endfunction

  function bit draw_ready();
    if (fixed_mode) return 1;
    return ($urandom_range(99, 0) < ready_percent);
  endfunction

  function bit draw_valid();
    if (fixed_mode) return 1;
    return ($urandom_range(99, 0) < valid_percent);
  endfunction

  function void protocol_error(string message);
    protocol_errors++;
    tb_fail({"AXI: ", message});
  endfunction

  // ---------------------------------------------------------------------------
  // Address channel checks
  // ---------------------------------------------------------------------------
  function void check_ax(cgn_axi_ax_t ax, string channel);
    longint unsigned first;
    longint unsigned last;
    first = longint'(ax.addr);
    last  = first + (longint'(ax.len) + 1) * 64'(BeatBytes) - 1;
    if (ax.burst != AxiBurstIncr) begin
      protocol_error($sformatf("%s burst type %0d is not INCR", channel, ax.burst));
    end
    if (ax.size != AxiSize32B) begin
      protocol_error($sformatf("%s size %0d is not 32 bytes", channel, ax.size));
    end
    if (first[4:0] != 0) begin
      protocol_error($sformatf("%s address %h is not beat aligned", channel, first));
    end
    if ((first >> 12) != (last >> 12)) begin
      protocol_error($sformatf("%s burst at %h, len %0d crosses 4 KiB", channel, first, ax.len));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Accepted transfers
  // ---------------------------------------------------------------------------
  function void accept_ar(cgn_axi_ax_t ar, longint unsigned now);
    rd_burst_t burst;
    check_ax(ar, "AR");
    if (check_windows) check_window(ar, "AR");
    if (ar_gate && ar_allow > 0) ar_allow--;
    rd_outstanding++;
    if (rd_outstanding > rd_peak) rd_peak = rd_outstanding;
    if (rd_outstanding > MaxReads) begin
      protocol_error($sformatf("%0d reads outstanding", rd_outstanding));
    end
    burst.addr     = longint'(ar.addr);
    burst.len      = 32'(ar.len);
    burst.beat     = 0;
    burst.ready_at = now + 64'(latency());
    burst.order    = accepted++;
    rd_q[ar.id].push_back(burst);
    if (log_enable) ax_log.push_back('{now, ar.id, longint'(ar.addr), 32'(ar.len), 1'b0, ar_since});
    if (ar.id == AxiIdLoad && abort_open && now >= abort_answer) begin
      ax_rec_t read = '{now, ar.id, longint'(ar.addr), 32'(ar.len), 1'b0, ar_since};
      if (abort_held && ar_since > abort_held_since) abort_held_reads.push_back(read);
      else aborted_read(read);
    end
  endfunction

  function void accept_aw(cgn_axi_ax_t aw, longint unsigned now);
    wr_burst_t burst;
    check_ax(aw, "AW");
    if (check_windows) check_window(aw, "AW");
    if (aw.id == AxiIdCpl) begin
      cq_aw_count++;
      if (check_cq_room && cq_aw_count > cq_limit) begin
        protocol_error($sformatf("completion write %0d at %h with room for %0d", cq_aw_count,
                                 aw.addr, cq_limit));
      end
    end
    if (aw_gap > 0) aw_open_at = now + 64'(aw_gap);
    burst.hold_b = 0;
    if (area_close && longint'(aw.addr) >= area_lo && longint'(aw.addr) < area_hi) begin
      if (32'(aw.len) + 1 >= area_beats) begin
        burst.hold_b = 1;
        aw_hold      = 1;
        area_close   = 0;
        area_beats   = 0;
      end else begin
        area_beats -= 32'(aw.len) + 1;
      end
    end
    wr_outstanding++;
    if (wr_outstanding > wr_peak) wr_peak = wr_outstanding;
    if (wr_outstanding > MaxWrites) begin
      protocol_error($sformatf("%0d writes outstanding", wr_outstanding));
    end
    burst.id   = aw.id;
    burst.addr = longint'(aw.addr);
    burst.len  = 32'(aw.len);
    burst.beat   = 0;
    burst.resp   = AxiRespOkay;
    burst.status = '0;
    aw_q.push_back(burst);
    if (log_enable) ax_log.push_back('{now, aw.id, longint'(aw.addr), 32'(aw.len), 1'b1, aw_since});
    while (w_early.size() > 0 && aw_q.size() > 0) begin
      write_beat(w_early.pop_front(), now);
    end
  endfunction

  function void write_beat(cgn_axi_w_t w, longint unsigned now);
    longint unsigned       addr;
    logic            [1:0] resp;
    b_entry_t              entry;
    addr = aw_q[0].addr + longint'(aw_q[0].beat) * 64'(BeatBytes);
    resp = beat_resp(addr, 1'b1);
    if (aw_q[0].beat == 0) aw_q[0].status = w.data[39:32];
    if (resp == AxiRespOkay) cgn_dram_write_beat(addr, w.data, w.strb);
    else aw_q[0].resp = resp;
    write_beats++;
    if (w.last != (aw_q[0].beat == aw_q[0].len)) begin
      protocol_error($sformatf(
                     "WLAST %0d on beat %0d of a %0d-beat burst at %h",
                     w.last,
                     aw_q[0].beat,
                     aw_q[0].len + 1,
                     aw_q[0].addr
                     ));
    end
    if (aw_q[0].beat == aw_q[0].len) begin
      entry.resp     = aw_q[0].resp;
      entry.ready_at = aw_q[0].hold_b ? '1 : now + 64'(latency());
      entry.addr     = aw_q[0].addr;
      entry.status   = aw_q[0].status;
      entry.order    = accepted++;
      b_q[aw_q[0].id].push_back(entry);
      void'(aw_q.pop_front());
    end else begin
      aw_q[0].beat++;
    end
  endfunction

  function void accept_w(cgn_axi_w_t w, longint unsigned now);
    if (aw_q.size() == 0) w_early.push_back(w);
    else write_beat(w, now);
  endfunction

  // ---------------------------------------------------------------------------
  // Response selection
  // ---------------------------------------------------------------------------
  function int pick_id(int candidates[$], longint unsigned orders[$], int last_id);
    int best;
    if (candidates.size() == 0) return -1;
    case (pick_mode)
      1: begin
        best = 0;
        foreach (orders[i]) if (orders[i] > orders[best]) best = i;
        return candidates[best];
      end
      2:       return candidates[0];
      3:       return candidates[$];
      4: begin
        best = 0;
        foreach (orders[i]) if (orders[i] < orders[best]) best = i;
        return candidates[best];
      end
      5: begin
        best = -1;
        foreach (orders[i]) begin
          if (candidates[i] != last_id && (best < 0 || orders[i] > orders[best])) best = i;
        end
        return candidates[(best < 0) ? 0 : best];
      end
      default: return candidates[$urandom_range(candidates.size()-1, 0)];
    endcase
  endfunction

  function bit load_beat_due(int id, longint unsigned now);
    return id != int'(AxiIdLoad) || load_beat_gap == 0 || now >= load_beat_last + 64'(load_beat_gap);
  endfunction

  function int pick_read(longint unsigned now);
    int              candidates[$];
    longint unsigned orders    [$];
    for (int id = 0; id < NumIds; id++) begin
      if (rd_q[id].size() > 0 && rd_q[id][0].ready_at <= now && now >= r_hold_until[id] && load_beat_due(id, now)) begin
        candidates.push_back(id);
        orders.push_back(rd_q[id][0].order);
      end
    end
    return pick_id(candidates, orders, r_last_id);
  endfunction

  function int pick_write(longint unsigned now);
    int              candidates[$];
    longint unsigned orders    [$];
    for (int id = 0; id < NumIds; id++) begin
      if (b_q[id].size() > 0 && b_q[id][0].ready_at <= now && now >= b_hold_until[id]) begin
        candidates.push_back(id);
        orders.push_back(b_q[id][0].order);
      end
    end
    return pick_id(candidates, orders, b_last_id);
  endfunction

  function void drive_r(int id);
    longint unsigned         addr;
    bit              [255:0] data;
    addr = rd_q[id][0].addr + longint'(rd_q[id][0].beat) * 64'(BeatBytes);
    cgn_dram_read_beat(addr, data);
    rsp.r.id    = axi_id_t'(id);
    rsp.r.data  = data;
    rsp.r.resp  = beat_resp(addr, 1'b0);
    rsp.r.last  = (rd_q[id][0].beat == rd_q[id][0].len);
    rsp.r_valid = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Aborted LOAD or VERIFY
  // ---------------------------------------------------------------------------
  // An ERASE of the slot whose LOAD or VERIFY was accepted last opens a window at its answer. The
  // answer is cycle C + 2 after the AW and W handshake in C, where SLOT_CMD_RESULT first shows OK.
  // The B handshake is not used, because BVALID rises in C + 1 before the result is shown and a
  // host may hold BREADY past C + 2 while its reads already show the result.
  //
  // Only one LOAD or VERIFY runs at a time, so every model load read taken in the window belongs
  // to the aborted one, until a later LOAD or VERIFY is accepted and closes the window. That
  // command is accepted only once the aborted run has ended, and its own reads raise ARVALID after
  // its write. Reads raised after its write are therefore held until its result is read, and count
  // only if it is refused.
  function void aborted_read(ax_rec_t read);
    bit raised_after = read.valid_cycle > abort_answer;
    abort_taken++;
    abort_reads++;
    if (raised_after) abort_raised++;
    if (abort_taken > abort_taken_peak) abort_taken_peak = abort_taken;
    if (abort_raised > abort_raised_peak) abort_raised_peak = abort_raised;
    if (abort_taken > AbortTakenMax) begin
      protocol_error($sformatf(
                     "model load read at %h, %0d beats, valid from cycle %0d, taken in cycle %0d: AR handshake %0d after the ERASE of slot %0d written in cycle %0d and answered in cycle %0d, at most %0d",
                     read.addr, read.len + 1, read.valid_cycle, read.cycle, abort_taken, abort_slot,
                     abort_write, abort_answer, AbortTakenMax));
    end
    if (raised_after && abort_raised > AbortRaisedMax) begin
      protocol_error($sformatf(
                     "model load read at %h, %0d beats, valid from cycle %0d, taken in cycle %0d: burst %0d raised after the ERASE of slot %0d written in cycle %0d and answered in cycle %0d, at most %0d",
                     read.addr, read.len + 1, read.valid_cycle, read.cycle, abort_raised,
                     abort_slot, abort_write, abort_answer, AbortRaisedMax));
    end
  endfunction

  function void close_abort();
    abort_open = 0;
    abort_held = 0;
    abort_held_reads.delete();
  endfunction

  function void count_held_reads();
    abort_held = 0;
    foreach (abort_held_reads[i]) aborted_read(abort_held_reads[i]);
    abort_held_reads.delete();
  endfunction

  // Returns 1 when the write opens a window.
  function bit slot_cmd_written(logic [31:0] data, longint unsigned now);
    logic [2:0] code = data[2:0];
    int unsigned slot = 32'(data[15:8]);

    // A LOAD or VERIFY whose result was never read may still be running
    if (cmd_pending && cmd_op inside {SlotCmdLoad, SlotCmdVerify}) begin
      load_slot = -1;
      close_abort();
    end

    if (code inside {SlotCmdLoad, SlotCmdVerify} && abort_open) begin
      abort_held       = 1;
      abort_held_since = now;
    end

    if (code == SlotCmdErase && load_slot >= 0 && slot == 32'(load_slot)) begin
      close_abort();
      load_slot    = -1;
      abort_open   = 1;
      abort_write  = now;
      abort_answer = now + 2;
      abort_slot   = slot;
      abort_taken  = 0;
      abort_raised = 0;
      aborts_seen++;
      return 1;
    end
    return 0;
  endfunction

  function void slot_cmd_answered(logic [1:0] result);
    cmd_pending = 0;
    if (!(cmd_op inside {SlotCmdLoad, SlotCmdVerify})) return;
    if (result == CmdResultOk) begin
      load_slot = int'(cmd_slot);
      close_abort();
    end else begin
      count_held_reads();
    end
  endfunction

  function void lite_tick(cgn_lite_req_t lite_req, cgn_lite_rsp_t lite_rsp, bit rst_n, longint unsigned now);
    lite_wr_t write;
    if (!rst_n) begin
      reset_lite_watch();
      return;
    end

    // Writes, taken once address and data are both in
    if (lite_req.aw_valid && lite_rsp.aw_ready) lite_aw_q.push_back(lite_req.aw.addr);
    if (lite_req.w_valid && lite_rsp.w_ready) begin
      lite_w_q.push_back(lite_req.w.data);
      lite_strb_q.push_back(lite_req.w.strb);
    end
    while (lite_aw_q.size() > 0 && lite_w_q.size() > 0) begin
      logic [3:0] strb = lite_strb_q.pop_front();
      write.addr     = lite_aw_q.pop_front();
      write.data     = lite_w_q.pop_front();
      write.slot_cmd = (write.addr[11:0] == 12'(RegSlotCmd)) && (strb == 4'hF);
      write.opened   = write.slot_cmd && slot_cmd_written(write.data, now);
      write.taken    = now;
      lite_taken_q.push_back(write);
    end
    if (lite_rsp.b_valid && lite_req.b_ready && lite_taken_q.size() > 0) begin
      write = lite_taken_q.pop_front();
      if (write.slot_cmd && lite_rsp.b_resp == AxiRespOkay) begin
        cmd_pending      = 1;
        cmd_op           = cgn_slot_cmd_e'(write.data[2:0]);
        cmd_slot         = 32'(write.data[15:8]);
        cmd_answer_after = now;
      end else if (write.opened && abort_open && abort_write == write.taken) begin
        // A write answered with an error has no effect, so the LOAD or VERIFY goes on.
        load_slot = int'(abort_slot);
        close_abort();
        aborts_seen--;
      end else if (write.slot_cmd && abort_held) begin
        count_held_reads();
      end
    end

    // Reads of SLOT_CMD_RESULT taken after the command's write response
    if (lite_req.ar_valid && lite_rsp.ar_ready) begin
      lite_ar_q.push_back(lite_req.ar.addr);
      lite_ar_cycle.push_back(now);
    end
    if (lite_rsp.r_valid && lite_req.r_ready && lite_ar_q.size() > 0) begin
      logic            [31:0] addr = lite_ar_q.pop_front();
      longint unsigned        issued = lite_ar_cycle.pop_front();
      if (cmd_pending && addr[11:0] == 12'(RegSlotCmdResult) && lite_rsp.r.resp == AxiRespOkay &&
          issued > cmd_answer_after && !lite_rsp.r.data[31]) begin
        slot_cmd_answered(lite_rsp.r.data[1:0]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge: req and rsp are the values seen before the edge
  // ---------------------------------------------------------------------------
  function void tick(cgn_axi_req_t req, bit rst_n, longint unsigned now);
    if (!rst_n) begin
      // Flops settle on the first edges of a reset from time zero, so the first cycles are skipped.
      if (reset_cycles < 4) reset_cycles++;
      else if (req.ar_valid || req.aw_valid || req.w_valid) begin
        protocol_error("valid asserted while the block is in reset");
      end
      reset_state();
      return;
    end
    reset_cycles = 0;

    // Held channels
    if (req.ar_valid && !ar_held) ar_since = now;
    if (req.aw_valid && !aw_held) aw_since = now;
    if (ar_held && (!req.ar_valid || req.ar != ar_prev)) protocol_error("AR changed before ready");
    if (aw_held && (!req.aw_valid || req.aw != aw_prev)) protocol_error("AW changed before ready");
    if (w_held && (!req.w_valid || req.w != w_prev)) protocol_error("W changed before ready");
    ar_held = req.ar_valid && !rsp.ar_ready;
    aw_held = req.aw_valid && !rsp.aw_ready;
    w_held  = req.w_valid && !rsp.w_ready;
    ar_prev = req.ar;
    aw_prev = req.aw;
    w_prev  = req.w;

    // Handshakes
    if (req.ar_valid && rsp.ar_ready) accept_ar(req.ar, now);
    if (req.aw_valid && rsp.aw_ready) accept_aw(req.aw, now);
    if (req.w_valid && rsp.w_ready) accept_w(req.w, now);

    if (rsp.r_valid && req.r_ready) begin
      read_beats++;
      if (r_id == int'(AxiIdLoad)) begin
        load_beat_last = now;
        if (log_load_beats) load_beats.push_back(now);
      end
      if (rsp.r.last) begin
        if (log_enable) begin
          rd_log.push_back('{now, axi_id_t'(r_id), rd_q[r_id][0].addr, rd_q[r_id][0].len, 1'b0, 0});
        end
        void'(rd_q[r_id].pop_front());
        rd_outstanding--;
        r_last_id = r_id;
        r_id      = -1;
      end else begin
        rd_q[r_id][0].beat++;
        if (interleave) r_id = -1;
      end
      rsp.r_valid = 1'b0;
    end

    if (rsp.b_valid && req.b_ready) begin
      if (b_id == int'(AxiIdCpl) && b_q[b_id][0].resp == AxiRespOkay) cq_b_ok++;
      if (b_log_enable) begin
        b_log.push_back('{now, axi_id_t'(b_id), b_q[b_id][0].addr, b_q[b_id][0].resp,
                          b_q[b_id][0].status});
        if (b_id == int'(AxiIdCpl) && b_q[b_id][0].resp == AxiRespOkay) begin
          cpl_history.push_back('{now, axi_id_t'(b_id), b_q[b_id][0].addr, b_q[b_id][0].resp,
                                  b_q[b_id][0].status});
        end
      end
      void'(b_q[b_id].pop_front());
      wr_outstanding--;
      b_last_id   = b_id;
      b_id        = -1;
      rsp.b_valid = 1'b0;
    end

    if (idle() && !req.ar_valid && !req.aw_valid && !req.w_valid) last_quiet = now;
    draw_stalls();

    // Next read beat
    if (!rsp.r_valid && stall_left[StallR] == 0 && draw_valid()) begin
      if (r_id < 0) r_id = pick_read(now + 1);
      if (r_id >= 0 && rd_q[r_id][0].ready_at <= now + 1 && load_beat_due(r_id, now + 1)) drive_r(r_id);
    end

    // Next write response
    if (!rsp.b_valid && stall_left[StallB] == 0 && draw_valid()) begin
      b_id = pick_write(now + 1);
      if (b_id >= 0) begin
        rsp.b.id    = axi_id_t'(b_id);
        rsp.b.resp  = b_q[b_id][0].resp;
        rsp.b_valid = 1'b1;
      end
    end

    // Timed AR release
    if (ar_gate && ar_release_armed && abort_open &&
        longint'(now) + 1 >= longint'(abort_answer) + longint'(ar_release_offset)) begin
      ar_gate          = 0;
      ar_release_armed = 0;
      ar_released_at   = now + 1;
    end
    rsp.ar_ready = draw_ready() && stall_left[StallAr] == 0 && (!ar_gate || ar_allow > 0);
    rsp.aw_ready = draw_ready() && stall_left[StallAw] == 0 && !aw_hold && now + 1 >= aw_open_at;
    rsp.w_ready  = draw_ready() && stall_left[StallW] == 0;
  endfunction

  function bit idle();
    return rd_outstanding == 0 && wr_outstanding == 0 && aw_q.size() == 0 && w_early.size() == 0;
  endfunction

endclass
