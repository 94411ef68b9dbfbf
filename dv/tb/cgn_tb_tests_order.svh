// =============================================================================
// cgn_tb_tests_order.svh
// Completion order and COMMIT beside a dispatch
// =============================================================================

typedef struct {
  int offset;
  bit used_new;
} race_trial_t;

// A completion counts as due this many cycles after the last response of its chunk.
localparam longint unsigned OrderDue  = 3000;
localparam longint unsigned OrderHold = 64'd50_000_000;

// Values active before and after the COMMIT of commit_race
localparam int unsigned RaceOldBeam  = 8;
localparam int unsigned RaceOldFloor = 1;
localparam int unsigned RaceNewBeam  = 1;
localparam int unsigned RaceSamples  = 120;

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// Response cycle of a write burst, 0 while it has none
function longint unsigned order_b_cycle(cgn_tb_dram::ax_rec_t write);
  foreach (dram.b_log[i]) begin
    if (dram.b_log[i].id == write.id && dram.b_log[i].addr == write.addr && dram.b_log[i].cycle > write.cycle) begin
      return dram.b_log[i].cycle;
    end
  end
  return 0;
endfunction

// Result write bursts of a chunk since a cycle, their beats and the last response
function void order_result_span(cgn_desc_t desc, longint unsigned since, output int unsigned bursts,
                                output int unsigned beats, output longint unsigned last_b,
                                output bit answered);
  longint unsigned lo = longint'(desc.result_addr);
  bursts   = 0;
  beats    = 0;
  last_b   = 0;
  answered = 1;
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write && dram.ax_log[i].cycle >= since &&
        dram.ax_log[i].id inside {AxiIdResult0, AxiIdResult1} && dram.ax_log[i].addr >= lo &&
        dram.ax_log[i].addr < lo + 64'(ResultAreaBytes)) begin
      longint unsigned b = order_b_cycle(dram.ax_log[i]);
      bursts++;
      beats += dram.ax_log[i].len + 1;
      if (b == 0) answered = 0;
      if (b > last_b) last_b = b;
    end
  end
endfunction

// Beats of bases, qualities and moves that an OK chunk writes
function int unsigned order_result_beats(cgn_cpl_t cpl);
  return 2 * ((32'(cpl.bases) + 31) / 32) + (32'(cpl.frames) + 255) / 256;
endfunction

// Completion writes since a cycle, for chunks posted in ring order from first_index. Each must go
// to the next ring index and raise AWVALID only after the response of the completion before it
// and of every result write of its chunk. overtakes counts chunks whose results were all answered
// before those of a chunk ahead of them in the ring.
task automatic order_check(cgn_tb_chunk chunks[$], int unsigned first_index, longint unsigned since,
                           string round, output int unsigned overtakes);
  cgn_tb_dram::ax_rec_t cpls    [$];
  longint unsigned      done_at [$];
  longint unsigned      prev_b = 0;

  overtakes = 0;
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write && dram.ax_log[i].id == axi_id_t'(AxiIdCpl) && dram.ax_log[i].cycle >= since) begin
      cpls.push_back(dram.ax_log[i]);
    end
  end
  tb_check(cpls.size() == chunks.size(), $sformatf("%s: %0d completion writes for %0d chunks", round,
                                                   cpls.size(), chunks.size()));

  foreach (chunks[k]) begin
    int unsigned     bursts;
    int unsigned     beats;
    longint unsigned last_b;
    bit              answered;
    int unsigned     index = (first_index + 32'(k)) % host.cq_size;
    longint unsigned expected = host.cq_base + 64'(32 * index);
    bit              writes_results = chunks[k].expect_status == StatusOk && !chunks[k].expect_bus;
    order_result_span(chunks[k].desc, since, bursts, beats, last_b, answered);
    done_at.push_back((writes_results && answered) ? last_b : 0);
    if (k >= cpls.size()) continue;

    tb_check(cpls[k].addr == expected, $sformatf(
             "%s: completion %0d (tag %h) written at %h, expected ring index %0d at %h", round, k,
             chunks[k].desc.tag, cpls[k].addr, index, expected));
    if (k > 0) begin
      tb_check(prev_b != 0 && cpls[k].valid_cycle > prev_b, $sformatf(
               "%s: completion %0d raised at cycle %0d, before the response of the one before at cycle %0d",
               round, k, cpls[k].valid_cycle, prev_b));
    end
    if (writes_results) begin
      tb_check(bursts > 0 && answered && cpls[k].valid_cycle > last_b, $sformatf(
               "%s: completion %0d (tag %h) raised at cycle %0d with %0d result bursts, last response at %0d%s",
               round, k, chunks[k].desc.tag, cpls[k].valid_cycle, bursts, last_b,
               answered ? "" : ", some unanswered"));
    end else if (bursts > 0) begin
      tb_check(answered && cpls[k].valid_cycle > last_b, $sformatf(
               "%s: completion %0d (tag %h) raised at cycle %0d before its %0d result bursts were answered",
               round, k, chunks[k].desc.tag, cpls[k].valid_cycle, bursts));
    end
    prev_b = order_b_cycle(cpls[k]);
  end

  for (int j = 1; j < chunks.size(); j++) begin
    for (int i = 0; i < j; i++) begin
      if (done_at[j] != 0 && done_at[i] > done_at[j]) begin
        overtakes++;
        break;
      end
    end
  end
  tb_info($sformatf("%s: %0d completions in ring order, %0d chunks finished ahead of an earlier one", round,
                    cpls.size(), overtakes));
endtask

// -----------------------------------------------------------------------------
// cpl_order
// -----------------------------------------------------------------------------
task automatic test_cpl_order();
  cgn_tb_chunk     chunks   [$];
  cgn_tb_chunk     chunk;
  cgn_desc_t       desc;
  longint unsigned since;
  longint unsigned limit;
  int unsigned     first_index;
  int unsigned     overtakes[3];
  int unsigned     bursts;
  int unsigned     beats;
  int unsigned     ready_behind;
  longint unsigned last_b;
  bit              answered;

  edge_watchdog(8000000, "cpl_order");
  start(16, 16);
  bring_up(0, 0, seed);
  dram.ax_log.delete();
  dram.b_log.delete();
  dram.log_enable   = 1;
  dram.b_log_enable = 1;

  // Long chunk ahead of short and failing ones
  since       = vif.cycle;
  first_index = host.cq_head;
  submit(make_desc(0, max_samples(0), 0), chunk);
  chunks.push_back(chunk);
  submit(make_desc(0, 40, 0), chunk);
  chunks.push_back(chunk);
  submit(make_desc(0, 0, 0), chunk);
  chunks.push_back(chunk);
  submit(make_desc(2, 100, 0), chunk);
  chunks.push_back(chunk);
  submit(make_desc(0, 60, 4), chunk);
  chunks.push_back(chunk);
  dram.add_error(host.sq_base + 64'(32 * host.sq_tail), 32, 1, 0, AxiRespSlverr, 1);
  audit_submit(make_desc(0, 80, 0), chunk, StatusDesc);
  chunks.push_back(chunk);
  submit(make_desc(0, 30, 0), chunk);
  chunks.push_back(chunk);
  drain();
  order_check(chunks, first_index, since, "long chunk first", overtakes[0]);
  tb_check(overtakes[0] > 0, "no chunk finished its result writes ahead of the long chunk");

  // A completion whose response is held keeps the next one back
  chunks.delete();
  limit = vif.cycle + 100000;
  while (dram.wr_outstanding > 0 && vif.cycle < limit) host.wait_cycles(16);
  since       = vif.cycle;
  first_index = host.cq_head;
  dram.b_hold_until[AxiIdCpl] = vif.cycle + OrderHold;
  for (int i = 0; i < 6; i++) begin
    submit(make_desc(0, (i == 2 || i == 4) ? 0 : $urandom_range(120, 20), 0), chunk);
    chunks.push_back(chunk);
  end
  limit = vif.cycle + 400000;
  while (dram.b_q[AxiIdCpl].size() == 0 && vif.cycle < limit) host.wait_cycles(16);
  tb_check(dram.b_q[AxiIdCpl].size() > 0, "first completion write not received while its response is held");
  host.wait_cycles(20000);
  ready_behind = 0;
  for (int k = 1; k < chunks.size(); k++) begin
    order_result_span(chunks[k].desc, since, bursts, beats, last_b, answered);
    if (chunks[k].expect_status != StatusOk || (bursts > 0 && answered)) ready_behind++;
  end
  tb_check(ready_behind > 0, "no chunk ready behind the held completion");
  tb_check(spec_bursts(AxiIdCpl, 1, since) == 1 &&
           !(dram.aw_held && dram.aw_prev.id == axi_id_t'(AxiIdCpl)), $sformatf(
           "%0d completion writes taken while the response of the first was held, %0d chunks ready behind it",
           spec_bursts(AxiIdCpl, 1, since), ready_behind));
  dram.b_hold_until[AxiIdCpl] = 0;
  drain();
  order_check(chunks, first_index, since, "held completion response", overtakes[1]);

  // Responses newest first at long latency, with PARAM and BUS chunks
  chunks.delete();
  dram.pick_mode   = 1;
  dram.min_latency = 100;
  dram.max_latency = 600;
  since       = vif.cycle;
  first_index = host.cq_head;
  for (int i = 0; i < 12; i++) begin
    int unsigned roll = $urandom_range(9, 0);
    if (roll < 2) begin
      desc = make_desc(0, max_samples(0) + 1, 0);
    end else begin
      desc = make_desc(0, (roll < 5) ? $urandom_range(60, 1) : $urandom_range(max_samples(0), 100), 0);
    end
    if (i == 5) begin
      desc = make_desc(0, 300, 0);
      dram.add_error(desc.sample_addr + 64, 32, 1, 0, AxiRespDecerr, 1);
    end
    while (host.sq_full()) begin
      host.wait_cycles(poll_interval);
      host.refresh_sq_head();
    end
    submit(desc, chunk);
    if (i == 5) chunk.expect_bus = 1;
    chunks.push_back(chunk);
  end
  drain();
  order_check(chunks, first_index, since, "responses newest first", overtakes[2]);
  tb_check(overtakes[0] + overtakes[1] + overtakes[2] > 0, "no chunk overtook an earlier one");
  dram.pick_mode   = 0;
  dram.min_latency = 4;
  dram.max_latency = 60;
  dram.clear_errors();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// cpl_first
// -----------------------------------------------------------------------------
// A short chunk runs ahead of two long ones. When its last result burst is taken, the DRAM model
// closes AW and holds that burst's response, so the long chunks' results pile up behind AW. The
// response is then released, which makes the first completion due while a result address waits
// at AW and the other lane has results to write. AW takes that one address, and the next address
// chosen must be the completion.
task automatic first_trial(int unsigned lengths[3], output bit contested);
  cgn_tb_chunk          chunks[3];
  cgn_tb_dram::ax_rec_t writes[$];
  int unsigned          bursts;
  int unsigned          beats;
  int unsigned          wanted;
  longint unsigned      last_b;
  bit                   answered;
  bit                   presented;
  longint unsigned      since;
  longint unsigned      limit;
  longint unsigned      opened;
  longint unsigned      cpl_addr;

  contested = 0;
  since     = vif.cycle;
  cpl_addr  = host.cq_base + 64'(32 * host.cq_head);
  submit(make_desc(0, lengths[0], 0), chunks[0]);
  wanted          = order_result_beats(chunks[0].predicted);
  dram.area_lo    = longint'(chunks[0].desc.result_addr);
  dram.area_hi    = longint'(chunks[0].desc.result_addr) + 64'(ResultAreaBytes);
  dram.area_beats = wanted;
  dram.area_close = 1;
  submit(make_desc(0, lengths[1], 0), chunks[1]);
  submit(make_desc(0, lengths[2], 0), chunks[2]);

  // Last result burst of the first chunk taken, AW closed behind it
  limit = vif.cycle + 1000000;
  while (!dram.aw_hold && vif.cycle < limit) host.wait_cycles(16);
  order_result_span(chunks[0].desc, since, bursts, beats, last_b, answered);
  tb_check(dram.aw_hold && beats == wanted && !answered, $sformatf(
           "first chunk: AW closed %0d, %0d of %0d result beats written, last response %s", dram.aw_hold, beats,
           wanted, answered ? "returned" : "held"));
  presented = 0;
  limit     = vif.cycle + 1000000;
  while (!presented && vif.cycle < limit) begin
    host.wait_cycles(16);
    presented = dram.aw_held && (dram.aw_prev.id inside {AxiIdResult0, AxiIdResult1});
  end
  tb_check(presented, $sformatf("no result address waiting at the closed AW channel (AWVALID %0d, ID %0d)",
                                dram.aw_held, dram.aw_prev.id));
  host.wait_cycles(30000);

  // The first completion becomes due
  dram.release_held(vif.cycle);
  limit = vif.cycle + 100000;
  do begin
    host.wait_cycles(16);
    order_result_span(chunks[0].desc, since, bursts, beats, last_b, answered);
  end while (!answered && vif.cycle < limit);
  tb_check(answered, "held response of the first chunk not returned");
  host.wait_cycles(32'(OrderDue));
  tb_check(spec_bursts(AxiIdCpl, 1, since) == 0, "completion written while AW was closed");

  // One address through, then the next choice
  opened       = vif.cycle;
  dram.aw_gap  = 3000;
  dram.aw_hold = 0;
  host.wait_cycles(12000);
  dram.aw_gap  = 0;
  drain();

  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write && dram.ax_log[i].cycle >= opened) writes.push_back(dram.ax_log[i]);
  end
  if (writes.size() < 2) begin
    tb_fail($sformatf("%0d write addresses after AW was opened", writes.size()));
    return;
  end
  tb_check(writes[0].id inside {AxiIdResult0, AxiIdResult1}, $sformatf(
           "address taken at the opening has ID %0d, expected the waiting result write", writes[0].id));
  tb_check(writes[1].id == axi_id_t'(AxiIdCpl) && writes[1].addr == cpl_addr, $sformatf(
           "ID %0d at %h chosen at cycle %0d, while the completion at %h had been due since cycle %0d",
           writes[1].id, writes[1].addr, writes[1].valid_cycle, cpl_addr, last_b));
  contested = writes.size() > 2 && (writes[2].id inside {AxiIdResult0, AxiIdResult1}) &&
              writes[2].valid_cycle <= writes[1].cycle + 4;
  tb_info($sformatf(
          "lengths %0d, %0d, %0d: after the opening ID %0d, then ID %0d raised at %0d and taken at %0d, then ID %0d raised at %0d",
          lengths[0], lengths[1], lengths[2], writes[0].id, writes[1].id, writes[1].valid_cycle, writes[1].cycle,
          (writes.size() > 2) ? writes[2].id : 4'hF, (writes.size() > 2) ? writes[2].valid_cycle : 0));
endtask

task automatic test_cpl_first();
  int unsigned lengths[3];
  int unsigned meets = 0;
  bit          contested;

  edge_watchdog(8000000, "cpl_first");
  start(16, 16);
  bring_up(0, 0, seed);
  dram.ready_percent = 100;
  dram.valid_percent = 100;
  dram.ax_log.delete();
  dram.b_log.delete();
  dram.log_enable   = 1;
  dram.b_log_enable = 1;
  for (int t = 0; t < 4; t++) begin
    lengths = '{$urandom_range(120, 40), $urandom_range(500, 300), $urandom_range(400, 200)};
    first_trial(lengths, contested);
    if (contested) meets++;
  end
  tb_info($sformatf("%0d of 4 trials had a result address raised right after the completion", meets));
  tb_check(meets > 0, "no trial had a result write waiting beside the due completion");
  dram.ready_percent = 70;
  dram.valid_percent = 80;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// commit_race
// -----------------------------------------------------------------------------
// COMMIT written at a set cycle; taken is the cycle in which the port took its address and data.
task automatic race_commit_at(longint unsigned at, output longint unsigned taken);
  cgn_tb_lite_op op;
  while (vif.cycle < at) @(posedge vif.clk_i);
  op = lite.post_write_now(RegCommit, 32'h1);
  lite.wait_done(op);
  tb_check(op.resp == AxiRespOkay, $sformatf("COMMIT answered %0d", op.resp));
  taken = (op.aw_cycle > op.w_cycle) ? op.aw_cycle : op.w_cycle;
endtask

// The floor flag tells which values the chunk took. The chunk is then checked against the
// prediction of those values, so a chunk that took the width of one side and the floor of the
// other fails the scoreboard.
task automatic race_collect(cgn_tb_chunk chunk, int new_handle, cgn_cpl_t new_predicted, int unsigned new_beam,
                            int unsigned new_floor, output bit used_new);
  cgn_cpl_t        cpl;
  bit              found;
  bit              phase;
  int unsigned     index;
  longint unsigned limit = vif.cycle + 400000;
  used_new = 0;
  do begin
    host.wait_cycles(32);
    phase = host.cq_phase;
    host.poll_cpl(cpl, found, index);
  end while (!found && vif.cycle < limit);
  if (!found) begin
    tb_fail($sformatf("no completion for chunk %h", chunk.desc.tag));
    cgn_model_free(new_handle);
    return;
  end
  used_new = cpl.flags[CplFlagFloorHit];
  if (used_new) begin
    if (chunk.handle >= 0) cgn_model_free(chunk.handle);
    chunk.handle    = new_handle;
    chunk.predicted = new_predicted;
    chunk.beam      = new_beam;
    chunk.mad_floor = new_floor;
  end else begin
    cgn_model_free(new_handle);
  end
  sb.check(cpl, index, phase, vif.cycle);
endtask

// Completion of a chunk under other values, for the bases count only
function int unsigned race_bases(cgn_desc_t desc, int unsigned width, int unsigned floor_value);
  cgn_cpl_t cpl;
  int       handle = cgn_model_predict(sb.slot_model[desc.slot], desc.sample_addr, 32'(desc.samples), width,
                                       floor_value, cfg.ArrayDim, cfg.AccDepth, cpl);
  cgn_model_free(handle);
  return 32'(cpl.bases);
endfunction

task automatic test_commit_race();
  race_trial_t     trials[$];
  cgn_tb_chunk     chunk;
  cgn_desc_t       desc;
  cgn_cpl_t        old_cpl;
  cgn_cpl_t        new_cpl;
  longint unsigned t0;
  longint unsigned at;
  longint unsigned taken;
  longint unsigned dispatch_delay = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned commit_delay;
  longint unsigned limit;
  int              new_handle;
  int              last_old = -1000;
  int              first_new = 1000;
  int unsigned     new_floor;
  int unsigned     mixed_visible = 0;
  bit              used_new;
  bit              at_zero = 0;

  edge_watchdog(8000000, "commit_race");
  start(16, 16);
  bring_up(0, 0, seed);
  dram.set_fixed(1);
  dram.fixed_latency = 24;
  lite.no_delay      = 1;
  set_shadow(RaceOldBeam, RaceOldFloor);

  // Dispatch delay after the doorbell, the shortest of three, and COMMIT delay at the port
  for (int i = 0; i < 3; i++) begin
    desc = make_desc(0, RaceSamples, 0);
    t0   = vif.cycle;
    submit(desc, chunk);
    limit = vif.cycle + 100000;
    while (!acquire_cycle.exists(desc.tag) && vif.cycle < limit) host.wait_cycles(1);
    if (acquire_cycle.exists(desc.tag) && acquire_cycle[desc.tag] - t0 < dispatch_delay) begin
      dispatch_delay = acquire_cycle[desc.tag] - t0;
    end
    drain();
    host.wait_cycles(300);
  end
  tb_check(dispatch_delay < 100000, "no dispatch seen for the timing chunks");
  if (dispatch_delay >= 100000) begin
    final_checks();
    return;
  end
  t0 = vif.cycle;
  race_commit_at(t0, taken);
  commit_delay = taken - t0;
  tb_info($sformatf("dispatch %0d cycles after the doorbell, COMMIT taken %0d cycles after it is offered",
                    dispatch_delay, commit_delay));
  tb_check(dispatch_delay > commit_delay + 10, "dispatch delay too short to place a COMMIT around it");

  // COMMIT swept across the dispatch one cycle at a time
  for (int k = -8; k <= 8; k++) begin
    desc = make_desc(0, RaceSamples, 0);
    new_handle = cgn_model_predict(sb.slot_model[0], desc.sample_addr, RaceSamples, RaceOldBeam, RaceOldFloor, cfg.ArrayDim,
                                   cfg.AccDepth, old_cpl);
    cgn_model_free(new_handle);
    new_floor = (32'(old_cpl.mad) >= 65534) ? 65535 : 32'(old_cpl.mad) + 1;
    tb_check(old_cpl.mad != 0 && !old_cpl.flags[CplFlagFloorHit], $sformatf(
             "chunk %h has MAD %0d, so the floor flag cannot tell the values apart", desc.tag, old_cpl.mad));
    new_handle = cgn_model_predict(sb.slot_model[0], desc.sample_addr, RaceSamples, RaceNewBeam, new_floor, cfg.ArrayDim,
                                   cfg.AccDepth, new_cpl);
    if (race_bases(desc, RaceOldBeam, new_floor) != 32'(new_cpl.bases) &&
        race_bases(desc, RaceNewBeam, RaceOldFloor) != 32'(old_cpl.bases)) begin
      mixed_visible++;
    end

    host.wr(RegBeamWidth, RaceNewBeam);
    host.wr(RegMadFloor, new_floor);
    host.wait_cycles(200);
    t0 = vif.cycle;
    at = 64'(longint'(t0 + dispatch_delay) - longint'(commit_delay) + longint'(k));
    fork
      submit(desc, chunk);
      race_commit_at(at, taken);
    join
    beam      = RaceNewBeam;
    mad_floor = new_floor;
    race_collect(chunk, new_handle, new_cpl, RaceNewBeam, new_floor, used_new);

    if (!acquire_cycle.exists(desc.tag)) begin
      tb_fail($sformatf("no dispatch seen for chunk %h", desc.tag));
    end else begin
      int offset = int'(acquire_cycle[desc.tag]) - int'(taken);
      trials.push_back('{offset, used_new});
      if (offset == 0) at_zero = 1;
      if (used_new && offset < first_new) first_new = offset;
      if (!used_new && offset > last_old) last_old = offset;
      tb_info($sformatf("dispatch at %0d, COMMIT taken at %0d (offset %0d): %s values", acquire_cycle[desc.tag],
                        taken, offset, used_new ? string'("committed") : string'("earlier")));
      tb_check(offset > 0 || !used_new, $sformatf(
               "chunk %h dispatched at cycle %0d took the values of a COMMIT taken at cycle %0d", desc.tag,
               acquire_cycle[desc.tag], taken));
    end
    wait_idle();
    set_shadow(RaceOldBeam, RaceOldFloor);
  end

  // One boundary, met at adjacent cycles
  tb_check(last_old < first_new, $sformatf(
           "earlier values taken at offset %0d and committed ones at offset %0d", last_old, first_new));
  tb_check(last_old > -1000 && first_new < 1000 && first_new == last_old + 1, $sformatf(
           "sweep did not reach both sides of the COMMIT at adjacent cycles (last earlier %0d, first committed %0d)",
           last_old, first_new));
  tb_check(at_zero, "no dispatch in the cycle the COMMIT was taken");
  tb_info($sformatf("%0d trials, last offset with the earlier values %0d, %0d chunks with both widths telling apart",
                    trials.size(), last_old, mixed_visible));
  tb_check(mixed_visible > 0, "no chunk whose bases tell the two widths apart");
  dram.set_fixed(0);
  lite.no_delay = 0;
  final_checks();
endtask
