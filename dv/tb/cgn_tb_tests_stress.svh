// =============================================================================
// cgn_tb_tests_stress.svh
// Soak and AXI stall tests
// =============================================================================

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
