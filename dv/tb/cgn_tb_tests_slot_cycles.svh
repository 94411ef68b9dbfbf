// =============================================================================
// cgn_tb_tests_slot_cycles.svh
// Slot event cycles with paced model load beats
// =============================================================================

longint unsigned scy_rises     [$];
longint unsigned scy_armed_at;
longint unsigned scy_read_lag;
int unsigned     scy_parity_seen [2];
int unsigned     scy_exact;
int unsigned     scy_bounded;
int unsigned     scy_missed_reads;
int unsigned     scy_read_turn;

// -----------------------------------------------------------------------------
// Port watch
// -----------------------------------------------------------------------------
// irq_o is sampled at the falling edge, where it and the cycle count belong to the same cycle.
task automatic scy_watch_irq();
  fork
    begin
      bit level = 0;
      forever begin
        @(negedge vif.clk_i);
        if (vif.irq && !level) scy_rises.push_back(vif.cycle);
        level = vif.irq;
      end
    end
  join_none
endtask

function longint unsigned scy_rise_after(longint unsigned from);
  foreach (scy_rises[i]) if (scy_rises[i] > from) return scy_rises[i];
  return 0;
endfunction

// Cycles from queueing a read in raw mode to its AR handshake
task automatic scy_calibrate_read();
  cgn_tb_lite_op   op;
  longint unsigned queued;
  evt_port_free();
  lite.raw_start();
  host.wait_cycles(4);
  queued = vif.cycle;
  op     = lite.raw_read(RegEvents);
  while (!op.done && vif.cycle < queued + 100) @(posedge vif.clk_i);
  lite.raw_stop();
  tb_check(op.done && op.aw_cycle >= queued && op.aw_cycle < queued + 8, $sformatf(
           "read queued in cycle %0d taken in cycle %0d", queued, op.aw_cycle));
  scy_read_lag = (op.aw_cycle >= queued) ? op.aw_cycle - queued : 0;
endtask

// A read of EVENTS whose AR handshake falls in the given cycle
task automatic scy_read_at(longint unsigned cycle, output cgn_tb_lite_op op);
  evt_port_free();
  lite.raw_start();
  while (vif.cycle + scy_read_lag < cycle) @(posedge vif.clk_i);
  op = lite.raw_read(RegEvents);
  while (!op.done && vif.cycle < cycle + 100) @(posedge vif.clk_i);
  lite.raw_stop();
endtask

// Clears every flag and enables only the flags of mask, so the next rise of irq_o is theirs.
task automatic scy_arm(logic [5:0] mask);
  host.wr(RegEvents, 32'h3F);
  host.wr(RegEventEn, 32'(mask));
  host.wait_cycles(4);
  scy_armed_at = vif.cycle;
  tb_check(!vif.irq, $sformatf("irq_o high after EVENTS was cleared with EVENT_EN %h", mask));
endtask

// Writes SLOT_CMD with reads of EVENTS queued behind it and returns the cycle of its AW and W
// handshake and its result.
task automatic scy_cmd(int unsigned code, int unsigned slot, int unsigned reads, output longint unsigned cycle,
                       output cgn_cmd_result_e result, output cgn_tb_lite_op read_ops[$]);
  cgn_tb_lite_op          write_op;
  logic            [31:0] data;
  longint unsigned        limit;
  read_ops.delete();
  evt_port_free();
  lite.raw_start();
  write_op = lite.raw_write(RegSlotCmd, {16'h0, 8'(slot), 5'h0, 3'(code)});
  for (int unsigned i = 0; i < reads; i++) read_ops.push_back(lite.raw_read(RegEvents));
  limit = vif.cycle + 2000;
  while (!(write_op.done && (reads == 0 || read_ops[$].done)) && vif.cycle < limit) @(posedge vif.clk_i);
  lite.raw_stop();
  tb_check(write_op.done && write_op.resp == AxiRespOkay && write_op.aw_cycle == write_op.w_cycle, $sformatf(
           "SLOT_CMD write of code %0d, slot %0d: done %0d, response %0d, AW in %0d, W in %0d", code, slot,
           write_op.done, write_op.resp, write_op.aw_cycle, write_op.w_cycle));
  cycle = (write_op.aw_cycle > write_op.w_cycle) ? write_op.aw_cycle : write_op.w_cycle;
  do begin
    host.rd(RegSlotCmdResult, data);
  end while (data[31]);
  result = cgn_cmd_result_e'(data[1:0]);
endtask

// -----------------------------------------------------------------------------
// Checks of one event
// -----------------------------------------------------------------------------
// The first rise of irq_o after arming must come in E + 1, and each read of EVENTS taken from
// cycle E on must show the flag while earlier reads do not.
task automatic scy_expect(int unsigned flag, longint unsigned lo, longint unsigned hi, longint unsigned base,
                          string base_name, cgn_tb_lite_op reads[$], string what);
  longint unsigned rise;
  longint unsigned event_cycle;
  logic     [31:0] data;
  while (vif.cycle < hi + 12) @(posedge vif.clk_i);
  rise        = scy_rise_after(scy_armed_at);
  event_cycle = (rise > 0) ? rise - 1 : 0;
  if (lo == hi) begin
    tb_check(rise > 0 && event_cycle == lo, $sformatf(
             "%s: event cycle %s, expected %s (Interface Specification, section 4.4)", what,
             (rise > 0) ? scy_rel(event_cycle, base, base_name) : "none", scy_rel(lo, base, base_name)));
    if (rise > 0 && event_cycle == lo) scy_exact++;
  end else begin
    tb_check(rise > 0 && event_cycle >= lo && event_cycle <= hi, $sformatf(
             "%s: event cycle %s, expected %s to %s (Interface Specification, section 4.4)", what,
             (rise > 0) ? scy_rel(event_cycle, base, base_name) : "none", scy_rel(lo, base, base_name),
             scy_rel(hi, base, base_name)));
    if (rise > 0 && event_cycle >= lo && event_cycle <= hi) scy_bounded++;
  end
  foreach (reads[i]) begin
    bit shown = reads[i].rdata[flag];
    if (!reads[i].done) continue;
    if (lo == hi || reads[i].aw_cycle < lo || reads[i].aw_cycle >= hi) begin
      tb_check(shown == (reads[i].aw_cycle >= lo), $sformatf(
               "%s: EVENTS read with AR in %s shows %s %0d, event expected in %s", what,
               scy_rel(reads[i].aw_cycle, base, base_name), scy_flag(flag), shown, scy_rel(lo, base, base_name)));
    end
  end
  host.rd(RegEvents, data);
  tb_check(data[5:3] == 3'(1 << (flag - EvSlotDone)), $sformatf(
           "%s: EVENTS reads %h after the event, expected %s alone of the slot flags", what, data[5:0],
           scy_flag(flag)));
  tb_info($sformatf("%s: event in %s", what, (rise > 0) ? scy_rel(event_cycle, base, base_name) : "none"));
endtask

function string scy_rel(longint unsigned cycle, longint unsigned base, string name);
  if (cycle >= base) return $sformatf("%s + %0d", name, cycle - base);
  return $sformatf("%s - %0d", name, base - cycle);
endfunction

function string scy_flag(int unsigned flag);
  case (flag)
    EvSlotDone:    return "SLOT_DONE";
    EvSlotRefused: return "SLOT_REFUSED";
    default:       return "SLOT_EMPTY";
  endcase
endfunction

// Model load beats taken after cycle from
function void scy_beats_after(longint unsigned from, output longint unsigned found[$]);
  found.delete();
  foreach (dram.load_beats[i]) if (dram.load_beats[i] > from) found.push_back(dram.load_beats[i]);
endfunction

task automatic scy_wait_beats(longint unsigned from, int unsigned count, longint unsigned timeout,
                              output longint unsigned found[$]);
  longint unsigned limit = vif.cycle + timeout;
  do begin
    @(posedge vif.clk_i);
    scy_beats_after(from, found);
  end while (found.size() < count && vif.cycle < limit);
endtask

function int unsigned scy_weight_beats(int unsigned slot);
  return cgn_dram_read32(model_addr(slot) + 16) / 32;
endfunction

// -----------------------------------------------------------------------------
// LOAD and VERIFY
// -----------------------------------------------------------------------------
// A LOAD whose beats are two or more cycles apart ends in R + 16 when R - C is even and in
// R + 17 when it is odd, and any LOAD ends by R + 57. A VERIFY ends in R + 16.
task automatic scy_run(int unsigned code, int unsigned slot, int unsigned gap, int unsigned latency,
                       cgn_load_result_e expected_result);
  cgn_tb_lite_op          reads[$];
  cgn_tb_lite_op          timed[$];
  cgn_cmd_result_e        result;
  cgn_load_result_e       load_result;
  logic            [31:0] data;
  longint unsigned        c;
  longint unsigned        found[$];
  longint unsigned        r;
  longint unsigned        lo;
  longint unsigned        hi;
  int unsigned            count;
  bit                     spaced = 1;
  string                  what;

  dram.load_beat_gap = gap;
  dram.min_latency   = latency;
  dram.max_latency   = latency;
  scy_arm(6'(1 << EvSlotDone));
  scy_cmd(code, slot, 0, c, result, reads);
  tb_check(result == CmdResultOk, $sformatf("%s of slot %0d answered %s", (code == SlotCmdLoad) ? "LOAD" : "VERIFY",
                                            slot, result.name()));
  count = (code == SlotCmdLoad) ? 41 : scy_weight_beats(slot);
  if (expected_result == LoadResultProgram) count = 0;
  if (count > 0) begin
    scy_wait_beats(c, count, 400000, found);
    tb_check(found.size() == count, $sformatf("%0d model load beats after the command, expected %0d", found.size(),
                                              count));
    if (found.size() == 0) return;
    r = found[$];
    for (int unsigned i = 1; i < found.size(); i++) if (found[i] - found[i-1] < 2) spaced = 0;
    if (code == SlotCmdVerify) begin
      lo = r + 16;
      hi = lo;
    end else if (spaced) begin
      lo = r + 16 + ((r - c) % 2);
      hi = lo;
      scy_parity_seen[(r - c) % 2]++;
    end else begin
      lo = r + 16;
      hi = r + 57;
    end
    what = $sformatf("%s of slot %0d, %0d beats %s (gap %0d), R - C = %0d", (code == SlotCmdLoad) ? "LOAD" : "VERIFY",
                     slot, found.size(), spaced ? "two or more cycles apart" : "some closer than two cycles", gap,
                     r - c);
    if (gap >= 2) tb_check(spaced, $sformatf("%s: beats closer than the gap", what));
  end else begin
    r    = c;
    lo   = c + 13;
    hi   = lo;
    what = $sformatf("VERIFY of slot %0d ending PROGRAM", slot);
  end

  // One read of EVENTS placed just before or at the event
  if (lo == hi && vif.cycle + scy_read_lag + 4 < lo - 1) begin
    longint unsigned target = lo - 1 + 64'(scy_read_turn % 2);
    cgn_tb_lite_op   op;
    scy_read_at(target, op);
    timed.push_back(op);
    scy_read_turn++;
    scy_expect(EvSlotDone, lo, hi, (count > 0) ? r : c, (count > 0) ? "R" : "C", timed, what);
    if (!op.done || op.aw_cycle != target) scy_missed_reads++;
  end else begin
    scy_expect(EvSlotDone, lo, hi, (count > 0) ? r : c, (count > 0) ? "R" : "C", timed, what);
  end
  host.slot_status(slot, data);
  load_result = cgn_load_result_e'(data[6:4]);
  tb_check(load_result == expected_result, $sformatf("%s: load result %s, expected %s", what, load_result.name(),
                                                     expected_result.name()));
endtask

// A command whose event comes one or two cycles after its write, with reads of EVENTS queued
// behind the write
task automatic scy_quick(int unsigned code, int unsigned slot, int unsigned flag, int unsigned offset,
                         cgn_cmd_result_e expected_result, string what);
  cgn_tb_lite_op   reads[$];
  cgn_cmd_result_e result;
  longint unsigned c;
  scy_arm(6'(1 << flag));
  scy_cmd(code, slot, 4, c, result, reads);
  tb_check(result == expected_result, $sformatf("%s answered %s, expected %s", what, result.name(),
                                                expected_result.name()));
  scy_expect(flag, c + 64'(offset), c + 64'(offset), c, "C", reads, what);
endtask

// -----------------------------------------------------------------------------
// slot_cycles
// -----------------------------------------------------------------------------
task automatic test_slot_cycles();
  cgn_tb_lite_op    reads[$];
  cgn_tb_lite_op    none [$];
  cgn_tb_chunk      chunk;
  cgn_cmd_result_e  result;
  logic      [31:0] data;
  longint unsigned  c;
  longint unsigned  erase_cycle;
  longint unsigned  load_cycle;
  longint unsigned  found[$];
  longint unsigned  r;
  longint unsigned  d;
  longint unsigned  limit;
  longint unsigned  release_at;
  longint unsigned  b_cycle;
  int unsigned      marks;
  int unsigned      gaps     [$] = '{2, 3, 2, 3, 4, 5, 2, 3};
  int unsigned      latencies[$] = '{40, 40, 41, 41, 57, 60, 43, 45};
  int unsigned      trials = 0;
  longint unsigned  top_image = 64'h100_0000_0000 - 64'd1280;

  edge_watchdog(8000000, "slot_cycles");
  start();
  bring_up(0, 0, seed);
  for (int unsigned slot = 1; slot < 4; slot++) begin
    if (!build_net(slot, 0, seed + slot)) tb_fail($sformatf("cannot build network kind 0 for slot %0d", slot));
  end

  // Port timing made exact
  lite.no_delay       = 1;
  dram.valid_percent  = 100;
  dram.ready_percent  = 100;
  dram.log_load_beats = 1;
  dram.b_log_enable   = 1;
  scy_exact           = 0;
  scy_bounded         = 0;
  scy_parity_seen     = '{0, 0};
  scy_watch_irq();
  hold_settle();
  evt_calibrate();
  scy_calibrate_read();
  host.wr(RegSlotModelLo, model_addr(1)[31:0]);
  host.wr(RegSlotModelHi, 32'(model_addr(1)[39:32]));

  // LOADs with spaced beats until R - C has been even and odd, each erased again
  while (trials < gaps.size() && (trials < 4 || scy_parity_seen[0] == 0 || scy_parity_seen[1] == 0)) begin
    scy_run(SlotCmdLoad, 1, gaps[trials], latencies[trials], LoadResultOk);
    scy_quick(SlotCmdErase, 1, EvSlotEmpty, 2, CmdResultOk, "ERASE of a loaded slot");
    trials++;
  end
  tb_check(scy_parity_seen[0] > 0 && scy_parity_seen[1] > 0, $sformatf(
           "spaced LOADs with R - C even %0d times and odd %0d times", scy_parity_seen[0], scy_parity_seen[1]));

  // Back-to-back beats, then VERIFY with and without spacing
  scy_run(SlotCmdLoad, 1, 0, 40, LoadResultOk);
  scy_run(SlotCmdVerify, 1, 0, 40, LoadResultOk);
  scy_run(SlotCmdVerify, 1, 3, 41, LoadResultOk);

  // ACTIVATE raises no flag
  scy_arm(6'h38);
  scy_cmd(SlotCmdActivate, 1, 0, c, result, reads);
  tb_check(result == CmdResultOk, $sformatf("ACTIVATE of slot 1 answered %s", result.name()));
  host.wait_cycles(64);
  tb_check(scy_rise_after(scy_armed_at) == 0, "irq_o rose after an accepted ACTIVATE");
  host.expect_reg(RegEvents, 0, 32'h3F, "EVENTS after an accepted ACTIVATE");

  // Refused commands
  scy_quick(SlotCmdLoad, 1, EvSlotRefused, 2, CmdResultRefused, "LOAD of a VALID slot");
  scy_quick(SlotCmdActivate, 2, EvSlotRefused, 2, CmdResultRefused, "ACTIVATE of an EMPTY slot");
  scy_quick(SlotCmdLoad, cfg.NumSlots, EvSlotRefused, 2, CmdResultRange, "LOAD of slot NumSlots");
  scy_quick(SlotCmdRetire, 200, EvSlotRefused, 2, CmdResultRange, "RETIRE of slot 200");
  scy_quick(6, 0, EvSlotRefused, 1, CmdResultRange, "code 6");
  scy_quick(0, 1, EvSlotRefused, 1, CmdResultRange, "code 0");
  host.wr(RegSlotModelLo, top_image[31:0]);
  host.wr(RegSlotModelHi, 32'(top_image[39:32]));
  scy_quick(SlotCmdLoad, 2, EvSlotRefused, 1, CmdResultRange, "LOAD of an image one beat past 2^40");

  // Slots left EMPTY at once
  scy_quick(SlotCmdErase, 2, EvSlotEmpty, 2, CmdResultOk, "ERASE of an EMPTY slot");
  scy_quick(SlotCmdRetire, 1, EvSlotEmpty, 2, CmdResultOk, "RETIRE of a VALID slot without references");

  // LOAD aborted by ERASE, with LOADs answered BUSY before and after the ERASE
  host.wr(RegSlotModelLo, model_addr(2)[31:0]);
  host.wr(RegSlotModelHi, 32'(model_addr(2)[39:32]));
  dram.load_beat_gap = 2;
  dram.min_latency   = 1500;
  dram.max_latency   = 1500;
  scy_arm(6'(1 << EvSlotDone));
  scy_cmd(SlotCmdLoad, 2, 0, load_cycle, result, reads);
  tb_check(result == CmdResultOk, $sformatf("slow LOAD of slot 2 answered %s", result.name()));
  host.wait_cycles(100);
  scy_quick(SlotCmdLoad, 3, EvSlotRefused, 2, CmdResultBusy, "LOAD while another LOAD runs");
  scy_beats_after(load_cycle, found);
  tb_check(found.size() == 0, $sformatf("%0d model load beats before the ERASE at a latency of 1,500 cycles",
                                        found.size()));
  scy_arm(6'(1 << EvSlotEmpty));
  scy_cmd(SlotCmdErase, 2, 4, erase_cycle, result, reads);
  tb_check(result == CmdResultOk, $sformatf("ERASE of the loading slot 2 answered %s", result.name()));
  scy_expect(EvSlotEmpty, erase_cycle + 2, erase_cycle + 2, erase_cycle, "C", reads, "ERASE of a slot whose LOAD runs");
  scy_quick(SlotCmdLoad, 3, EvSlotRefused, 2, CmdResultBusy, "LOAD while an aborted LOAD drains");
  scy_arm(6'(1 << EvSlotDone));
  limit = vif.cycle + 20000;
  do begin
    host.wait_cycles(16);
    host.slot_status(2, data);
  end while (data[6:4] == LoadResultRunning && vif.cycle < limit);
  tb_check(data[6:4] == LoadResultAborted && data[1:0] == SlotEmpty, $sformatf(
           "slot 2 reads state %0d, load result %0d after its aborted LOAD", data[1:0], data[6:4]));
  scy_beats_after(load_cycle, found);
  tb_check(found.size() > 0, "no model load beat returned after the ERASE");
  if (found.size() > 0) begin
    r = found[$];
    d = r + 16 + ((r - load_cycle) % 2);
    tb_check(d > erase_cycle + 13, $sformatf("last beat of the aborted LOAD in C + %0d, too early", r - erase_cycle));
    scy_expect(EvSlotDone, d, d, r, "R", none, $sformatf(
               "LOAD aborted by ERASE, %0d beats two cycles apart, R - C = %0d", found.size(), r - load_cycle));
  end

  // VERIFY aborted by ERASE
  scy_run(SlotCmdLoad, 2, 0, 40, LoadResultOk);
  dram.min_latency = 1500;
  dram.max_latency = 1500;
  scy_arm(6'(1 << EvSlotEmpty));
  scy_cmd(SlotCmdVerify, 2, 0, load_cycle, result, reads);
  tb_check(result == CmdResultOk, $sformatf("slow VERIFY of slot 2 answered %s", result.name()));
  host.wait_cycles(100);
  scy_cmd(SlotCmdErase, 2, 4, erase_cycle, result, reads);
  scy_expect(EvSlotEmpty, erase_cycle + 2, erase_cycle + 2, erase_cycle, "C", reads, "ERASE of a slot whose VERIFY runs");
  scy_arm(6'(1 << EvSlotDone));
  limit = vif.cycle + 20000;
  do begin
    host.wait_cycles(16);
    host.slot_status(2, data);
  end while (data[6:4] == LoadResultRunning && vif.cycle < limit);
  tb_check(data[6:4] == LoadResultAborted, $sformatf("slot 2 reads load result %0d after its aborted VERIFY",
                                                     data[6:4]));
  scy_beats_after(load_cycle, found);
  if (found.size() > 0) begin
    r = found[$];
    tb_check(r + 16 > erase_cycle + 13, $sformatf("last beat of the aborted VERIFY in C + %0d, too early",
                                                  r - erase_cycle));
    scy_expect(EvSlotDone, r + 16, r + 16, r, "R", none, $sformatf("VERIFY aborted by ERASE, %0d beats",
                                                                         found.size()));
  end else begin
    tb_fail("no model load beat returned for the aborted VERIFY");
  end

  // VERIFY ending PROGRAM: weight_bytes off the 32-byte grid
  cgn_dram_write32(model_addr(3) + 16, cgn_dram_read32(model_addr(3) + 16) + 16);
  tb_check(cgn_program_check(model_addr(3), cfg.ArrayDim, cfg.SpadBytes, cfg.RawAreas) == 5,
           "the edited image of slot 3 does not break a program rule");
  host.wr(RegSlotModelLo, model_addr(3)[31:0]);
  host.wr(RegSlotModelHi, 32'(model_addr(3)[39:32]));
  scy_run(SlotCmdLoad, 3, 2, 40, LoadResultOk);
  scy_run(SlotCmdVerify, 3, 0, 40, LoadResultProgram);
  scy_quick(SlotCmdErase, 3, EvSlotEmpty, 2, CmdResultOk, "ERASE of a slot after a failed VERIFY");

  // RETIRE while a chunk holds a reference: the slot empties with the chunk's completion
  dram.min_latency = 40;
  dram.max_latency = 40;
  dram.b_hold_until[AxiIdCpl] = '1;
  submit(make_desc(0, $urandom_range(200, 40), 0), chunk);
  limit = vif.cycle + 400000;
  while (dram.b_q[AxiIdCpl].size() == 0 && vif.cycle < limit) @(posedge vif.clk_i);
  tb_check(dram.b_q[AxiIdCpl].size() > 0, "completion write not received while its response is held");
  scy_arm(6'(1 << EvSlotEmpty));
  scy_cmd(SlotCmdRetire, 0, 4, c, result, reads);
  tb_check(result == CmdResultOk, $sformatf("RETIRE of slot 0 with a reference answered %s", result.name()));
  host.wait_cycles(200);
  tb_check(scy_rise_after(scy_armed_at) == 0, "SLOT_EMPTY raised while the slot holds a reference");
  foreach (reads[i]) tb_check(!reads[i].rdata[EvSlotEmpty], "EVENTS shows SLOT_EMPTY while the slot holds a reference");
  host.slot_status(0, data);
  tb_check(data[1:0] == SlotRetiring && data[12:8] == 1, $sformatf(
           "slot 0 reads state %0d with %0d references after RETIRE", data[1:0], data[12:8]));
  evt_port_free();
  marks      = dram.b_log.size();
  release_at = vif.cycle + 20;
  dram.b_hold_until[AxiIdCpl] = release_at;
  while (vif.cycle < release_at + 4) @(posedge vif.clk_i);
  b_cycle = 0;
  for (int unsigned i = marks; i < dram.b_log.size(); i++) if (dram.b_log[i].id == AxiIdCpl) b_cycle = dram.b_log[i].cycle;
  tb_check(b_cycle != 0, "no completion B handshake after the release");
  scy_expect(EvSlotEmpty, b_cycle + 4, b_cycle + 4, b_cycle, "N", none,
             "RETIRE whose last reference goes with a completion");
  dram.b_hold_until[AxiIdCpl] = 0;
  drain();

  tb_check(scy_missed_reads == 0, $sformatf("%0d timed EVENTS reads missed their cycle", scy_missed_reads));
  tb_info($sformatf("slot_cycles: %0d events at their exact cycle, %0d within their bound, spaced LOADs with R - C even %0d and odd %0d",
                    scy_exact, scy_bounded, scy_parity_seen[0], scy_parity_seen[1]));
  lite.no_delay      = 0;
  dram.valid_percent = 80;
  dram.ready_percent = 70;
  dram.load_beat_gap = 0;
  dram.min_latency   = 4;
  dram.max_latency   = 60;
  host.wr(RegEventEn, 0);
  final_checks();
endtask
