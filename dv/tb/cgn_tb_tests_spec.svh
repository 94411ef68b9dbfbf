// =============================================================================
// cgn_tb_tests_spec.svh
// Tests for interface rules found unchecked in the trace
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// Completion entry of a chunk, read back from the ring before it can be overwritten
function cgn_cpl_t spec_ring_entry(cgn_tb_chunk chunk);
  bit [255:0] beat;
  cgn_dram_read_beat(host.cq_base + 64'(32 * (chunk.seq % host.cq_size)), beat);
  return cgn_cpl_t'(beat);
endfunction

function int unsigned spec_bursts(axi_id_t id, bit write, longint unsigned since);
  int unsigned count = 0;
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].id == id && dram.ax_log[i].write == write && dram.ax_log[i].cycle >= since) begin
      count++;
    end
  end
  return count;
endfunction

task automatic spec_wait_status(int unsigned bit_index, bit level, longint unsigned timeout, string what);
  logic     [31:0] data;
  longint unsigned limit = vif.cycle + timeout;
  do begin
    host.wait_cycles(16);
    host.rd(RegStatus, data);
  end while (data[bit_index] != level && vif.cycle < limit);
  tb_check(data[bit_index] == level, $sformatf("STATUS bit %0d not %0d %s", bit_index, level, what));
endtask

// -----------------------------------------------------------------------------
// bus_fields
// -----------------------------------------------------------------------------
typedef enum int {
  SpecFaultLastTile,
  SpecFaultLastParam,
  SpecFaultMoves,
  SpecFaultBases
} spec_fault_e;

// One BUS chunk between chunks of slot 0. Its samples were read, so median, MAD, saturations and
// the floor flag must be those of the chunk, and bases and frames zero.
task automatic spec_bus_case(spec_fault_e fault, logic [1:0] resp);
  cgn_desc_t       desc;
  cgn_tb_chunk     victim;
  cgn_tb_chunk     chunk;
  cgn_cpl_t        predicted;
  cgn_cpl_t        cpl;
  cgn_layer_t      layer;
  bit              untouched;
  string           what = $sformatf("%s with %s", fault.name(), resp == AxiRespSlverr ? "SLVERR" : "DECERR");

  submit(make_desc(0, $urandom_range(300, 40), 0), chunk);
  untouched = 0;
  case (fault)
    SpecFaultLastTile: begin
      desc = make_desc(1, $urandom_range(max_samples(1), max_samples(1) / 2), 4);
      dram.add_error(last_tile_beat(1), 32, 1, 0, resp, 1);
      untouched = 1;
    end
    SpecFaultLastParam: begin
      desc  = make_desc(1, $urandom_range(max_samples(1), max_samples(1) / 2), 0);
      layer = final_layer(1);
      dram.add_error(slot_weight_addr(1) + longint'(layer.param_off), 32, 1, 0, resp, 1);
      untouched = 1;
    end
    SpecFaultMoves: begin
      desc = make_desc(0, $urandom_range(400, 100), 4);
      dram.add_error(desc.result_addr + 64'(ResultMoveOffset), 32, 0, 1, resp, 1);
    end
    default: begin
      desc = audit_desc_with_bases(predicted);
      dram.add_error(desc.result_addr + 64'(ResultBaseOffset), 32, 0, 1, resp, 1);
    end
  endcase
  sb.mark_result_area(desc.result_addr);
  submit(desc, victim);
  victim.expect_bus = 1;
  submit(make_desc(0, $urandom_range(300, 40), 4), chunk);
  drain();

  tb_check(dram.errors_armed() == 0, $sformatf("%s: the fault was never taken", what));
  cpl       = spec_ring_entry(victim);
  predicted = victim.predicted;
  tb_check(cpl.tag == victim.desc.tag && cpl.status == 8'(StatusBus), $sformatf(
           "%s: ring entry tag %h status %0d, expected tag %h status BUS", what, cpl.tag, cpl.status,
           victim.desc.tag));
  tb_check(cpl.bases == 0 && cpl.frames == 0, $sformatf("%s: BUS completion with bases %0d frames %0d",
                                                        what, cpl.bases, cpl.frames));
  tb_check(cpl.median == predicted.median && cpl.mad == predicted.mad, $sformatf(
           "%s: BUS completion median %0d MAD %0d, the chunk's samples give %0d and %0d", what,
           cpl.median, cpl.mad, predicted.median, predicted.mad));
  tb_check(cpl.saturations == predicted.saturations, $sformatf(
           "%s: BUS completion saturations %0d, the chunk's samples give %0d", what, cpl.saturations,
           predicted.saturations));
  tb_check(cpl.flags[CplFlagFloorHit] == predicted.flags[CplFlagFloorHit], $sformatf(
           "%s: BUS completion floor flag %0d, the chunk's samples give %0d", what,
           cpl.flags[CplFlagFloorHit], predicted.flags[CplFlagFloorHit]));
  tb_check(cpl.reserved_lo == 0 && cpl.reserved_hi == 0, $sformatf("%s: reserved bytes not zero", what));
  if (untouched) begin
    int unsigned bad = sb.check_result_area_untouched(desc.result_addr);
    tb_check(bad == 0, $sformatf("%s: %0d result beats written for a chunk that failed before its lane",
                                 what, bad));
  end
  dram.clear_errors();
endtask

task automatic test_bus_fields();
  logic [1:0] resps[2] = '{AxiRespSlverr, AxiRespDecerr};
  start();
  bring_up(0, 0, seed);
  bring_up_first_fit(1, '{7, 1, 3}, seed + 1);

  // Floor 1, then a floor above every MAD, so the flag is clear in one round and set in the other
  foreach (resps[r]) begin
    set_shadow(8, (r == 0) ? 1 : 20000);
    for (int f = SpecFaultLastTile; f <= SpecFaultBases; f++) spec_bus_case(spec_fault_e'(f), resps[r]);
  end
  tb_check(sb.floor_hits > 0, "no BUS or OK completion carried the floor flag");
  final_checks();
endtask

// -----------------------------------------------------------------------------
// halt_fetch
// -----------------------------------------------------------------------------
// A descriptor read waits at AR, held low by the DRAM model, when a completion write fails.
task automatic test_halt_fetch();
  cgn_tb_chunk     chunk;
  cgn_tb_chunk     first;
  cgn_tb_chunk     held;
  logic     [31:0] data;
  int unsigned     fail_index;
  int unsigned     held_entry;
  longint unsigned limit;
  longint unsigned released;
  longint unsigned logged;
  bit              waiting;
  bit              issued;

  start(16, 16);
  bring_up(0, 0, seed);
  for (int i = 0; i < 2; i++) submit(make_desc(0, $urandom_range(300, 50), 0), chunk);
  drain();

  // First chunk runs up to its result writes, whose responses are held
  fail_index = host.cq_head;
  dram.add_error(host.cq_base + 64'(32 * fail_index), 32, 0, 1, AxiRespDecerr, 1);
  dram.ax_log.delete();
  dram.log_enable = 1;
  logged = vif.cycle;
  dram.b_hold_until[AxiIdResult0] = vif.cycle + 64'd50_000_000;
  dram.b_hold_until[AxiIdResult1] = vif.cycle + 64'd50_000_000;
  submit(make_desc(0, 400, 0), first);
  limit = vif.cycle + 2000000;
  while (spec_bursts(AxiIdResult0, 1, logged) + spec_bursts(AxiIdResult1, 1, logged) == 0 &&
         vif.cycle < limit) begin
    host.wait_cycles(16);
  end
  tb_check(vif.cycle < limit, "first chunk issued no result write");

  // Second descriptor posted with AR held low
  dram.stall_left[cgn_tb_dram::StallAr] = 50_000_000;
  held_entry = host.sq_tail;
  submit(make_desc(0, 200, 0), held);
  waiting = 0;
  limit   = vif.cycle + 4000;
  while (!waiting && vif.cycle < limit) begin
    @(posedge vif.clk_i);
    waiting = dram.ar_held && dram.ar_prev.id == axi_id_t'(AxiIdDesc) &&
              longint'(dram.ar_prev.addr) == host.sq_base + 64'(32 * held_entry);
  end
  tb_check(waiting, "no descriptor read waiting at AR for the second entry");

  // Completion write fails while the read waits
  dram.b_hold_until[AxiIdResult0] = 0;
  dram.b_hold_until[AxiIdResult1] = 0;
  spec_wait_status(1, 1, 400000, "after the failed completion write");
  host.expect_reg(RegCqErrIndex, fail_index, 32'hFFFF, "CQ_ERR_INDEX at the halt");
  host.expect_reg(RegStatus, 0, 32'h1, "STATUS.IDLE while halted");
  tb_check(dram.ar_held && dram.ar_prev.id == axi_id_t'(AxiIdDesc), "descriptor read withdrawn at the halt");

  // The waiting read is still issued, and its descriptor is held
  dram.stall_left[cgn_tb_dram::StallAr] = 0;
  released = vif.cycle;
  host.wait_cycles(6000);
  issued = 0;
  foreach (dram.ax_log[i]) begin
    if (!dram.ax_log[i].write && dram.ax_log[i].id == axi_id_t'(AxiIdDesc) && dram.ax_log[i].cycle >= released &&
        dram.ax_log[i].addr == host.sq_base + 64'(32 * held_entry)) begin
      issued = 1;
    end
  end
  tb_check(issued, "descriptor read waiting at the halt was not issued");
  tb_check(audit_sample_reads(held.desc) == 0, "held descriptor dispatched while halted");
  host.expect_reg(RegSqHead, held_entry, 32'hFFFF, "SQ_HEAD while halted");
  tb_check(spec_bursts(AxiIdCpl, 1, logged) == 1, $sformatf(
           "%0d completion writes since the first chunk was posted, expected the failed one only",
           spec_bursts(AxiIdCpl, 1, logged)));
  host.expect_reg(RegStatus, 32'h2, 32'h3, "STATUS.HALTED and IDLE after the held read");

  // ENABLE from 0 to 1 ends the halt; the held chunk then runs once
  host.enable(0);
  host.enable(1);
  drain();
  tb_check(audit_sample_reads(held.desc) > 0, "held descriptor never dispatched");
  host.expect_reg(RegCqErrIndex, fail_index, 32'hFFFF, "CQ_ERR_INDEX after the retry");
  submit(make_desc(0, 120, 4), chunk);
  drain();
  host.expect_reg(RegCqErrIndex, fail_index, 32'hFFFF, "CQ_ERR_INDEX after later completions");
  dram.log_enable = 0;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// reverify
// -----------------------------------------------------------------------------
// Model load reads after a cycle must cover the image once, beat by beat.
function void spec_check_load_reads(longint unsigned since, longint unsigned model);
  int unsigned beats[longint unsigned];
  int unsigned outside = 0;
  int unsigned twice = 0;
  int unsigned total = 0;
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write || dram.ax_log[i].id != axi_id_t'(AxiIdLoad) || dram.ax_log[i].cycle < since) continue;
    for (int unsigned b = 0; b <= dram.ax_log[i].len; b++) begin
      longint unsigned addr = dram.ax_log[i].addr + 64'(32 * b);
      total++;
      if (addr < model || addr >= model + 64'(ModelImageBytes)) outside++;
      else if (beats.exists(addr)) twice++;
      else beats[addr] = 1;
    end
  end
  tb_check(outside == 0 && twice == 0 && beats.num() == ModelImageBytes / 32, $sformatf(
           "LOAD read %0d beats: %0d outside the image at %h, %0d twice, %0d of %0d image beats",
           total, outside, model, twice, beats.num(), ModelImageBytes / 32));
endfunction

task automatic spec_slot_word(int unsigned slot, cgn_slot_state_e state, bit verified,
                              cgn_load_result_e result, string when);
  logic [31:0] data;
  host.slot_status(slot, data);
  tb_check(data[1:0] == state && data[2] == verified && data[6:4] == result, $sformatf(
           "slot %0d %s: state %0d verified %0d load result %0d, expected %s, %0d, %s", slot, when,
           data[1:0], data[2], data[6:4], state.name(), verified, result.name()));
endtask

task automatic test_reverify();
  cgn_load_result_e result;
  cgn_tb_chunk      chunk;
  longint unsigned  model = model_addr(1);
  longint unsigned  weights;
  longint unsigned  since;
  int unsigned      word;

  start();
  bring_up(0, 0, seed);
  if (!build_net(1, 0, seed + 1)) begin
    tb_fail("cannot build network kind 0");
    return;
  end
  weights = slot_weight_addr(1);
  host.wr(RegEventEn, 0);

  // LOAD from a SLOT_MODEL_LO with its unused low bits set
  dram.ax_log.delete();
  dram.log_enable = 1;
  since = vif.cycle;
  host.wr(RegSlotModelLo, model[31:0] | 32'h1F);
  host.wr(RegSlotModelHi, 32'(model[39:32]));
  host.expect_reg(RegSlotModelLo, model[31:0], '1, "SLOT_MODEL_LO with bits 4:0 written");
  host.expect_slot_cmd(SlotCmdLoad, 1, CmdResultOk);
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("LOAD ended %s", result.name()));
  spec_check_load_reads(since, model);
  host.expect_slot_cmd(SlotCmdLoad, 1, CmdResultRefused);

  // First VERIFY passes, reading on ID 4 alone while no chunk runs
  host.wr(RegEvents, 32'h3F);
  dram.ax_log.delete();
  since = vif.cycle;
  host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultOk);
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("first VERIFY ended %s", result.name()));
  begin
    int unsigned load_reads = 0;
    int unsigned other = 0;
    foreach (dram.ax_log[i]) begin
      if (dram.ax_log[i].cycle < since) continue;
      if (!dram.ax_log[i].write && dram.ax_log[i].id == axi_id_t'(AxiIdLoad)) load_reads++;
      else other++;
    end
    tb_check(load_reads > 0 && other == 0, $sformatf(
             "VERIFY with the block otherwise idle: %0d reads on ID 4, %0d other bursts", load_reads, other));
  end
  spec_slot_word(1, SlotLoading, 1, LoadResultOk, "after the first VERIFY");
  host.expect_reg(RegEvents, 32'h8, 32'h8, "EVENTS.SLOT_DONE after the first VERIFY");

  // Second VERIFY on a corrupted weight image, slowed so that it is seen running
  word = cgn_dram_read32(weights);
  cgn_dram_write32(weights, word ^ 32'h0000_0100);
  dram.fixed_latency = 1500;
  dram.set_fixed(1);
  host.wr(RegEvents, 32'h3F);
  host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultOk);
  spec_slot_word(1, SlotLoading, 0, LoadResultRunning, "while the second VERIFY runs");
  host.expect_slot_cmd(SlotCmdActivate, 1, CmdResultRefused);
  host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultBusy);
  host.expect_reg(RegEvents, 32'h0, 32'h8, "EVENTS.SLOT_DONE while the VERIFY runs");
  host.wait_load(1, result);
  dram.set_fixed(0);
  tb_check(result == LoadResultCrc, $sformatf("VERIFY of a corrupted weight image ended %s", result.name()));
  spec_slot_word(1, SlotLoading, 0, LoadResultCrc, "after the failed VERIFY");
  host.expect_reg(RegEvents, 32'h8, 32'h8, "EVENTS.SLOT_DONE after a VERIFY that ended CRC");
  host.expect_slot_cmd(SlotCmdActivate, 1, CmdResultRefused);
  submit(make_desc(1, 100, 0), chunk);
  drain();

  // Image restored, the same loaded slot verifies again without a LOAD
  cgn_dram_write32(weights, word);
  host.expect_slot_cmd(SlotCmdVerify, 1, CmdResultOk);
  host.wait_load(1, result);
  tb_check(result == LoadResultOk, $sformatf("VERIFY after the repair ended %s", result.name()));
  spec_slot_word(1, SlotLoading, 1, LoadResultOk, "after the repeated VERIFY");
  host.expect_slot_cmd(SlotCmdActivate, 1, CmdResultOk);
  sb.slot_loaded(1, model);
  submit(make_desc(1, $urandom_range(max_samples(1), 64), 0), chunk);
  submit(make_desc(0, 200, 4), chunk);
  drain();
  dram.log_enable = 0;

  // A VERIFY that ends PROGRAM raises SLOT_DONE as well
  for (int unsigned b = 0; b < ModelImageBytes / 32; b++) begin
    bit [255:0] beat;
    cgn_dram_read_beat(model + 64'(32 * b), beat);
    cgn_dram_write_beat(model_addr(2) + 64'(32 * b), beat, '1);
  end
  begin
    bit             [255:0] beat;
    cgn_model_hdr_t         header;
    cgn_dram_read_beat(model_addr(2), beat);
    header        = beat;
    header.layers = 8'(cfg.MaxLayers + 1);
    cgn_dram_write_beat(model_addr(2), 256'(header), '1);
  end
  host.start_load(2, model_addr(2));
  host.wait_load(2, result);
  tb_check(result == LoadResultOk, $sformatf("LOAD of the image with too many layers ended %s", result.name()));
  host.wr(RegEvents, 32'h3F);
  host.expect_slot_cmd(SlotCmdVerify, 2, CmdResultOk);
  host.wait_load(2, result);
  tb_check(result == LoadResultProgram, $sformatf("VERIFY of %0d layers ended %s", cfg.MaxLayers + 1,
                                                  result.name()));
  host.expect_reg(RegEvents, 32'h8, 32'h8, "EVENTS.SLOT_DONE after a VERIFY that ended PROGRAM");
  host.expect_slot_cmd(SlotCmdErase, 2, CmdResultOk);
  final_checks();
endtask

// -----------------------------------------------------------------------------
// array_counters
// -----------------------------------------------------------------------------
// Vectors that enter the array for one chunk: one per output step of every pass, and one pass
// per output group and row group of every time block.
function void spec_expected_vectors(int unsigned slot, int unsigned samples, output longint unsigned strided,
                                    output longint unsigned pointwise, output bit has_dwpw);
  bit             [255:0] beat;
  cgn_model_hdr_t         header;
  longint unsigned        steps = samples;
  cgn_dram_read_beat(model_addr(slot), beat);
  header    = beat;
  strided   = 0;
  pointwise = 0;
  has_dwpw  = 0;
  for (int unsigned l = 0; l < 32'(header.layers); l++) begin
    cgn_layer_t      layer  = program_layer(slot, l);
    int unsigned     stride = (layer.op == OpDwpw) ? 1 : 32'(layer.stride);
    longint unsigned vectors;
    steps   = (steps + 64'(stride) - 1) / 64'(stride);
    vectors = steps * 64'((32'(layer.cout) + cfg.ArrayDim - 1) / cfg.ArrayDim) * 64'(row_groups(layer));
    if (stride > 1) strided += vectors;
    if (layer.op == OpDwpw || layer.kernel == 1) pointwise += vectors;
    if (layer.op == OpDwpw) has_dwpw = 1;
  end
endfunction

// Weight reads (ID 2) must lie in a layer's tiles and parameter reads (ID 3) in a layer's
// parameter block.
function void spec_check_weight_ids(int unsigned slot, longint unsigned since, string what);
  bit              [255:0] beat;
  cgn_model_hdr_t          header;
  longint unsigned         base = slot_weight_addr(slot);
  int unsigned             stray = 0;
  int unsigned             seen[2] = '{0, 0};
  cgn_dram_read_beat(model_addr(slot), beat);
  header = beat;
  foreach (dram.ax_log[i]) begin
    longint unsigned first = dram.ax_log[i].addr;
    longint unsigned last = first + (64'(dram.ax_log[i].len) + 1) * 64'(BeatBytes);
    bit              covered = 0;
    if (dram.ax_log[i].write || dram.ax_log[i].cycle < since) continue;
    if (dram.ax_log[i].id != axi_id_t'(AxiIdWeight) && dram.ax_log[i].id != axi_id_t'(AxiIdParam)) continue;
    for (int unsigned l = 0; l < 32'(header.layers); l++) begin
      cgn_layer_t      layer = program_layer(slot, l);
      longint unsigned lo;
      longint unsigned hi;
      if (dram.ax_log[i].id == axi_id_t'(AxiIdWeight)) begin
        lo = base + longint'(layer.tile_off);
        hi = lo + 64'((32'(layer.cout) + cfg.ArrayDim - 1) / cfg.ArrayDim * row_groups(layer) *
                      cfg.ArrayDim * cfg.ArrayDim);
      end else begin
        lo = base + longint'(layer.param_off);
        hi = lo + 64'd8448;
      end
      if (first >= lo && last <= hi) covered = 1;
    end
    seen[dram.ax_log[i].id == axi_id_t'(AxiIdParam)]++;
    if (!covered) begin
      stray++;
      tb_info($sformatf("    ID %0d read at %h, %0d beats, outside every layer's %s", dram.ax_log[i].id, first,
                        dram.ax_log[i].len + 1, dram.ax_log[i].id == axi_id_t'(AxiIdParam) ? "parameter block" : "tiles"));
    end
  end
  tb_check(stray == 0 && seen[0] > 0 && seen[1] > 0, $sformatf(
           "%s: %0d weight and %0d parameter reads, %0d outside the areas of their ID", what, seen[0], seen[1], stray));
endfunction

// The result writes of one chunk come from one lane, so they carry one ID, 8 or 9.
bit spec_lane_seen[2];

function void spec_check_result_ids(cgn_desc_t descs[$], longint unsigned since);
  foreach (descs[d]) begin
    longint unsigned area = longint'(descs[d].result_addr);
    bit              ids[int];
    foreach (dram.ax_log[i]) begin
      if (!dram.ax_log[i].write || dram.ax_log[i].cycle < since) continue;
      if (dram.ax_log[i].addr < area || dram.ax_log[i].addr >= area + 64'(ResultAreaBytes)) continue;
      ids[int'(dram.ax_log[i].id)] = 1;
    end
    tb_check(ids.num() == 1 && (ids.exists(AxiIdResult0) || ids.exists(AxiIdResult1)), $sformatf(
             "chunk %h wrote its result area with %0d IDs (%s)", descs[d].tag, ids.num(),
             ids.exists(AxiIdResult0) && ids.exists(AxiIdResult1) ? "8 and 9" : "not 8 or 9 alone"));
    if (ids.exists(AxiIdResult0)) spec_lane_seen[0] = 1;
    if (ids.exists(AxiIdResult1)) spec_lane_seen[1] = 1;
  end
endfunction

task automatic spec_counter_phase(int unsigned slot, int unsigned chunks, output longint unsigned seen_strided,
                                  output longint unsigned seen_pointwise);
  cgn_desc_t              descs   [$];
  logic            [31:0] value   [NumCounters];
  logic            [31:0] later   [NumCounters];
  longint unsigned        strided = 0;
  longint unsigned        pointwise = 0;
  longint unsigned        cleared;
  longint unsigned        elapsed;
  bit                     has_dwpw = 0;
  string                  what = $sformatf("slot %0d, %0d chunk%s", slot, chunks, chunks == 1 ? "" : "s");

  for (int unsigned i = 0; i < chunks; i++) begin
    longint unsigned s;
    longint unsigned p;
    bit              d;
    descs.push_back(make_desc(slot, (i == 0) ? max_samples(slot) : $urandom_range(max_samples(slot), 1), i % 5));
    spec_expected_vectors(slot, 32'(descs[i].samples), s, p, d);
    strided   += s;
    pointwise += p;
    has_dwpw  |= d;
  end
  wait_idle();
  dram.ax_log.delete();
  dram.log_enable = 1;
  host.wr(RegCounterClear, 32'h3E00);
  cleared = vif.cycle;
  stream(descs);
  wait_idle();
  elapsed = vif.cycle - cleared;
  dram.log_enable = 0;
  spec_check_weight_ids(slot, cleared, what);
  spec_check_result_ids(descs, cleared);
  for (int unsigned i = 0; i < NumCounters; i++) host.counter(i, value[i]);
  tb_info($sformatf("%s: STRIDED %0d of %0d cycles (expected %0d vectors), PW %0d of %0d (expected %0d), DW_WAIT %0d",
                    what, value[CntStridedBusy], value[CntStridedCycles], strided, value[CntPwBusy],
                    value[CntPwCycles], pointwise, value[CntDwWait]));

  tb_check(64'(value[CntStridedBusy]) == strided, $sformatf(
           "%s: STRIDED_BUSY %0d, the layers' strided passes take %0d vectors", what, value[CntStridedBusy], strided));
  tb_check(64'(value[CntPwBusy]) == pointwise, $sformatf(
           "%s: PW_BUSY %0d, the layers' pointwise passes take %0d vectors", what, value[CntPwBusy], pointwise));
  tb_check(value[CntStridedCycles] >= value[CntStridedBusy] && 64'(value[CntStridedCycles]) <= elapsed &&
           ((strided == 0) == (value[CntStridedCycles] == 0)), $sformatf(
           "%s: STRIDED_CYCLES %0d with %0d busy over %0d cycles", what, value[CntStridedCycles],
           value[CntStridedBusy], elapsed));
  tb_check(value[CntPwCycles] >= value[CntPwBusy] && 64'(value[CntPwCycles]) <= elapsed &&
           ((pointwise == 0) == (value[CntPwCycles] == 0)), $sformatf(
           "%s: PW_CYCLES %0d with %0d busy over %0d cycles", what, value[CntPwCycles], value[CntPwBusy], elapsed));
  tb_check(has_dwpw || value[CntDwWait] == 0, $sformatf(
           "%s: DW_WAIT %0d on a program without DWPW layers", what, value[CntDwWait]));

  // Nothing counts while idle
  host.wait_cycles(3000);
  for (int unsigned i = CntStridedCycles; i <= CntDwWait; i++) begin
    host.counter(i, later[i]);
    tb_check(later[i] == value[i], $sformatf("%s: counter %0d moved from %0d to %0d while idle", what, i,
                                             value[i], later[i]));
  end
  seen_strided   = strided;
  seen_pointwise = pointwise;
endtask

// Layer shapes of a slot, for the log of a failed count
function void spec_show_layers(int unsigned slot);
  bit             [255:0] beat;
  cgn_model_hdr_t         header;
  cgn_dram_read_beat(model_addr(slot), beat);
  header = beat;
  for (int unsigned l = 0; l < 32'(header.layers); l++) begin
    cgn_layer_t layer = program_layer(slot, l);
    tb_info($sformatf("  slot %0d layer %0d: %s kernel %0d stride %0d dilation %0d cin %0d cout %0d, %0d row groups",
                      slot, l, layer.op == OpDwpw ? "DWPW" : "CONV", layer.kernel, layer.stride, layer.dilation,
                      layer.cin, layer.cout, row_groups(layer)));
  end
endfunction

task automatic test_array_counters();
  longint unsigned strided;
  longint unsigned pointwise;
  longint unsigned any_strided = 0;
  longint unsigned any_pointwise = 0;
  int              kinds[3] = '{0, 10, 7};
  spec_lane_seen = '{0, 0};
  start();
  foreach (kinds[k]) bring_up(k, kinds[k], seed + k);

  // One chunk alone, then three chunks back to back
  foreach (kinds[k]) begin
    spec_show_layers(k);
    spec_counter_phase(k, 1, strided, pointwise);
    spec_counter_phase(k, 3, strided, pointwise);
    any_strided   += strided;
    any_pointwise += pointwise;
  end
  tb_check(any_strided > 0 && any_pointwise > 0, "no strided or no pointwise layer among the programs");
  tb_check(spec_lane_seen[0] && spec_lane_seen[1], "result writes did not use both IDs 8 and 9");
  final_checks();
endtask

// -----------------------------------------------------------------------------
// ring_unset
// -----------------------------------------------------------------------------
task automatic spec_ring_refused(string when);
  host.wr(RegSqSize, 8, AxiRespSlverr);
  host.wr(RegSqBaseLo, 32'h0004_0000, AxiRespSlverr);
  host.wr(RegCqSize, 8, AxiRespSlverr);
  host.wr(RegCqBaseHi, 32'h3, AxiRespSlverr);
  host.expect_reg(RegSqSize, 0, 32'hFFFF, {"SQ_SIZE after refused writes ", when});
  host.expect_reg(RegSqBaseLo, 0, '1, {"SQ_BASE_LO after refused writes ", when});
  host.expect_reg(RegCqSize, 0, 32'hFFFF, {"CQ_SIZE after refused writes ", when});
  host.expect_reg(RegCqBaseHi, 0, '1, {"CQ_BASE_HI after refused writes ", when});
endtask

task automatic test_ring_unset();
  cgn_load_result_e result;
  cgn_desc_t        desc;
  cgn_tb_chunk      chunk;
  logic      [31:0] data;

  apply_reset();
  check_reset_values();

  // Rings of size zero take no index, and an enabled block with them stays quiet
  host.wr(RegSqTail, 0, AxiRespSlverr);
  host.wr(RegSqTail, 1, AxiRespSlverr);
  host.wr(RegCqHead, 0, AxiRespSlverr);
  host.expect_reg(RegSqTail, 0, 32'hFFFF, "SQ_TAIL after writes with SQ_SIZE 0");
  host.expect_reg(RegCqHead, 0, 32'hFFFF, "CQ_HEAD after a write with CQ_SIZE 0");
  desc = make_desc(0, 100, 0);
  cgn_dram_write_beat(0, desc, '1);
  dram.ax_log.delete();
  dram.log_enable = 1;
  host.enable(1);
  host.wait_cycles(4000);
  tb_check(dram.ax_log.size() == 0, $sformatf("%0d AXI bursts with both rings of size 0", dram.ax_log.size()));
  host.expect_reg(RegSqHead, 0, 32'hFFFF, "SQ_HEAD with SQ_SIZE 0");
  host.expect_reg(RegCqTail, 0, 32'hFFFF, "CQ_TAIL with CQ_SIZE 0");
  host.expect_reg(RegStatus, 32'h1, 32'h7, "STATUS enabled with rings of size 0");
  host.expect_reg(RegEvents, 0, 32'h3F, "EVENTS with rings of size 0");
  spec_ring_refused("while enabled and idle");
  host.enable(0);

  // A LOAD or VERIFY keeps the block from its clean point
  if (!build_net(0, 0, seed)) begin
    tb_fail("cannot build network kind 0");
    return;
  end
  dram.fixed_latency = 1500;
  dram.set_fixed(1);
  host.start_load(0, model_addr(0));
  host.expect_reg(RegStatus, 32'h4, 32'h5, "STATUS while a LOAD runs with ENABLE clear");
  spec_ring_refused("while a LOAD runs");
  host.wait_load(0, result);
  tb_check(result == LoadResultOk, $sformatf("LOAD ended %s", result.name()));
  host.expect_slot_cmd(SlotCmdVerify, 0, CmdResultOk);
  host.expect_reg(RegStatus, 32'h4, 32'h5, "STATUS while a VERIFY runs with ENABLE clear");
  spec_ring_refused("while a VERIFY runs");
  host.wait_load(0, result);
  tb_check(result == LoadResultOk, $sformatf("VERIFY ended %s", result.name()));
  dram.set_fixed(0);
  spec_wait_status(0, 1, 20000, "after the VERIFY");
  host.rd(RegStatus, data);
  tb_check(data[2] == 0, "STATUS.LOAD_BUSY after the VERIFY ended");

  // At the clean point the rings are taken, and a chunk runs
  host.setup_rings(SqBase, 16, CqBase, 16);
  host.expect_reg(RegSqSize, 16, 32'hFFFF, "SQ_SIZE at the clean point");
  host.wr(RegSqTail, 0);
  host.enable(1);
  host.expect_slot_cmd(SlotCmdActivate, 0, CmdResultOk);
  sb.slot_loaded(0, model_addr(0));
  submit(make_desc(0, $urandom_range(max_samples(0), 32), 0), chunk);
  drain();
  dram.log_enable = 0;
  final_checks();
endtask
