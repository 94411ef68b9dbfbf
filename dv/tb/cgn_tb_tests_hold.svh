// =============================================================================
// cgn_tb_tests_hold.svh
// Clean point, context table, ring and descriptor rules
// =============================================================================

localparam longint unsigned HoldTop  = 64'h100_0000_0000;
localparam int unsigned     HoldSpan = 3000;

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// Ring placements that were refused, none of which may see a burst
typedef struct {
  longint unsigned lo;
  longint unsigned hi;
} hold_area_t;

hold_area_t hold_refused[$];

// STATUS.IDLE clear in every read over the span
task automatic hold_expect_busy(int unsigned span, string when);
  logic     [31:0] data;
  longint unsigned limit = vif.cycle + 64'(span);
  int unsigned     reads = 0;
  int unsigned     idle  = 0;
  while (vif.cycle < limit) begin
    host.rd(RegStatus, data);
    reads++;
    if (data[0]) idle++;
    host.wait_cycles(100);
  end
  tb_check(idle == 0, $sformatf("STATUS.IDLE set in %0d of %0d reads %s", idle, reads, when));
endtask

// Writes of every ring, each refused with SLVERR and no effect on any ring register
task automatic hold_ring_refused(string when);
  int unsigned            sq_other = (host.sq_size == 4) ? 5 : 4;
  int unsigned            cq_other = (host.cq_size == 4) ? 5 : 4;
  logic            [31:0] sq_lo    = host.sq_base[31:0] + 32'h4000;
  logic            [31:0] cq_hi    = 32'(host.cq_base[39:32]) ^ 32'h2;
  longint unsigned        sq_moved = {24'h0, host.sq_base[39:32], sq_lo};
  longint unsigned        cq_moved = {24'h0, cq_hi[7:0], host.cq_base[31:0]};
  hold_refused.push_back('{sq_moved, sq_moved + 64'(32 * host.sq_size)});
  hold_refused.push_back('{cq_moved, cq_moved + 64'(32 * host.cq_size)});

  host.wr(RegSqSize, sq_other, AxiRespSlverr);
  host.wr(RegSqBaseLo, sq_lo, AxiRespSlverr);
  host.wr(RegCqSize, cq_other, AxiRespSlverr);
  host.wr(RegCqBaseHi, cq_hi, AxiRespSlverr);

  host.expect_reg(RegSqSize, host.sq_size, 32'hFFFF, {"SQ_SIZE after a refused write ", when});
  host.expect_reg(RegSqBaseLo, host.sq_base[31:0], 32'hFFFF_FFE0, {"SQ_BASE_LO after a refused write ", when});
  host.expect_reg(RegSqTail, host.sq_tail, 32'hFFFF, {"SQ_TAIL after a refused SQ_SIZE write ", when});
  host.expect_reg(RegCqSize, host.cq_size, 32'hFFFF, {"CQ_SIZE after a refused write ", when});
  host.expect_reg(RegCqBaseHi, 32'(host.cq_base[39:32]), 32'hFF, {"CQ_BASE_HI after a refused write ", when});
  host.expect_reg(RegCqHead, host.cq_head, 32'hFFFF, {"CQ_HEAD after a refused CQ_SIZE write ", when});
endtask

// Entry at the host's CQ_HEAD written on the current pass
function bit hold_entry_written();
  bit [255:0] beat;
  cgn_cpl_t   cpl;
  cgn_dram_read_beat(host.cq_base + 64'(32 * host.cq_head), beat);
  cpl = beat;
  return cpl.flags[CplFlagPhase] == host.cq_phase;
endfunction

task automatic hold_wait_entry(longint unsigned timeout, string what);
  longint unsigned limit = vif.cycle + timeout;
  while (!hold_entry_written() && vif.cycle < limit) host.wait_cycles(16);
  tb_check(hold_entry_written(), $sformatf("no completion at ring index %0d %s", host.cq_head, what));
endtask

// The host can read an entry before its write response, so each phase waits for the responses
// before it holds one.
task automatic hold_settle();
  longint unsigned limit = vif.cycle + 20000;
  while (!dram.idle() && vif.cycle < limit) @(posedge vif.clk_i);
  tb_check(dram.idle(), "AXI transactions outstanding 20,000 cycles after the drain");
endtask

// The last completion raises COMPLETION a few cycles after its response at the port, so EVENTS is
// cleared only after a read of CQ_TAIL has shown that completion.
task automatic hold_wait_cq_tail(string when);
  logic            [31:0] tail;
  longint unsigned        limit = vif.cycle + 20000;
  do begin
    host.rd(RegCqTail, tail);
  end while (32'(tail[15:0]) != host.cq_head && vif.cycle < limit);
  tb_check(32'(tail[15:0]) == host.cq_head, $sformatf("CQ_TAIL %0d %s, expected %0d", tail[15:0], when,
                                                      host.cq_head));
endtask

// Bursts of any ID that reached a refused ring placement
function int unsigned hold_refused_bursts();
  int unsigned hits = 0;
  foreach (dram.ax_log[i]) begin
    longint unsigned first = dram.ax_log[i].addr;
    longint unsigned last  = first + 64'd32 * (64'(dram.ax_log[i].len) + 64'd1);
    foreach (hold_refused[r]) begin
      if (first < hold_refused[r].hi && last > hold_refused[r].lo) hits++;
    end
  end
  return hits;
endfunction

// -----------------------------------------------------------------------------
// idle_held
// -----------------------------------------------------------------------------
task automatic test_idle_held();
  cgn_tb_chunk      chunk;
  cgn_tb_chunk      second;
  cgn_load_result_e result;
  logic      [31:0] data;
  logic      [31:0] head;
  longint unsigned  limit;
  int unsigned      count;

  start(8, 8);
  bring_up(0, 0, seed);
  submit_simple(make_desc(0, $urandom_range(300, 40), 0));
  drain();
  hold_settle();
  hold_refused.delete();
  dram.ax_log.delete();
  dram.log_enable = 1;

  // Descriptor read outstanding
  host.rd(RegSqHead, head);
  dram.r_hold_until[AxiIdDesc] = '1;
  submit(make_desc(0, $urandom_range(300, 40), 0), chunk);
  limit = vif.cycle + 20000;
  while (dram.rd_q[AxiIdDesc].size() == 0 && vif.cycle < limit) @(posedge vif.clk_i);
  tb_check(dram.rd_q[AxiIdDesc].size() > 0, "no descriptor read taken after the doorbell");
  host.enable(0);
  hold_expect_busy(HoldSpan, "with a descriptor read outstanding");
  hold_ring_refused("with a descriptor read outstanding");
  dram.r_hold_until[AxiIdDesc] = 0;
  limit = vif.cycle + 20000;
  while (dram.rd_q[AxiIdDesc].size() > 0 && vif.cycle < limit) @(posedge vif.clk_i);
  host.wait_cycles(2000);
  host.expect_reg(RegSqHead, head, 32'hFFFF, "SQ_HEAD after a descriptor read returned with ENABLE clear");
  wait_idle();
  host.enable(1);
  drain();
  hold_settle();

  // Completion write response outstanding
  hold_wait_cq_tail("before EVENTS is cleared");
  host.wr(RegEvents, 32'h3F);
  dram.b_hold_until[AxiIdCpl] = '1;
  submit(make_desc(0, $urandom_range(300, 40), 0), chunk);
  limit = vif.cycle + 400000;
  while (dram.b_q[AxiIdCpl].size() == 0 && vif.cycle < limit) @(posedge vif.clk_i);
  tb_check(dram.b_q[AxiIdCpl].size() > 0 && dram.b_q[AxiIdCpl][0].addr == host.cq_base + 64'(32 * host.cq_head),
           "completion write at CQ_HEAD not received while its response is held");
  host.enable(0);
  host.wait_cycles(200);
  hold_expect_busy(HoldSpan, "with a completion write response outstanding");
  host.expect_reg(RegCqTail, host.cq_head, 32'hFFFF, "CQ_TAIL with the completion write response held");
  host.expect_reg(RegEvents, 0, 32'h1, "EVENTS.COMPLETION with the completion write response held");
  hold_ring_refused("with a completion write response outstanding");
  dram.b_hold_until[AxiIdCpl] = 0;
  limit = vif.cycle + 20000;
  while (dram.b_q[AxiIdCpl].size() > 0 && vif.cycle < limit) @(posedge vif.clk_i);
  host.wait_cycles(200);
  host.expect_reg(RegCqTail, (host.cq_head + 1) % host.cq_size, 32'hFFFF,
                  "CQ_TAIL after the completion write response");
  host.expect_reg(RegEvents, 32'h1, 32'h1, "EVENTS.COMPLETION after the completion write response");
  wait_idle();
  poll(count);
  tb_check(count == 1, $sformatf("%0d completions read after the held response, expected 1", count));

  // Completions waiting for room in a ring of two entries
  host.wr(RegEvents, 32'h3F);
  host.setup_rings(SqBase, 8, CqBase, 2);
  host.enable(1);
  submit(make_desc(0, $urandom_range(300, 40), 0), chunk);
  submit(make_desc(0, $urandom_range(300, 40), 4), second);
  submit_simple(make_desc(0, 0, 0));
  hold_wait_entry(400000, "for the first chunk");
  host.wait_sq_drained();
  limit = vif.cycle + 400000;
  while (vif.cycle < limit) begin
    int unsigned beats = 0;
    foreach (dram.ax_log[i]) begin
      if (dram.ax_log[i].write && dram.ax_log[i].addr >= second.desc.result_addr &&
          dram.ax_log[i].addr < second.desc.result_addr + 64'(ResultAreaBytes)) begin
        beats++;
      end
    end
    if (beats > 0 && dram.wr_outstanding == 0) break;
    host.wait_cycles(64);
  end
  host.wait_cycles(2000);
  host.enable(0);
  hold_expect_busy(HoldSpan, "with an OK and a PARAM completion waiting for ring room");
  host.expect_reg(RegCqTail, 1, 32'hFFFF, "CQ_TAIL with the completion ring full");
  hold_ring_refused("with an OK and a PARAM completion waiting for ring room");
  poll(count);
  tb_check(count == 1, $sformatf("%0d completions read from a ring of two entries, expected 1", count));
  hold_wait_entry(20000, "for the second chunk once the ring had room");
  hold_expect_busy(HoldSpan, "with a PARAM completion waiting for ring room");
  hold_ring_refused("with a PARAM completion waiting for ring room");
  drain();
  wait_idle();
  hold_settle();

  // Reads of an aborted LOAD outstanding
  if (!build_net(1, 0, seed + 1)) begin
    tb_fail("cannot build network kind 0 for slot 1");
    return;
  end
  dram.r_hold_until[AxiIdLoad] = '1;
  host.start_load(1, model_addr(1));
  limit = vif.cycle + 20000;
  while (dram.rd_q[AxiIdLoad].size() == 0 && vif.cycle < limit) @(posedge vif.clk_i);
  tb_check(dram.rd_q[AxiIdLoad].size() > 0, "no model load read taken after the LOAD");
  host.wait_cycles(200);
  host.expect_slot_cmd(SlotCmdErase, 1, CmdResultOk);
  host.slot_status(1, data);
  tb_check(data[1:0] == SlotEmpty && data[6:4] == LoadResultRunning, $sformatf(
           "slot 1 state %0d load result %0d after the ERASE of a held LOAD, expected EMPTY and running",
           data[1:0], data[6:4]));
  hold_expect_busy(HoldSpan, "with the reads of an aborted LOAD outstanding");
  hold_ring_refused("with the reads of an aborted LOAD outstanding");
  dram.r_hold_until[AxiIdLoad] = 0;
  host.wait_load(1, result);
  tb_check(result == LoadResultAborted, $sformatf("aborted LOAD ended %s", result.name()));
  wait_idle();

  // Rings moved at the clean point
  host.setup_rings(SqBase + 64'h8000, 4, CqBase + 64'h8000, 4);
  host.enable(1);
  for (int i = 0; i < 5; i++) submit_simple(make_desc(0, $urandom_range(300, 1), i % 5));
  drain();
  tb_check(hold_refused_bursts() == 0, $sformatf("%0d bursts reached a refused ring placement",
                                                 hold_refused_bursts()));
  tb_check(dram.protocol_errors == 0, $sformatf("%0d AXI rule violations", dram.protocol_errors));
  dram.log_enable = 0;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// refs_full
// -----------------------------------------------------------------------------
// Every context holds a reference on slot 0 while the first completion's response is held.
// The responses are then released one at a time.
task automatic test_refs_full();
  cgn_tb_chunk     chunks[$];
  cgn_tb_chunk     chunk;
  logic     [31:0] data;
  logic     [31:0] head;
  longint unsigned limit;
  longint unsigned answered;
  int unsigned     depth = cfg.RobDepth;

  start(32, 32);
  bring_up(0, 0, seed);
  hold_settle();
  host.wr(RegEvents, 32'h3F);
  dram.b_hold_until[AxiIdCpl] = '1;
  for (int unsigned i = 0; i < depth + 2; i++) begin
    submit(make_desc(0, $urandom_range(64, 16), i % 5), chunk);
    chunks.push_back(chunk);
  end

  // The context table fills and fetch stops
  limit = vif.cycle + 2000000;
  do begin
    host.wait_cycles(500);
    host.rd(RegSqHead, head);
  end while (32'(head[15:0]) < depth && vif.cycle < limit);
  host.wait_cycles(20000);
  host.rd(RegSqHead, head);
  tb_check(32'(head[15:0]) == depth, $sformatf(
           "SQ_HEAD %0d with the first completion response held and %0d contexts, expected %0d",
           head[15:0], depth, depth));
  tb_check(dram.b_q[AxiIdCpl].size() == 1, $sformatf("%0d completion writes waiting for a response, expected 1",
                                                    dram.b_q[AxiIdCpl].size()));
  host.slot_status(0, data);
  tb_check(data[1:0] == SlotValid && 32'(data[12:8]) == depth, $sformatf(
           "slot 0 state %0d with %0d references, expected VALID with %0d", data[1:0], data[12:8], depth));
  host.expect_reg(RegCqTail, 0, 32'hFFFF, "CQ_TAIL with the first completion response held");

  // RETIRE with every context holding a reference, so the chunks not yet dispatched get SLOT
  host.expect_slot_cmd(SlotCmdRetire, 0, CmdResultOk);
  sb.slot_state[0] = SlotRetiring;
  for (int unsigned i = 32'(head[15:0]); i < chunks.size(); i++) begin
    chunks[i].expect_status = StatusSlot;
    sb.mark_result_area(chunks[i].desc.result_addr);
  end

  // One completion response at a time
  for (int unsigned k = 1; k <= depth; k++) begin
    answered = dram.cq_b_ok;
    dram.b_hold_until[AxiIdCpl] = 0;
    limit = vif.cycle + 200000;
    while (dram.cq_b_ok == answered && vif.cycle < limit) @(posedge vif.clk_i);
    dram.b_hold_until[AxiIdCpl] = '1;
    tb_check(dram.cq_b_ok == answered + 1, $sformatf("completion %0d not answered after its release", k));
    host.wait_cycles(300);
    host.slot_status(0, data);
    if (k < depth) begin
      tb_check(data[1:0] == SlotRetiring && 32'(data[12:8]) == depth - k, $sformatf(
               "slot 0 state %0d with %0d references after %0d completions, expected RETIRING with %0d",
               data[1:0], data[12:8], k, depth - k));
      host.expect_reg(RegEvents, 0, 32'(1) << EvSlotEmpty, $sformatf(
                      "EVENTS.SLOT_EMPTY with %0d references left", depth - k));
    end else begin
      tb_check(data[1:0] == SlotEmpty && data[12:8] == 0, $sformatf(
               "slot 0 state %0d with %0d references after every completion, expected EMPTY with 0",
               data[1:0], data[12:8]));
      host.expect_reg(RegEvents, 32'(1) << EvSlotEmpty, 32'(1) << EvSlotEmpty,
                      "EVENTS.SLOT_EMPTY after the last reference");
    end
    host.expect_reg(RegCqTail, k, 32'hFFFF, $sformatf("CQ_TAIL after %0d completion responses", k));
  end
  dram.b_hold_until[AxiIdCpl] = 0;
  drain();
  sb.slot_state[0] = SlotEmpty;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// desc_bounds
// -----------------------------------------------------------------------------
// Descriptor with its own sample area, whose samples are written only below 2^40
function cgn_desc_t hold_desc(int unsigned samples, longint unsigned sample_addr, int pattern = 0);
  cgn_desc_t desc = make_desc(0, 0, pattern);
  desc.samples     = 16'(samples);
  desc.sample_addr = sample_addr;
  if (samples > 0 && sample_addr[4:0] == 0 && sample_addr + 64'(2 * samples) <= HoldTop) begin
    cgn_samples_build(seed * 7919 + chunk_id, pattern, samples, sample_addr);
  end
  return desc;
endfunction

task automatic test_desc_bounds();
  cgn_desc_t   descs[$];
  cgn_desc_t   desc;
  cgn_tb_chunk chunk;
  int unsigned ok = 0;
  start(16, 16);
  bring_up(0, 0, seed);
  bring_up(2, 0, seed + 2);
  host.expect_slot_cmd(SlotCmdRetire, 2, CmdResultOk);
  sb.slot_state[2] = SlotRetiring;

  // Sample areas whose last beat is part used, ending at, below and past 2^40
  descs.push_back(hold_desc(96, HoldTop - 192));
  descs.push_back(hold_desc(97, HoldTop - 192));
  descs.push_back(hold_desc(97, HoldTop - 224, 4));
  descs.push_back(hold_desc(111, HoldTop - 224));
  descs.push_back(hold_desc(112, HoldTop - 224, 3));
  descs.push_back(hold_desc(113, HoldTop - 224));
  descs.push_back(hold_desc(1, HoldTop - 32));
  descs.push_back(hold_desc(16, HoldTop - 32, 4));
  descs.push_back(hold_desc(17, HoldTop - 32));
  descs.push_back(hold_desc(max_samples(0), HoldTop - 64'(2 * max_samples(0))));
  descs.push_back(hold_desc(max_samples(0), HoldTop - 64'(2 * max_samples(0)) + 32));

  // Areas ending together at 2^40, result addresses off the grid and at 2^40
  desc = hold_desc(48, HoldTop - 96);
  desc.result_addr = HoldTop - 64'(ResultAreaBytes);
  descs.push_back(desc);
  desc = hold_desc(48, SampleBase + 64'h40_0000);
  desc.result_addr = HoldTop - 64'(ResultAreaBytes) + 2;
  descs.push_back(desc);
  desc = hold_desc(48, SampleBase + 64'h40_0000);
  desc.result_addr = HoldTop;
  descs.push_back(desc);

  // Address bits 39, 40, 41 and 63
  descs.push_back(hold_desc(80, 64'h80_0000_0000 + 64'h1000, 4));
  desc = hold_desc(80, SampleBase + 64'h41_0000);
  desc.result_addr = 64'h80_0000_0000 + 64'h2_0000;
  descs.push_back(desc);
  desc = hold_desc(80, SampleBase + 64'h42_0000);
  desc.sample_addr[63] = 1'b1;
  descs.push_back(desc);
  desc = hold_desc(80, SampleBase + 64'h43_0000);
  desc.result_addr[41] = 1'b1;
  descs.push_back(desc);
  desc = hold_desc(80, SampleBase + 64'h44_0000);
  desc.sample_addr[40] = 1'b1;
  desc.result_addr[40] = 1'b1;
  descs.push_back(desc);

  // Alignment off by one byte and by half a beat
  descs.push_back(hold_desc(80, SampleBase + 64'h45_0010));
  desc = hold_desc(80, SampleBase + 64'h46_0000);
  desc.result_addr += 1;
  descs.push_back(desc);

  // Every byte of the reserved field and the top bit of the flags
  for (int b = 0; b < 8; b++) begin
    desc = hold_desc(60, SampleBase + 64'h47_0000 + 64'(b) * 64'h1000);
    desc.reserved = 64'h80 << (8 * b);
    descs.push_back(desc);
  end
  desc = hold_desc(60, SampleBase + 64'h48_0000);
  desc.flags = 8'h80;
  descs.push_back(desc);

  // First failing check decides
  desc = hold_desc(97, HoldTop - 192);
  desc.slot = 8'd2;
  descs.push_back(desc);
  desc = hold_desc(60, SampleBase + 64'h49_0000);
  desc.slot  = 8'd200;
  desc.flags = 8'h04;
  descs.push_back(desc);
  desc = hold_desc(cfg.MaxSamples + 1, SampleBase + 64'h4A_0000);
  desc.slot = 8'd3;
  descs.push_back(desc);
  desc = hold_desc(max_samples(0) + 1, SampleBase + 64'h4B_0000);
  desc.slot = 8'd2;
  descs.push_back(desc);
  descs.push_back(hold_desc(60, SampleBase + 64'h4C_0000, 4));

  foreach (descs[i]) if (sb.predict_status(descs[i]) == StatusOk) ok++;
  tb_info($sformatf("%0d descriptors, %0d predicted OK", descs.size(), ok));
  stream(descs);
  tb_check(dram.protocol_errors == 0, $sformatf("%0d AXI rule violations", dram.protocol_errors));
  final_checks();
endtask

// -----------------------------------------------------------------------------
// ring_fit
// -----------------------------------------------------------------------------
task automatic hold_fit_expect(int unsigned base_lo, int unsigned base_hi, int unsigned size, logic [31:0] lo,
                               logic [31:0] hi, int unsigned entries, string when);
  host.expect_reg(base_lo, lo, 32'hFFFF_FFE0, {"BASE_LO ", when});
  host.expect_reg(base_hi, hi, 32'hFF, {"BASE_HI ", when});
  host.expect_reg(size, entries, 32'hFFFF, {"SIZE ", when});
endtask

// Each write is checked against the other two registers of its ring as they are.
task automatic hold_ring_fit(int unsigned base_lo, int unsigned base_hi, int unsigned size, string name);
  // Four entries ending at 2^40, then one beat lower
  host.wr(base_lo, 0);
  host.wr(size, 4);
  host.wr(base_hi, 32'hFF);
  host.wr(base_lo, 32'hFFFF_FF80);
  host.wr(base_hi, 32'hFE);
  host.wr(base_lo, 32'hFFFF_FFA0);
  host.wr(base_hi, 32'hFF, AxiRespSlverr);
  hold_fit_expect(base_lo, base_hi, size, 32'hFFFF_FFA0, 32'hFE, 4, {name, " after BASE_HI one beat past 2^40"});

  // Resized below 2^40, then moved up and grown past it
  host.wr(size, 3);
  host.wr(base_hi, 32'hFF);
  host.wr(size, 4, AxiRespSlverr);
  host.wr(size, 32768, AxiRespSlverr);
  hold_fit_expect(base_lo, base_hi, size, 32'hFFFF_FFA0, 32'hFF, 3, {name, " after SIZE past 2^40"});

  // Largest ring ending at 2^40
  host.wr(base_lo, 0);
  host.wr(size, 32768);
  host.wr(base_lo, 32'hFFF0_0000);
  host.wr(base_lo, 32'hFFF0_0020, AxiRespSlverr);
  hold_fit_expect(base_lo, base_hi, size, 32'hFFF0_0000, 32'hFF, 32768, {name, " after BASE_LO past 2^40"});
  host.wr(base_hi, 32'hFE);
  host.wr(base_lo, 32'hFFF0_0020);
  host.wr(base_hi, 32'hFF, AxiRespSlverr);
  hold_fit_expect(base_lo, base_hi, size, 32'hFFF0_0020, 32'hFE, 32768, {name, " after BASE_HI of a full-size ring"});
endtask

task automatic test_ring_fit();
  start(8, 8);
  bring_up(0, 0, seed);
  submit_simple(make_desc(0, $urandom_range(300, 40), 0));
  drain();
  host.enable(0);
  wait_idle();
  hold_ring_fit(RegSqBaseLo, RegSqBaseHi, RegSqSize, "SQ");
  hold_ring_fit(RegCqBaseLo, RegCqBaseHi, RegCqSize, "CQ");

  // Both rings of three entries ending at 2^40
  host.setup_rings(HoldTop - 64'd96, 3, HoldTop - 64'd192, 3);
  host.enable(1);
  for (int i = 0; i < 7; i++) submit_simple(make_desc(0, $urandom_range(300, 1), i % 5));
  drain();
  host.enable(0);
  wait_idle();
  host.setup_rings(SqBase, 8, CqBase, 8);
  host.enable(1);
  for (int i = 0; i < 3; i++) submit_simple(make_desc(0, $urandom_range(300, 1), i % 5));
  drain();
  tb_check(dram.protocol_errors == 0, $sformatf("%0d AXI rule violations", dram.protocol_errors));
  final_checks();
endtask

// -----------------------------------------------------------------------------
// cq_phase
// -----------------------------------------------------------------------------
// Stale entries carry the phase that the coming pass must not be mistaken for.
function void hold_fill_ring(longint unsigned base, int unsigned entries, int unsigned head, bit phase);
  cgn_cpl_t cpl = '0;
  for (int unsigned i = 0; i < entries; i++) begin
    cpl.tag                 = 32'hDEAD_0000 + i;
    cpl.flags[CplFlagPhase] = (i >= head) ? !phase : phase;
    cgn_dram_write_beat(base + 64'(32 * i), cpl, '1);
  end
endfunction

task automatic hold_run(int unsigned chunks);
  for (int unsigned i = 0; i < chunks; i++) submit_simple(make_desc(0, $urandom_range(200, 1), int'(i % 5)));
  drain();
endtask

task automatic hold_cq_size(int unsigned entries);
  host.enable(0);
  wait_idle();
  hold_fill_ring(host.cq_base, entries, 0, 1);
  host.wr(RegCqSize, entries);
  host.expect_reg(RegCqTail, 0, 32'hFFFF, $sformatf("CQ_TAIL after CQ_SIZE %0d", entries));
  host.expect_reg(RegCqHead, 0, 32'hFFFF, $sformatf("CQ_HEAD after CQ_SIZE %0d", entries));
  host.cq_size  = entries;
  host.cq_head  = 0;
  host.cq_phase = 1;
  host.enable(1);
endtask

task automatic test_cq_phase();
  longint unsigned new_cq = CqBase + 64'h1_0000;
  start(8, 2);
  bring_up(0, 0, seed);

  // Three completions on two entries leave the block on phase 0
  hold_run(3);
  tb_check(host.cq_head == 1 && host.cq_phase == 0, $sformatf(
           "host at index %0d phase %0d after three completions on two entries", host.cq_head, host.cq_phase));

  // CQ_SIZE rewritten with its own value, then with a new one, each on phase 0
  hold_cq_size(2);
  hold_run(3);
  hold_cq_size(5);
  hold_run(7);
  tb_check(host.cq_head == 2 && host.cq_phase == 0, $sformatf(
           "host at index %0d phase %0d after seven completions on five entries", host.cq_head, host.cq_phase));

  // CQ_BASE moved on phase 0 keeps the index and the phase
  host.enable(0);
  wait_idle();
  hold_fill_ring(new_cq, host.cq_size, host.cq_head, host.cq_phase);
  host.wr(RegCqBaseLo, new_cq[31:0]);
  host.wr(RegCqBaseHi, 32'(new_cq[39:32]));
  host.expect_reg(RegCqTail, host.cq_head, 32'hFFFF, "CQ_TAIL after a CQ_BASE move on phase 0");
  host.cq_base = new_cq;
  host.enable(1);
  hold_run(6);
  tb_check(host.cq_head == 3 && host.cq_phase == 1, $sformatf(
           "host at index %0d phase %0d after six completions on the moved ring", host.cq_head, host.cq_phase));
  final_checks();
endtask

// -----------------------------------------------------------------------------
// fetch_stop
// -----------------------------------------------------------------------------
// Doorbells rung with ENABLE clear at a clean point start no descriptor read.
task automatic hold_disabled_doorbells(int unsigned chunks, int unsigned span, string when);
  logic     [31:0] head;
  longint unsigned since;
  host.enable(0);
  wait_idle();
  hold_settle();
  host.rd(RegSqHead, head);
  since = vif.cycle;
  for (int unsigned i = 0; i < chunks; i++) submit_simple(make_desc(0, $urandom_range(300, 1), int'(i % 5)));
  host.wait_cycles(span);
  tb_check(spec_bursts(AxiIdDesc, 0, since) == 0, $sformatf("%0d descriptor reads with ENABLE clear %s",
                                                           spec_bursts(AxiIdDesc, 0, since), when));
  host.expect_reg(RegSqHead, head, 32'hFFFF, {"SQ_HEAD with ENABLE clear ", when});
  host.expect_reg(RegStatus, 32'h1, 32'h3, {"STATUS with ENABLE clear and entries posted ", when});
  host.enable(1);
  drain();
endtask

task automatic test_fetch_stop();
  start(8, 8);
  bring_up(0, 0, seed);
  dram.ax_log.delete();
  dram.log_enable = 1;
  submit_simple(make_desc(0, $urandom_range(300, 1), 0));
  drain();

  // One doorbell, a ring filled across its end, then a long wait
  hold_disabled_doorbells(1, 5000, "after one doorbell");
  hold_disabled_doorbells(host.sq_size - 1, 5000, "with the ring full across its end");
  hold_disabled_doorbells(3, 20000, "over 20,000 cycles");
  dram.log_enable = 0;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// halt_desc
// -----------------------------------------------------------------------------
// A descriptor read waiting at AR when a completion write fails returns an error on its first
// entry. The DESC completion of that entry must wait for the end of the halt and take its place.
task automatic hold_halt_desc(logic [1:0] resp);
  cgn_tb_chunk     first;
  cgn_tb_chunk     failing;
  cgn_tb_chunk     behind;
  cgn_tb_chunk     chunk;
  cgn_desc_t       desc;
  int unsigned     fail_index;
  int unsigned     held_entry;
  longint unsigned limit;
  longint unsigned logged;
  longint unsigned released;
  bit              waiting;
  string           what = (resp == AxiRespSlverr) ? "SLVERR" : "DECERR";

  hold_settle();
  fail_index = host.cq_head;
  dram.add_error(host.cq_base + 64'(32 * fail_index), 32, 0, 1, AxiRespDecerr, 1);
  dram.ax_log.delete();
  dram.log_enable = 1;
  logged = vif.cycle;

  // First chunk runs up to its result writes, whose responses are held
  dram.b_hold_until[AxiIdResult0] = '1;
  dram.b_hold_until[AxiIdResult1] = '1;
  submit(make_desc(0, 400, 0), first);
  limit = vif.cycle + 2000000;
  while (spec_bursts(AxiIdResult0, 1, logged) + spec_bursts(AxiIdResult1, 1, logged) == 0 &&
         vif.cycle < limit) begin
    host.wait_cycles(16);
  end
  tb_check(vif.cycle < limit, {what, ": first chunk issued no result write"});

  // Two entries behind one doorbell with AR held low, the first of them failing
  dram.stall_left[cgn_tb_dram::StallAr] = 50_000_000;
  held_entry = host.sq_tail;
  desc       = make_desc(0, 150, 0);
  failing    = sb.add(desc, beam, mad_floor, vif.cycle);
  audit_force(failing, StatusDesc);
  cgn_dram_write_beat(host.sq_base + 64'(32 * host.sq_tail), desc, '1);
  host.sq_tail = (host.sq_tail + 1) % host.sq_size;
  desc   = make_desc(0, 180, 4);
  behind = sb.add(desc, beam, mad_floor, vif.cycle);
  cgn_dram_write_beat(host.sq_base + 64'(32 * host.sq_tail), desc, '1);
  host.sq_tail = (host.sq_tail + 1) % host.sq_size;
  dram.add_error(host.sq_base + 64'(32 * held_entry), 32, 1, 0, resp, 1);
  host.wr(RegSqTail, host.sq_tail);
  waiting = 0;
  limit   = vif.cycle + 4000;
  while (!waiting && vif.cycle < limit) begin
    @(posedge vif.clk_i);
    waiting = dram.ar_held && dram.ar_prev.id == axi_id_t'(AxiIdDesc) &&
              longint'(dram.ar_prev.addr) == host.sq_base + 64'(32 * held_entry);
  end
  tb_check(waiting, {what, ": no descriptor read waiting at AR for the failing entry"});

  // Completion write fails while the read waits
  dram.b_hold_until[AxiIdResult0] = 0;
  dram.b_hold_until[AxiIdResult1] = 0;
  spec_wait_status(1, 1, 400000, {what, ": after the failed completion write"});
  host.expect_reg(RegCqErrIndex, fail_index, 32'hFFFF, {what, ": CQ_ERR_INDEX at the halt"});

  // The waiting read is issued and fails, and nothing more is written while halted
  dram.stall_left[cgn_tb_dram::StallAr] = 0;
  released = vif.cycle;
  host.wait_cycles(8000);
  tb_check(dram.errors_armed() == 0, {what, ": the failing descriptor read was not issued during the halt"});
  tb_check(spec_bursts(AxiIdCpl, 1, logged) == 1, $sformatf(
           "%s: %0d completion writes up to 8,000 cycles after the held read was released, expected the failed one only",
           what, spec_bursts(AxiIdCpl, 1, logged)));
  tb_check(audit_sample_reads(behind.desc) == 0, {what, ": entry behind the failing one dispatched while halted"});
  host.expect_reg(RegSqHead, held_entry, 32'hFFFF, {what, ": SQ_HEAD while halted"});
  host.expect_reg(RegStatus, 32'h2, 32'h3, {what, ": STATUS.HALTED without IDLE after the failed read"});

  // The halt ends, the failed completion is written again, then DESC and the chunk behind it
  host.enable(0);
  host.enable(1);
  drain();
  tb_check(audit_sample_reads(behind.desc) > 0, {what, ": entry behind the failing one never dispatched"});
  tb_check(audit_sample_reads(failing.desc) == 0, {what, ": samples read for the failing entry"});
  submit(make_desc(0, 90, 2), chunk);
  drain();
  dram.log_enable = 0;
  dram.clear_errors();
endtask

task automatic test_halt_desc();
  start(16, 16);
  bring_up(0, 0, seed);
  for (int i = 0; i < 2; i++) submit_simple(make_desc(0, $urandom_range(300, 50), 0));
  drain();
  hold_halt_desc(AxiRespSlverr);
  hold_halt_desc(AxiRespDecerr);
  final_checks();
endtask
