// =============================================================================
// cgn_tb_tests_stress.svh
// AXI stall, soak and error-timing tests
// =============================================================================

// -----------------------------------------------------------------------------
// Host state
// -----------------------------------------------------------------------------
// A completion event may trail its write response by a few cycles, and a W1C write takes effect somewhere
// between its issue and its response, so event checks allow this many cycles around both.
localparam longint unsigned EventSlack = 64;
localparam logic [31:0]     CplEvents = 32'h7;

longint unsigned event_clear_start[3];
longint unsigned event_clear_end  [3];
logic     [31:0] event_enable;
bit              irq_host;
longint unsigned sleep_until;
longint unsigned consumed;
longint unsigned cpl_retries;
int unsigned     interrupts;
int unsigned     event_reads;
int unsigned     ring_passes;
longint unsigned posted;
int unsigned     idle_reads;
longint unsigned counter_clear_start[5];
longint unsigned counter_clear_end  [5];
int unsigned     counter_reads;

// -----------------------------------------------------------------------------
// Address windows
// -----------------------------------------------------------------------------
function automatic longint unsigned sample_span(int unsigned samples);
  return 64'((2 * samples + 31) / 32 * 32);
endfunction

function void stress_slot_windows(int unsigned slot);
  bit             [255:0] beat;
  cgn_model_hdr_t         header;
  cgn_dram_read_beat(model_addr(slot), beat);
  header = beat;
  dram.add_window(AxiIdLoad, model_addr(slot), 64'(ModelImageBytes));
  dram.add_window(AxiIdLoad, longint'(header.weight_addr), longint'(header.weight_bytes));
  dram.add_window(AxiIdWeight, longint'(header.weight_addr), longint'(header.weight_bytes));
  dram.add_window(AxiIdParam, longint'(header.weight_addr), longint'(header.weight_bytes));
endfunction

// Windows open before the LOAD, so the load and verify reads are checked too
task automatic stress_bring_up(int unsigned slot, int kinds[$], int unsigned net_seed);
  foreach (kinds[i]) begin
    if (build_net(slot, kinds[i], net_seed)) begin
      stress_slot_windows(slot);
      host.bring_up(slot, model_addr(slot));
      sb.slot_loaded(slot, model_addr(slot));
      return;
    end
  end
  tb_fail($sformatf("no network kind fits slot %0d", slot));
endtask

function void stress_ring_windows();
  dram.windows[AxiIdDesc].delete();
  dram.windows[AxiIdCpl].delete();
  dram.add_window(AxiIdDesc, host.sq_base, 64'(32 * host.sq_size));
  dram.add_window(AxiIdCpl, host.cq_base, 64'(32 * host.cq_size));
endfunction

function void stress_release(cgn_tb_chunk chunk);
  dram.remove_window(AxiIdSample, chunk.desc.sample_addr);
  dram.remove_window(AxiIdResult0, chunk.desc.result_addr);
  dram.remove_window(AxiIdResult1, chunk.desc.result_addr);
endfunction

task automatic stress_setup();
  dram.clear_windows();
  stress_ring_windows();
  dram.check_windows = 1;
  dram.b_log_enable  = 1;
  dram.b_log.delete();
  dram.cpl_history.delete();
  dram.cq_aw_count   = 0;
  dram.cq_b_ok       = 0;
  posted             = 0;
  idle_reads         = 0;
  dram.cq_limit      = 64'(host.cq_size) - 1;
  dram.check_cq_room = 1;
  consumed           = 0;
  cpl_retries        = 0;
  sleep_until        = 0;
  interrupts         = 0;
  event_reads        = 0;
  ring_passes        = 0;
  event_clear_start  = '{default: vif.cycle};
  event_clear_end    = '{default: vif.cycle};
  event_enable       = 0;
  counter_clear_start = '{default: vif.cycle};
  counter_clear_end   = '{default: vif.cycle};
  counter_reads       = 0;
endtask

task automatic stress_teardown();
  dram.check_windows  = 0;
  dram.check_cq_room  = 0;
  dram.b_log_enable   = 0;
  dram.stall_permille = 0;
  irq_host            = 0;
  sleep_until         = 0;
  tb_info($sformatf(
          "peaks %0d reads and %0d writes outstanding, stalls AR %0d AW %0d W %0d R %0d B %0d cycles",
          dram.rd_peak, dram.wr_peak, dram.stall_cycles[0], dram.stall_cycles[1],
          dram.stall_cycles[2], dram.stall_cycles[3], dram.stall_cycles[4]));
  tb_info($sformatf(
          "%0d interrupts served, %0d checked EVENTS reads, %0d counter reads, %0d ring passes, %0d idle reads",
          interrupts, event_reads, counter_reads, ring_passes, idle_reads));
  tb_check(dram.protocol_errors == 0, $sformatf("%0d AXI rule violations", dram.protocol_errors));
endtask

// Rings can only be resized at a clean point.
task automatic stress_rings(int unsigned sq_entries, int unsigned cq_entries);
  host.enable(0);
  wait_idle(200000);
  host.setup_rings(SqBase, sq_entries, CqBase, cq_entries);
  dram.cq_aw_count = 0;
  dram.cq_b_ok     = 0;
  posted           = 0;
  dram.cq_limit    = 64'(cq_entries) - 1;
  consumed         = 0;
  cpl_retries      = 0;
  stress_ring_windows();
  host.enable(1);
endtask

// -----------------------------------------------------------------------------
// Chunks
// -----------------------------------------------------------------------------
// A forced status other than OK replaces the prediction, and the result area then holds the
// sentinel that must survive. Result windows open only for chunks expected to write.
function cgn_tb_chunk stress_expect(cgn_desc_t desc, cgn_status_e forced = StatusOk,
                                    bit bus = 0);
  cgn_tb_chunk chunk = sb.add(desc, beam, mad_floor, vif.cycle);
  if (chunk.handle >= 0) cgn_model_guard_result(chunk.handle, desc.result_addr);
  if (chunk.expect_status == StatusOk && forced != StatusDesc) begin
    dram.add_window(AxiIdSample, desc.sample_addr, sample_span(32'(desc.samples)));
  end
  if (forced != StatusOk) begin
    chunk.expect_status = forced;
    sb.mark_result_area(desc.result_addr);
  end else if (bus) begin
    chunk.expect_bus = 1;
    sb.mark_result_area(desc.result_addr);
  end else if (chunk.expect_status == StatusOk) begin
    dram.add_window(AxiIdResult0, desc.result_addr, 64'(ResultAreaBytes));
    dram.add_window(AxiIdResult1, desc.result_addr, 64'(ResultAreaBytes));
  end
  return chunk;
endfunction

// Entries below SQ_HEAD are free for software to reuse, so they are overwritten with descriptors
// that would fail every check.
function void stress_scribble();
  cgn_desc_t junk = '1;
  if (host.sq_size > 64) return;
  for (int unsigned i = host.sq_tail; i != host.sq_head_seen; i = (i + 1) % host.sq_size) begin
    cgn_dram_write_beat(host.sq_base + 64'(32 * i), junk, '1);
  end
endfunction

task automatic stress_submit(cgn_desc_t desc, output cgn_tb_chunk chunk,
                             input cgn_status_e forced = StatusOk, input bit bus = 0);
  while (host.sq_full()) begin
    stress_wait(poll_interval);
    host.refresh_sq_head();
  end
  stress_scribble();
  chunk = stress_expect(desc, forced, bus);
  host.post(desc);
  posted++;
endtask

// Several descriptors behind one doorbell, as many as the ring has room for
task automatic stress_submit_batch(cgn_desc_t descs[$]);
  cgn_tb_chunk chunk;
  int unsigned next = 0;
  while (next < descs.size()) begin
    while (host.sq_full()) begin
      stress_wait(poll_interval);
      host.refresh_sq_head();
    end
    stress_scribble();
    while (next < descs.size() && !host.sq_full()) begin
      chunk = stress_expect(descs[next]);
      cgn_dram_write_beat(host.sq_base + 64'(32 * host.sq_tail), descs[next], '1);
      host.sq_tail = (host.sq_tail + 1) % host.sq_size;
      posted++;
      next++;
    end
    host.wr(RegSqTail, host.sq_tail);
  end
endtask

// Areas moved by a random number of beats inside their strides, so that sample reads and result
// writes cross 4 KiB boundaries at every offset
function cgn_desc_t stress_desc(int unsigned slot, int unsigned samples, int pattern);
  cgn_desc_t   desc;
  int unsigned id = chunk_id++;
  desc             = '0;
  desc.tag         = {seed[11:0], 20'(id)};
  desc.samples     = 16'(samples);
  desc.slot        = 8'(slot);
  desc.sample_addr = SampleBase + SampleStride * 64'(id % 4096) + 64'(32 * $urandom_range(191, 0));
  desc.result_addr = ResultBase + ResultStride * 64'(id % 65536) + 64'(32 * $urandom_range(59, 0));
  if (samples > 0) cgn_samples_build(seed * 7919 + id, pattern, samples, desc.sample_addr);
  return desc;
endfunction

function int unsigned stress_length(int unsigned slot);
  int unsigned limit = max_samples(slot);
  int unsigned roll = $urandom_range(99, 0);
  int unsigned edges[$];
  edges = '{1, 2, 3, 16, 511, 512, 513, limit - 1, limit};
  if (roll < 25) return $urandom_range(16, 1);
  if (roll < 40) return edges[$urandom_range(edges.size() - 1, 0)];
  if (roll < 50) return limit;
  return $urandom_range(limit, 1);
endfunction

// -----------------------------------------------------------------------------
// Completions and events
// -----------------------------------------------------------------------------
// Reads every entry that has arrived, then moves CQ_HEAD once. The room check is widened before
// the write, because the block may see the new head before the write response returns.
task automatic stress_consume();
  cgn_cpl_t            cpl;
  bit          [255:0] beat;
  bit                  found;
  int unsigned         taken = 0;
  do begin
    int unsigned finished = sb.finished.size();
    cgn_dram_read_beat(host.cq_base + 64'(32 * host.cq_head), beat);
    cpl   = beat;
    found = (cpl.flags[CplFlagPhase] == host.cq_phase);
    if (found) begin
      sb.check(cpl, host.cq_head, host.cq_phase, vif.cycle);
      if (sb.finished.size() > finished) stress_release(sb.finished[$]);
      host.cq_head++;
      if (host.cq_head == host.cq_size) begin
        host.cq_head  = 0;
        host.cq_phase = !host.cq_phase;
        ring_passes++;
      end
      taken++;
    end
  end while (found);
  if (taken == 0) return;
  consumed += 64'(taken);
  dram.cq_limit = consumed + cpl_retries + 64'(host.cq_size) - 1;
  host.wr(RegCqHead, host.cq_head);
endtask

function bit event_source(int unsigned index, cgn_tb_dram::b_rec_t rec);
  if (rec.id != AxiIdCpl) return 0;
  case (index)
    EvCompletion: return rec.resp == AxiRespOkay;
    EvError:      return rec.resp == AxiRespOkay && rec.status != 0;
    default:      return rec.resp != AxiRespOkay;
  endcase
endfunction

// A flag must be set when a write response that raises it came after its last clear had taken
// effect, and may be set only when one came after that clear began.
task automatic stress_read_events(output logic [31:0] events);
  bit              irq_before;
  bit              irq_after;
  longint unsigned issued;
  longint unsigned returned;
  string           names[3] = '{"COMPLETION", "ERROR", "FATAL"};
  irq_before = vif.irq;
  issued     = vif.cycle;
  host.rd(RegEvents, events);
  returned = vif.cycle;
  host.wait_cycles(2);
  irq_after = vif.irq;
  event_reads++;

  if (irq_before) begin
    tb_check((events & event_enable) != 0, $sformatf(
             "irq_o high before a read of EVENTS %h with EVENT_EN %h", events, event_enable));
  end
  if ((events & event_enable) != 0) begin
    tb_check(irq_after, $sformatf("irq_o low with EVENTS %h and EVENT_EN %h", events, event_enable));
  end

  for (int unsigned b = 0; b < 3; b++) begin
    bit must = 0;
    bit may = 0;
    foreach (dram.b_log[i]) begin
      if (event_source(b, dram.b_log[i])) begin
        if (dram.b_log[i].cycle > event_clear_end[b] + EventSlack &&
            dram.b_log[i].cycle + EventSlack < issued) begin
          must = 1;
        end
        if (dram.b_log[i].cycle + EventSlack >= event_clear_start[b] &&
            dram.b_log[i].cycle <= returned) begin
          may = 1;
        end
      end
    end
    if (must && !events[b]) begin
      tb_fail($sformatf("EVENTS.%s clear after a completion write that raises it (cleared at %0d)",
                        names[b], event_clear_end[b]));
    end else if (events[b] && !may) begin
      tb_fail($sformatf("EVENTS.%s set with no completion write that raises it since %0d",
                        names[b], event_clear_start[b]));
    end else begin
      tb_pass();
    end
  end
endtask

task automatic stress_clear_events(logic [31:0] events);
  longint unsigned started = vif.cycle;
  longint unsigned oldest;
  host.wr(RegEvents, events);
  for (int unsigned b = 0; b < 3; b++) begin
    if (events[b]) begin
      event_clear_start[b] = started;
      event_clear_end[b]   = vif.cycle;
    end
  end
  oldest = event_clear_start[0];
  for (int unsigned b = 1; b < 3; b++) if (event_clear_start[b] < oldest) oldest = event_clear_start[b];
  while (dram.b_log.size() > 0 && dram.b_log[0].cycle + 2 * EventSlack < oldest) begin
    void'(dram.b_log.pop_front());
  end
endtask

task automatic stress_enable_events(logic [31:0] enable);
  logic [31:0] events;
  host.wr(RegEventEn, enable);
  event_enable = enable;
  host.wait_cycles(4);
  stress_read_events(events);
  stress_clear_events(events);
endtask

// Completions of one status whose write response lies in the window, first and last included
function int unsigned cpl_tally(int unsigned status, longint unsigned first, longint unsigned last);
  int unsigned count = 0;
  foreach (dram.cpl_history[i]) begin
    if (32'(dram.cpl_history[i].status) == status && dram.cpl_history[i].cycle >= first &&
        dram.cpl_history[i].cycle <= last) begin
      count++;
    end
  end
  return count;
endfunction

// A status counter holds every completion written after its last clear took effect, so it lies
// between the responses that surely came after the clear and before the read, and those that
// came after the clear began and before the read returned. With clear set, a random choice of
// the five counters is cleared afterwards.
task automatic stress_check_counters(bit clear);
  logic            [31:0] value;
  logic            [31:0] mask;
  longint unsigned        issued;
  longint unsigned        started;
  int unsigned            lower;
  int unsigned            upper;
  for (int unsigned s = CntCplOk; s <= CntCplDesc; s++) begin
    issued = vif.cycle;
    host.counter(s, value);
    lower = (issued > counter_clear_end[s] + 2 * EventSlack) ?
        cpl_tally(s, counter_clear_end[s] + 1, issued - EventSlack) : 0;
    upper = cpl_tally(s, (counter_clear_start[s] > EventSlack) ?
                      counter_clear_start[s] - EventSlack : 0, vif.cycle);
    counter_reads++;
    tb_check(value >= lower && value <= upper, $sformatf(
             "counter %0d reads %0d, completions since its clear at %0d: %0d to %0d", s, value,
             counter_clear_end[s], lower, upper));
  end
  if (!clear) return;
  mask    = 32'($urandom_range(31, 1));
  started = vif.cycle;
  host.wr(RegCounterClear, mask);
  for (int unsigned s = CntCplOk; s <= CntCplDesc; s++) begin
    if (mask[s]) begin
      counter_clear_start[s] = started;
      counter_clear_end[s]   = vif.cycle;
    end
  end
endtask

// EVENT_EN gates irq_o without touching the flags.
task automatic stress_toggle_enable();
  logic [31:0] saved = event_enable;
  logic [31:0] events;
  host.wr(RegEventEn, 0);
  event_enable = 0;
  host.wait_cycles(4);
  tb_check(!vif.irq, "irq_o high with every event disabled");
  host.wr(RegEventEn, saved);
  event_enable = saved;
  host.wait_cycles(4);
  stress_read_events(events);
endtask

// Each slot holds one reference for every chunk dispatched on it whose completion is not yet
// written. Valid only while nothing is dispatched or completed, that is idle or halted.
task automatic stress_check_refs(string when);
  logic [31:0] head;
  logic [31:0] data;
  int unsigned held[4] = '{default: 0};
  int unsigned waiting;
  host.rd(RegSqHead, head);
  waiting = (host.sq_tail + host.sq_size - 32'(head[15:0])) % host.sq_size;
  for (int unsigned i = 0; i + waiting < sb.pending.size(); i++) begin
    if (sb.pending[i].expect_status == StatusOk) held[sb.pending[i].desc.slot[1:0]]++;
  end
  for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
    host.slot_status(s, data);
    tb_check(32'(data[12:8]) == held[s], $sformatf("slot %0d holds %0d references %s, expected %0d",
                                                 s, data[12:8], when, held[s]));
  end
endtask

// STATUS.IDLE may be read as set only if the AXI port was quiet during the read and every chunk
// dispatched before it had its completion written.
task automatic stress_check_idle();
  logic     [31:0] head;
  logic     [31:0] status;
  longint unsigned issued;
  longint unsigned dispatched;
  host.rd(RegSqHead, head);
  dispatched = posted - 64'((host.sq_tail + host.sq_size - 32'(head[15:0])) % host.sq_size);
  issued     = vif.cycle;
  host.rd(RegStatus, status);
  if (!status[0]) return;
  idle_reads++;
  tb_check(dram.last_quiet + 4 >= issued, $sformatf(
           "STATUS.IDLE set with AXI traffic from cycle %0d to %0d", dram.last_quiet, vif.cycle));
  tb_check(dram.cq_b_ok >= dispatched, $sformatf(
           "STATUS.IDLE set with %0d chunks dispatched and %0d completions written", dispatched,
           dram.cq_b_ok));
endtask

// Clearing ENABLE stops dispatch while completions go on. A dispatch already under way when the
// write lands may still move SQ_HEAD, so the head is taken 64 cycles later.
task automatic stress_pause_dispatch();
  logic [31:0] first;
  logic [31:0] last;
  host.enable(0);
  host.wait_cycles(64);
  host.rd(RegSqHead, first);
  stress_wait($urandom_range(5000, 500));
  host.rd(RegSqHead, last);
  tb_check(first[15:0] == last[15:0], $sformatf("SQ_HEAD moved from %0d to %0d with ENABLE clear",
                                                first[15:0], last[15:0]));
  host.enable(1);
endtask

// An interrupt-driven host reads completions only after irq_o, so a lost event hangs the drain.
task automatic stress_service();
  logic [31:0] events;
  if (vif.cycle < sleep_until) return;
  if (irq_host) begin
    if (!vif.irq) return;
    interrupts++;
    stress_read_events(events);
    stress_clear_events(events);
  end
  stress_consume();
endtask

task automatic stress_wait(int unsigned cycles);
  host.wait_cycles(cycles);
  stress_service();
endtask

task automatic stress_drain(longint unsigned timeout = 0);
  longint unsigned limit = vif.cycle + ((timeout == 0) ? drain_timeout : timeout);
  logic     [31:0] tail;
  while (sb.pending.size() > 0 && vif.cycle < limit) stress_wait(poll_interval);
  if (sb.pending.size() == 0) begin
    tb_pass();
    return;
  end
  host.rd(RegCqTail, tail);
  tb_fail($sformatf(
          "%0d chunks without completion: irq_o %0d, CQ_TAIL %0d, host CQ_HEAD %0d, SQ_TAIL %0d",
          sb.pending.size(), vif.irq, tail[15:0], host.cq_head, host.sq_tail));
endtask

// -----------------------------------------------------------------------------
// soak
// -----------------------------------------------------------------------------
// Rejected descriptors complete without the data path, so they carry both rings of the largest size
// past their wrap, with real chunks placed on either side of it.
task automatic stress_max_ring(int unsigned size);
  int unsigned     total = size + 24;
  int unsigned     min_latency = dram.min_latency;
  int unsigned     max_latency = dram.max_latency;
  int unsigned     stall_permille = dram.stall_permille;
  bit              irq_saved = irq_host;
  cgn_tb_chunk     chunk;
  cgn_desc_t       desc;
  longint unsigned started = vif.cycle;

  dram.min_latency    = 1;
  dram.max_latency    = 8;
  dram.stall_permille = 0;
  irq_host            = 0;
  stress_rings(size, size);
  for (int unsigned i = 0; i < total; i++) begin
    bit real_chunk = (i < 2) || (i + 6 >= size && i < size + 6);
    if (real_chunk) begin
      desc = make_desc(i % 3, $urandom_range(64, 1), 0);
    end else begin
      desc             = '0;
      desc.tag         = {12'hFED, 20'(i)};
      desc.samples     = 16'd1;
      desc.flags       = 8'h80;
      desc.result_addr = ResultBase + 64'h10;
    end
    while (host.sq_full()) begin
      stress_wait(poll_interval);
      host.refresh_sq_head();
    end
    chunk = stress_expect(desc);
    cgn_dram_write_beat(host.sq_base + 64'(32 * host.sq_tail), desc, '1);
    host.sq_tail = (host.sq_tail + 1) % host.sq_size;
    posted++;
    if (real_chunk || i % 256 == 255 || i + 1 == total) host.wr(RegSqTail, host.sq_tail);
    if (i % 256 == 255) stress_service();
  end
  stress_drain();
  tb_check(host.cq_phase == 1'b0 && host.cq_head == 24, $sformatf(
           "completion ring at index %0d, phase %0d after %0d entries of a ring of %0d", host.cq_head,
           host.cq_phase, total, size));
  tb_info($sformatf("%0d entries through rings of %0d in %0d cycles", total, size,
                    vif.cycle - started));
  sb.free_all();
  dram.min_latency    = min_latency;
  dram.max_latency    = max_latency;
  dram.stall_permille = stall_permille;
  irq_host            = irq_saved;
endtask

// Chunks below SQ_HEAD have taken their snapshot, so a COMMIT while they still wait for the
// normalizer or a lane must not reach them.
task automatic stress_snapshot();
  cgn_tb_chunk chunk;
  int unsigned hits;
  stress_rings(32, 32);
  set_shadow(4, 1);
  for (int unsigned i = 0; i < 10; i++) begin
    stress_submit(make_desc(i % 3, $urandom_range(max_samples(i % 3), max_samples(i % 3) / 2), 0),
                  chunk);
  end
  host.wait_sq_drained(2000000);
  hits = sb.floor_hits;
  set_shadow(32, 65535);
  for (int unsigned i = 0; i < 6; i++) begin
    stress_submit(make_desc(i % 3, $urandom_range(max_samples(i % 3), 100), 0), chunk);
  end
  stress_drain();
  tb_check(sb.floor_hits > hits, "no chunk used the MAD floor of 65,535 set by COMMIT");
endtask

task automatic test_soak();
  int unsigned        sq_sizes [7] = '{2, 2, 3, 7, 32768, 4, 64};
  int unsigned        cq_sizes [7] = '{2, 3, 2, 5, 32768, 16, 2};
  int unsigned        widths   [7] = '{8, 1, 32, 4, 16, 8, 1};
  int unsigned        per_phase = 12;
  cgn_desc_t          batch    [$];
  cgn_tb_chunk        chunk;
  cgn_desc_t          desc;
  logic        [31:0] events;
  void'($value$plusargs("chunks=%d", per_phase));

  dram.min_latency    = 4;
  dram.max_latency    = 300;
  dram.ready_percent  = 60;
  dram.valid_percent  = 70;
  dram.stall_permille = 2;
  dram.stall_max      = 400;
  lite.max_delay      = 4;
  start(sq_sizes[0], cq_sizes[0]);
  stress_setup();
  stress_bring_up(0, '{0}, seed);
  stress_bring_up(1, '{5, 1, 3}, seed + 1);
  stress_bring_up(2, '{9}, seed + 2);
  stress_enable_events(CplEvents);
  irq_host = 1;

  foreach (sq_sizes[p]) begin
    if (p > 0) stress_rings(sq_sizes[p], cq_sizes[p]);
    set_shadow(widths[p], (p == 3) ? 300 : 1);
    tb_info($sformatf("phase %0d: rings %0d and %0d, width %0d", p, sq_sizes[p], cq_sizes[p],
                      widths[p]));
    // The last phase fills the context table behind a full completion ring.
    if (sq_sizes[p] > 16) sleep_until = vif.cycle + 60000;
    for (int unsigned i = 0; i < ((sq_sizes[p] > 16) ? 2 * per_phase : per_phase); i++) begin
      int unsigned roll = $urandom_range(99, 0);
      int unsigned slot = $urandom_range(2, 0);
      if (roll < 5) desc = make_desc(3, 100, 0);
      else if (roll < 10) desc = make_desc(slot, max_samples(slot) + 1, 0);
      else desc = stress_desc(slot, stress_length(slot), $urandom_range(4, 0));
      batch.push_back(desc);
      if ($urandom_range(2, 0) != 0) begin
        if (batch.size() == 1) stress_submit(desc, chunk);
        else stress_submit_batch(batch);
        batch.delete();
      end

      // Host stops reading completions, so the ring fills behind it
      if ($urandom_range(5, 0) == 0) sleep_until = vif.cycle + 64'($urandom_range(20000, 2000));
      if ($urandom_range(7, 0) == 0) stress_toggle_enable();
      if ($urandom_range(3, 0) == 0) stress_check_idle();
      if ($urandom_range(7, 0) == 0) stress_pause_dispatch();
      if ($urandom_range(5, 0) == 0) stress_check_counters(0);
      stress_wait($urandom_range(3000, 1));
    end
    if (batch.size() > 0) stress_submit_batch(batch);
    batch.delete();
    stress_drain();
    stress_check_idle();

    // The host sees an entry when its data lands, and the reference goes at its write response.
    for (int unsigned waited = 0; dram.cq_b_ok < posted && waited < 20000; waited += 16) begin
      host.wait_cycles(16);
    end
    host.wait_cycles(16);
    stress_check_refs("after the drain");
  end
  stress_max_ring(32768);
  stress_snapshot();

  // Idle interrupt after the last clear
  host.wait_cycles(2000);
  stress_read_events(events);
  stress_clear_events(events);
  host.wait_cycles(8);
  tb_check(!vif.irq, "irq_o high after every event was cleared with the block idle");
  tb_check(ring_passes >= 15, $sformatf("completion ring wrapped only %0d times", ring_passes));
  stress_teardown();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// axi_stress
// -----------------------------------------------------------------------------
// LOAD and VERIFY of slot 3 aborted by ERASE, then loaded, verified, activated and retired, while
// chunks run
task automatic stress_slot_traffic(output bit done);
  cgn_load_result_e        result;
  logic             [31:0] data;
  done = 0;
  host.start_load(3, model_addr(3));
  host.expect_slot_cmd(SlotCmdErase, 3, CmdResultOk);
  host.slot_status(3, data);
  tb_check(data[1:0] == SlotEmpty, $sformatf("slot 3 state %0d right after ERASE of a running LOAD",
                                             data[1:0]));
  host.wait_load(3, result);
  tb_check(result == LoadResultAborted, $sformatf("aborted LOAD ended %s", result.name()));

  // The same for a VERIFY, which reads the whole weight image
  host.start_load(3, model_addr(3));
  host.wait_load(3, result);
  tb_check(result == LoadResultOk, $sformatf("LOAD of slot 3 ended %s", result.name()));
  host.expect_slot_cmd(SlotCmdVerify, 3, CmdResultOk);
  host.expect_slot_cmd(SlotCmdErase, 3, CmdResultOk);
  host.slot_status(3, data);
  tb_check(data[1:0] == SlotEmpty, $sformatf(
           "slot 3 state %0d right after ERASE of a running VERIFY", data[1:0]));
  host.wait_load(3, result);
  tb_check(result == LoadResultAborted, $sformatf("aborted VERIFY ended %s", result.name()));
  host.bring_up(3, model_addr(3));
  host.expect_slot_cmd(SlotCmdRetire, 3, CmdResultOk);
  wait_slot_state(3, SlotEmpty, data);
  tb_check(data[1:0] == SlotEmpty, $sformatf("slot 3 state %0d after RETIRE without chunks", data[1:0]));
  done = 1;
endtask

task automatic test_axi_stress();
  int unsigned        chunks = 8;
  cgn_tb_chunk        chunk;
  bit                 slot_done;
  logic        [31:0] data;
  longint unsigned    faulted[$];
  void'($value$plusargs("chunks=%d", chunks));

  // Long latencies with every ready high, so the outstanding limits fill. The newest burst is
  // answered first, so early requests wait longest.
  dram.pick_mode     = 1;
  dram.min_latency   = 400;
  dram.max_latency   = 1200;
  dram.ready_percent = 100;
  dram.valid_percent = 100;
  lite.max_delay     = 2;
  start(16, 16);
  stress_setup();
  stress_bring_up(0, '{0}, seed);
  stress_bring_up(1, '{1, 5, 3}, seed + 1);
  set_shadow(8, 1);
  dram.rd_peak = 0;
  dram.wr_peak = 0;
  for (int unsigned i = 0; i < chunks; i++) begin
    stress_submit(stress_desc(i % 2, stress_length(i % 2), 0), chunk);
  end
  stress_drain();
  tb_info($sformatf("long latency: peaks %0d reads and %0d writes outstanding", dram.rd_peak,
                    dram.wr_peak));

  // Ready and valid held low for long stretches on every channel, slot commands in flight
  dram.min_latency    = 1;
  dram.max_latency    = 1500;
  dram.ready_percent  = 50;
  dram.valid_percent  = 50;
  dram.stall_permille = 4;
  dram.stall_max      = 2000;
  if (!build_net(3, 0, seed + 3)) tb_fail("cannot build network kind 0 for slot 3");
  stress_slot_windows(3);
  set_shadow(32, 1);
  fork
    stress_slot_traffic(slot_done);
  join_none
  dram.ax_log.delete();
  dram.log_enable = 1;
  for (int unsigned i = 0; i < chunks; i++) begin
    cgn_desc_t desc = stress_desc(i % 2, stress_length(i % 2), i % 5);
    int unsigned roll = $urandom_range(5, 0);
    dram.pick_mode = i % 4;
    stress_submit(desc, chunk);

    // Single-beat faults on this chunk's own sample read or first move beat
    if (roll == 0 && chunk.expect_status == StatusOk) begin
      dram.add_error(desc.sample_addr + 64'(32 * $urandom_range((2 * desc.samples - 1) / 32, 0)), 32,
                     1, 0, AxiRespSlverr, 1);
      chunk.expect_bus = 1;
      faulted.push_back(desc.result_addr);
    end else if (roll == 1 && chunk.expect_status == StatusOk) begin
      dram.add_error(desc.result_addr + 64'(ResultMoveOffset), 32, 0, 1, AxiRespDecerr, 1);
      chunk.expect_bus = 1;
      faulted.push_back(desc.result_addr);
    end
    stress_wait($urandom_range(4000, 1));
  end
  stress_drain();
  while (!slot_done) stress_wait(256);
  foreach (faulted[i]) begin
    int unsigned late = writes_after_error(faulted[i]);
    tb_check(late == 0, $sformatf("%0d result writes at %h after its error response", late,
                                  faulted[i]));
  end
  dram.log_enable = 0;
  dram.ax_log.delete();

  // Every boundary at once: small rings, a host that stops reading, interrupts and long stalls
  dram.pick_mode = 0;
  stress_rings(4, 3);
  stress_enable_events(CplEvents);
  irq_host = 1;
  set_shadow(8, 1);
  fork
    stress_slot_traffic(slot_done);
  join_none
  for (int unsigned i = 0; i < 2 * chunks; i++) begin
    stress_submit(stress_desc(i % 2, (i % 3 == 2) ? max_samples(i % 2) + 1 : stress_length(i % 2), 0),
                  chunk);
    if (i % 4 == 1) sleep_until = vif.cycle + 64'($urandom_range(30000, 5000));
    if (i % 2 == 0) stress_check_counters(1);
    stress_wait($urandom_range(2000, 1));
  end
  stress_drain();
  while (!slot_done) stress_wait(256);
  host.rd(RegStatus, data);
  tb_check(!data[1], "STATUS.HALTED after the stall run");

  tb_info($sformatf("stall run: %0d interrupts served, %0d checked EVENTS reads, %0d counter reads",
                    interrupts, event_reads, counter_reads));

  // Reset with bursts held on every channel, then a full run on fresh contents
  irq_host           = 0;
  sleep_until        = 0;
  lite.ready_percent = 20;
  for (int unsigned i = 0; i < 6; i++) stress_submit(make_desc(i % 2, stress_length(i % 2), 0), chunk);
  host.wait_cycles($urandom_range(20000, 2000));
  for (int unsigned waited = 0; dram.aw_q.size() + dram.w_early.size() == 0 && waited < 100000;
       waited++) begin
    @(posedge vif.clk_i);
  end
  stress_reset();
  set_shadow(8, 1);
  stress_bring_up(0, '{0}, seed + 5);
  stress_bring_up(1, '{1, 5, 3}, seed + 6);
  for (int unsigned i = 0; i < chunks; i++) begin
    stress_submit(stress_desc(i % 2, stress_length(i % 2), 0), chunk);
    stress_wait($urandom_range(2000, 1));
  end
  stress_drain();
  stress_teardown();
  final_checks();
endtask

task automatic stress_reset();
  cgn_tb_lite_op first;
  tb_info($sformatf("reset with %0d reads and %0d writes outstanding, %0d write bursts open",
                    dram.rd_outstanding, dram.wr_outstanding, dram.aw_q.size() + dram.w_early.size()));
  @(negedge vif.clk_i);
  vif.rst_req = 1'b1;
  repeat (5) @(negedge vif.clk_i);
  first       = lite.post_read_now(RegId);
  vif.rst_req = 1'b0;
  lite.wait_done(first);
  tb_check(!first.aborted && first.resp == AxiRespOkay && first.rdata == IdValue, $sformatf(
           "first access after reset: resp %0d data %h", first.resp, first.rdata));
  tb_check(!vif.irq, "irq_o high after reset");

  foreach (sb.pending[i]) sb.finished.push_back(sb.pending[i]);
  sb.pending.delete();
  sb.free_all();
  sb.status_count   = '{default: 0};
  sb.saturation_sum = 0;
  sb.floor_hits     = 0;
  foreach (sb.slot_state[s]) sb.slot_state[s] = SlotEmpty;
  check_reset_values();

  cgn_dram_clear();
  dram.clear_errors();
  host.setup_rings(SqBase, 8, CqBase, 8);
  stress_setup();
  host.enable(1);
endtask

// -----------------------------------------------------------------------------
// err_timing
// -----------------------------------------------------------------------------
// Row groups of a layer's tiles, as in the weight image rules
function int unsigned row_groups(cgn_layer_t layer);
  int unsigned a = cfg.ArrayDim;
  int unsigned cin = 32'(layer.cin);
  int unsigned kernel = (layer.op == OpDwpw) ? 1 : 32'(layer.kernel);
  if (cin >= a) return kernel * ((cin + a - 1) / a);
  if (layer.dilation <= 1 || layer.op == OpDwpw) return (kernel + a / cin - 1) / (a / cin);
  return kernel;
endfunction

function cgn_layer_t program_layer(int unsigned slot, int unsigned index);
  bit [255:0] beat;
  cgn_dram_read_beat(model_addr(slot) + 64'(ModelLayerOffset) + 64'(32 * index), beat);
  return cgn_layer_t'(beat);
endfunction

function cgn_layer_t final_layer(int unsigned slot);
  bit             [255:0] beat;
  cgn_model_hdr_t         header;
  cgn_dram_read_beat(model_addr(slot), beat);
  header = beat;
  return program_layer(slot, 32'(header.layers) - 1);
endfunction

function longint unsigned slot_weight_addr(int unsigned slot);
  bit             [255:0] beat;
  cgn_model_hdr_t         header;
  cgn_dram_read_beat(model_addr(slot), beat);
  header = beat;
  return longint'(header.weight_addr);
endfunction

// Last beat of the final layer's last tile
function longint unsigned last_tile_beat(int unsigned slot);
  cgn_layer_t  layer = final_layer(slot);
  int unsigned tiles = ((32'(layer.cout) + cfg.ArrayDim - 1) / cfg.ArrayDim) * row_groups(layer);
  return slot_weight_addr(slot) + longint'(layer.tile_off) +
         64'(tiles * cfg.ArrayDim * cfg.ArrayDim) - 64'(BeatBytes);
endfunction

task automatic wait_halted(longint unsigned timeout = 3000000);
  logic     [31:0] data;
  longint unsigned limit = vif.cycle + timeout;
  do begin
    stress_wait(128);
    host.rd(RegStatus, data);
  end while (!data[1] && vif.cycle < limit);
  tb_check(data[1], "STATUS.HALTED not set after a failed completion write");
endtask

// Result writes of a chunk issued after the error response on one of them
function int unsigned writes_after_error(longint unsigned area);
  longint unsigned failed = 0;
  int unsigned     late = 0;
  foreach (dram.b_log[i]) begin
    if (dram.b_log[i].resp != AxiRespOkay && dram.b_log[i].addr >= area &&
        dram.b_log[i].addr < area + 64'(ResultAreaBytes) && failed == 0) begin
      failed = dram.b_log[i].cycle;
    end
  end
  if (failed == 0) return 0;
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write && dram.ax_log[i].addr >= area &&
        dram.ax_log[i].addr < area + 64'(ResultAreaBytes) && dram.ax_log[i].valid_cycle > failed) begin
      late++;
    end
  end
  return late;
endfunction

task automatic test_err_timing();
  cgn_tb_chunk             chunk;
  cgn_tb_chunk             victim;
  cgn_desc_t               desc;
  cgn_desc_t               descs     [$];
  cgn_cpl_t                predicted;
  logic             [31:0] data;
  logic             [31:0] events;
  logic             [31:0] sq_head;
  longint unsigned         writes;
  cgn_load_result_e        result;
  bit                      load_done;
  int unsigned             fail_index;
  int unsigned             desc_error = 2;

  dram.min_latency = 20;
  dram.max_latency = 300;
  lite.max_delay   = 3;
  start(16, 4);
  stress_setup();
  stress_bring_up(0, '{0}, seed);
  stress_bring_up(1, '{5, 1, 3}, seed + 1);
  stress_enable_events(32'h3F);

  // Descriptor read error on a descriptor fetched alone
  stress_submit(make_desc(0, 64, 0), chunk);
  stress_drain();
  dram.add_error(host.sq_base + 64'(32 * host.sq_tail), 32, 1, 0, AxiRespSlverr, 1);
  stress_submit(make_desc(0, 200, 0), chunk, StatusDesc);
  stress_wait(2000);
  stress_submit(make_desc(0, 90, 0), chunk);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "descriptor read error never hit");

  // DECERR on one of four descriptors behind one doorbell
  void'($value$plusargs("desc_error=%d", desc_error));
  for (int unsigned i = 0; i < 4; i++) descs.push_back(make_desc(i % 2, 40 + 30 * i, 0));
  dram.add_error(host.sq_base + 64'(32 * ((host.sq_tail + desc_error) % host.sq_size)), 32, 1, 0,
                 AxiRespDecerr, 1);
  foreach (descs[i]) begin
    chunk = stress_expect(descs[i], (i == desc_error) ? StatusDesc : StatusOk);
    cgn_dram_write_beat(host.sq_base + 64'(32 * host.sq_tail), descs[i], '1);
    host.sq_tail = (host.sq_tail + 1) % host.sq_size;
  end
  host.wr(RegSqTail, host.sq_tail);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "descriptor read error in a burst never hit");

  // Weight error on the last beat of the final layer's last tile, and a parameter error on the
  // final layer's block, each on the only chunk of slot 1 in flight while slot 0 streams
  dram.add_error(last_tile_beat(1), 32, 1, 0, AxiRespSlverr, 1);
  stress_submit(make_desc(0, max_samples(0), 0), chunk);
  stress_submit(make_desc(1, max_samples(1), 0), victim, StatusOk, 1);
  stress_submit(make_desc(0, 300, 0), chunk);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "weight read error never hit");
  dram.add_error(slot_weight_addr(1) + longint'(final_layer(1).param_off), 64, 1, 0, AxiRespDecerr, 1);
  stress_submit(make_desc(0, 700, 0), chunk);
  stress_submit(make_desc(1, max_samples(1) / 2, 0), victim, StatusOk, 1);
  stress_submit(make_desc(0, 300, 0), chunk);
  stress_submit(make_desc(1, 120, 0), chunk);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "parameter read error never hit");

  // The same on the first layer, whose tile and parameters are fetched while the chunk before runs
  dram.add_error(slot_weight_addr(1) + longint'(program_layer(1, 0).tile_off), 32, 1, 0,
                 AxiRespSlverr, 1);
  stress_submit(make_desc(0, max_samples(0), 0), chunk);
  stress_submit(make_desc(1, max_samples(1), 0), victim, StatusOk, 1);
  stress_submit(make_desc(0, 200, 0), chunk);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "first-layer weight read error never hit");
  dram.add_error(slot_weight_addr(1) + longint'(program_layer(1, 0).param_off), 32, 1, 0,
                 AxiRespDecerr, 1);
  stress_submit(make_desc(0, max_samples(0), 0), chunk);
  stress_submit(make_desc(1, 400, 0), victim, StatusOk, 1);
  stress_submit(make_desc(0, 200, 0), chunk);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "first-layer parameter read error never hit");

  // Sample error on the last beat of a full chunk while a LOAD on slot 2 fails on its last beat
  if (!build_net(2, 0, seed + 2)) tb_fail("cannot build network kind 0 for slot 2");
  stress_slot_windows(2);
  dram.add_error(model_addr(2) + 64'(ModelImageBytes - BeatBytes), 32, 1, 0, AxiRespSlverr, 1);
  desc = make_desc(0, max_samples(0), 0);
  dram.add_error(desc.sample_addr + sample_span(32'(desc.samples)) - 64'(BeatBytes), 32, 1, 0,
                 AxiRespSlverr, 1);
  load_done = 0;
  fork
    begin
      host.start_load(2, model_addr(2));
      host.wait_load(2, result);
      load_done = 1;
    end
  join_none
  stress_submit(make_desc(1, 500, 0), chunk);
  stress_submit(desc, victim, StatusOk, 1);
  stress_submit(make_desc(1, 260, 0), chunk);
  stress_drain();
  while (!load_done) stress_wait(64);
  tb_check(result == LoadResultBus, $sformatf("LOAD with an error on its last beat ended %s",
                                              result.name()));
  host.slot_status(2, data);
  tb_check(data[1:0] == SlotLoading && !data[2], $sformatf(
           "slot 2 state %0d verified %0d after the failed LOAD", data[1:0], data[2]));
  host.expect_reg(RegEvents, 32'h8, 32'h8, "EVENTS.SLOT_DONE after the failed LOAD");
  host.expect_slot_cmd(SlotCmdErase, 2, CmdResultOk);
  tb_check(dram.errors_armed() == 0, "sample or load error never hit");

  // Result write error on the last move beat of one lane's chunk while the other lane runs
  dram.min_latency = 200;
  dram.max_latency = 700;
  dram.ax_log.delete();
  dram.log_enable = 1;
  set_shadow(32, 1);
  desc = make_desc(0, max_samples(0), 0);
  stress_submit(desc, victim);
  predicted = victim.predicted;
  dram.add_error(desc.result_addr + 64'(ResultMoveOffset) +
                 64'((32'(predicted.frames) + 255) / 256 - 1) * 32, 32, 0, 1, AxiRespSlverr, 1);
  victim.expect_bus = 1;
  stress_submit(make_desc(1, max_samples(1), 0), chunk);
  stress_submit(make_desc(0, 100, 0), chunk);
  stress_drain();
  tb_check(dram.errors_armed() == 0, "result write error never hit");
  tb_check(writes_after_error(desc.result_addr) == 0, $sformatf(
           "%0d result writes issued after the error response", writes_after_error(desc.result_addr)));
  dram.log_enable = 0;

  // Completion write error at the wrap index, twice, while both lanes run and the ring fills. The
  // failing entry belongs to an OK chunk, then a PARAM chunk, then a chunk that ended BUS.
  dram.min_latency = 20;
  dram.max_latency = 300;
  set_shadow(8, 1);
  fail_index = host.cq_size - 1;
  for (int unsigned variant = 0; variant < 3; variant++) begin
    int unsigned position = (fail_index + host.cq_size - host.cq_head) % host.cq_size;
    dram.add_error(host.cq_base + 64'(32 * fail_index), 32, 0, 1, AxiRespDecerr, 2);
    sleep_until = vif.cycle + 20000;
    for (int unsigned i = 0; i < 6; i++) begin
      desc = make_desc(i % 2, $urandom_range(max_samples(i % 2), 200), 0);
      if (i == position && variant == 1) desc.flags = 8'h04;
      stress_submit(desc, chunk);
      if (i == position && variant == 2) begin
        dram.add_error(desc.result_addr + 64'(ResultMoveOffset), 32, 0, 1, AxiRespSlverr, 1);
        chunk.expect_bus = 1;
      end
    end
    for (int attempt = 0; attempt < 2; attempt++) begin
      wait_halted();
      host.expect_reg(RegCqErrIndex, fail_index, 32'hFFFF, "CQ_ERR_INDEX");
      stress_check_refs("while halted");
      stress_read_events(events);
      tb_check(events[EvFatal] && vif.irq, $sformatf("EVENTS %h, irq_o %0d after the failed write",
                                                     events, vif.irq));

      // Halted: no fetch, no dispatch and no completion write, even with a new descriptor
      host.rd(RegSqHead, sq_head);
      writes = dram.cq_aw_count;
      if (attempt == 0) stress_submit(make_desc(0, 64, 0), chunk);
      stress_wait(4000);
      host.expect_reg(RegSqHead, sq_head, 32'hFFFF, "SQ_HEAD while halted");
      tb_check(dram.cq_aw_count == writes, $sformatf(
               "%0d completion writes while halted", dram.cq_aw_count - writes));

      // Only ENABLE going from 0 to 1 retries, and the ring cannot be resized under the halt.
      host.enable(1);
      stress_wait(500);
      host.expect_reg(RegStatus, 32'h2, 32'h3, "STATUS after ENABLE written 1 while set");
      tb_check(dram.cq_aw_count == writes, "completion retried without ENABLE going from 0 to 1");
      host.enable(0);
      host.wr(RegCqSize, host.cq_size, AxiRespSlverr);

      // The failed write took no ring entry.
      cpl_retries++;
      dram.cq_limit++;
      stress_clear_events(events);
      host.enable(1);
    end
    stress_drain();
  end
  tb_check(dram.errors_armed() == 0, "completion write errors not all hit");
  host.rd(RegStatus, data);
  tb_check(!data[1], "STATUS.HALTED after the retried completion");
  stress_read_events(events);
  stress_clear_events(events);
  stress_teardown();
  final_checks();
endtask
