// =============================================================================
// cgn_tb_tests_churn.svh
// Random and slot churn tests
// =============================================================================

// -----------------------------------------------------------------------------
// Address plan of the image variants
// -----------------------------------------------------------------------------
localparam longint unsigned VariantBase   = 64'h00_0180_0000;
localparam longint unsigned VariantStride = 64'h00_0000_2000;
localparam longint unsigned PoisonBase    = 64'h00_0900_0000;
localparam longint unsigned PoisonBytes   = 64'h00_0010_0000;
localparam longint unsigned ForeverCycle  = 64'hFFFF_FFFF_FFFF_FFFF;

typedef struct {
  longint unsigned first;
  longint unsigned last;
} period_t;

cgn_tb_slot_model slots;
period_t          valid_period    [4][$];
int unsigned      net_kind        [4];
int unsigned      last_post_slot;
bit               stream_done;
bit               trace;
bit               polling;

// -----------------------------------------------------------------------------
// random
// -----------------------------------------------------------------------------
task automatic test_random();
  cgn_tb_rand_dram  dram_knobs  = new();
  cgn_tb_rand_rings rings       = new();
  cgn_tb_rand_regs  regs        = new();
  cgn_tb_rand_desc  pick        = new();
  int               kinds       [$] = '{0, 1, 3, 4, 5};
  int unsigned      chunks = 12;
  int unsigned      batches = 3;
  void'($value$plusargs("chunks=%d", chunks));

  if (dram_knobs.randomize() == 0 || rings.randomize() == 0) tb_fail("randomize of the DRAM or ring knobs");
  dram_knobs.apply(dram);
  lite.max_delay = $urandom_range(6, 0);
  start(rings.sq_entries, rings.cq_entries);
  for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
    int kind = kinds[$urandom_range(kinds.size()-1, 0)];
    if (build_net(s, kind, seed + s)) begin
      host.bring_up(s, model_addr(s));
      sb.slot_loaded(s, model_addr(s));
    end
  end

  regs.max_beam    = cfg.MaxBeam;
  pick.num_slots   = cfg.NumSlots;
  pick.max_samples = cfg.MaxSamples;
  for (int unsigned b = 0; b < batches; b++) begin
    random_regs(regs);
    pick.loaded_mask = '0;
    for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
      pick.loaded_mask[s] = (sb.slot_state[s] == SlotValid);
      pick.slot_limit[s]  = max_samples(s);
    end
    for (int unsigned i = 0; i < chunks / batches; i++) begin
      cgn_desc_t   desc;
      cgn_tb_chunk chunk;
      int unsigned count;
      bit          faulty;
      if (pick.randomize() == 0) tb_fail("randomize of a descriptor");
      desc = make_desc(pick.slot, pick.samples, 32'(pick.pattern));
      pick.apply(desc);

      // A sample read error, set before the doorbell, turns a chunk that would pass into BUS.
      faulty = (pick.fault != FaultNone) && (sb.predict_status(desc) == StatusOk);
      if (faulty) dram.add_error(desc.sample_addr + 64'(32 * pick.fault_beat), 32, 1, 0, pick.fault_resp());
      while (host.sq_full()) begin
        host.wait_cycles(poll_interval);
        poll(count);
        host.refresh_sq_head();
      end
      submit(desc, chunk);
      chunk.expect_bus = faulty;
      poll(count);
    end
    drain();
  end
  final_checks();
endtask

// Staged values, checked for SLVERR when out of range and made active by COMMIT
task automatic random_regs(cgn_tb_rand_regs regs);
  int unsigned new_beam  = beam;
  int unsigned new_floor = mad_floor;
  if (regs.randomize() == 0) tb_fail("randomize of the register writes");
  host.wr(RegBeamWidth, 32'(regs.beam), regs.beam_ok() ? AxiRespOkay : AxiRespSlverr);
  host.wr(RegMadFloor, 32'(regs.mad_floor), regs.floor_ok() ? AxiRespOkay : AxiRespSlverr);
  foreach (regs.offsets[i]) host.wr(regs.offsets[i], regs.values[i]);
  if (regs.beam_ok()) new_beam = 32'(regs.beam);
  if (regs.floor_ok()) new_floor = 32'(regs.mad_floor);
  host.expect_reg(RegBeamWidth, new_beam, 32'h3F, "BEAM_WIDTH");
  if (regs.commit) begin
    host.wr(RegCommit, 1);
    beam      = new_beam;
    mad_floor = new_floor;
  end
  host.expect_reg(RegBeamActive, beam, 32'h3F, "BEAM_WIDTH_ACTIVE");
  host.expect_reg(RegMadActive, mad_floor, 32'hFFFF, "MAD_FLOOR_ACTIVE");
  tb_info($sformatf("beam %0d, MAD floor %0d", beam, mad_floor));
endtask

// -----------------------------------------------------------------------------
// Slot images
// -----------------------------------------------------------------------------
function longint unsigned image_addr(int unsigned slot, cgn_image_kind_e kind);
  if (kind == ImageGood) return model_addr(slot);
  return VariantBase + ModelStride * 64'(slot) + VariantStride * 64'(kind);
endfunction

// The good image stays in place for the whole test, so predictions never depend on timing.
task automatic churn_images(int unsigned slot, int kind);
  if (!build_net(slot, kind, seed + slot)) begin
    tb_fail($sformatf("network kind %0d does not fit", kind));
    return;
  end
  sb.slot_loaded(slot, model_addr(slot));
  for (int k = 1; k < NumImageKinds; k++) begin
    longint unsigned from = model_addr(slot);
    longint unsigned to = image_addr(slot, cgn_image_kind_e'(k));
    bit [255:0] beat;
    logic [31:0] word;
    for (int unsigned b = 0; b < ModelImageBytes / 32; b++) begin
      cgn_dram_read_beat(from + 64'(32 * b), beat);
      cgn_dram_write_beat(to + 64'(32 * b), beat, '1);
    end
    case (cgn_image_kind_e'(k))
      ImageBadProgCrc: begin
        longint unsigned at = to + 64'(ModelQualOffset + 4 * $urandom_range(63, 0));
        word = cgn_dram_read32(at);
        cgn_dram_write32(at, word ^ (32'h1 << $urandom_range(31, 0)));
      end
      ImageBadWgtCrc: cgn_dram_write32(to + 12, cgn_dram_read32(to + 12) ^ 32'h0000_0100);
      ImageBadDim: cgn_dram_write32(to + 4, cgn_dram_read32(to + 4) ^ 32'h0000_8000);
      ImageLoadSlverr: dram.add_error(to + 64'(32 * $urandom_range(40, 0)), 32, 1, 0, AxiRespSlverr);
      ImageLoadDecerr: dram.add_error(to + 64'(32 * $urandom_range(40, 0)), 32, 1, 0, AxiRespDecerr);
      ImageVerifyBus: begin
        longint unsigned poison = PoisonBase + PoisonBytes * 64'(slot);
        cgn_dram_write32(to + 24, poison[31:0]);
        cgn_dram_write32(to + 28, 32'(poison[63:32]));
        dram.add_error(poison + 64'(32 * $urandom_range(15, 0)), 32, 1, 0,
                       $urandom_range(1, 0) ? AxiRespSlverr : AxiRespDecerr);
      end
      default: ;
    endcase
  end
endtask

// -----------------------------------------------------------------------------
// VALID periods from the accepted commands
// -----------------------------------------------------------------------------
function bit valid_at(int unsigned slot, longint unsigned cycle);
  foreach (valid_period[slot][i]) begin
    if (valid_period[slot][i].first <= cycle && cycle < valid_period[slot][i].last) return 1;
  end
  return 0;
endfunction

// ACTIVATE may take 8 cycles to make the slot VALID.
function bit valid_throughout(int unsigned slot, longint unsigned first, longint unsigned last);
  foreach (valid_period[slot][i]) begin
    if (valid_period[slot][i].first + 8 <= first && last < valid_period[slot][i].last) return 1;
  end
  return 0;
endfunction

function bit valid_never(int unsigned slot, longint unsigned first, longint unsigned last);
  foreach (valid_period[slot][i]) begin
    if (valid_period[slot][i].first <= last && first < valid_period[slot][i].last) return 0;
  end
  return 1;
endfunction

function void close_period(int unsigned slot, longint unsigned cycle);
  int last = valid_period[slot].size() - 1;
  if (last >= 0 && valid_period[slot][last].last == ForeverCycle) begin
    valid_period[slot][last].last = cycle;
  end
endfunction

// -----------------------------------------------------------------------------
// Slot commands checked against the slot model
// -----------------------------------------------------------------------------
task automatic churn_sync();
  logic [31:0] data;
  for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
    cgn_slot_state_e prior = slots.state[s];
    string error;
    host.slot_status(s, data);
    error = slots.observe(s, data);
    if (error != "") begin
      tb_fail(error);
      adopt_status(s, data);
    end else begin
      tb_pass();
    end
    if (prior == SlotRetiring && slots.state[s] == SlotEmpty) check_refs_released(s);
  end
endtask

// Continues from what the block shows after a mismatch, so one fault is reported once.
function void adopt_status(int unsigned s, logic [31:0] data);
  slots.state[s]        = cgn_slot_state_e'(data[1:0]);
  slots.verified[s]     = data[2];
  slots.result[s]       = cgn_load_result_e'(data[6:4]);
  slots.result_known[s] = 1;
  slots.running[s]      = (slots.result[s] == LoadResultRunning);
  slots.aborting[s]     = 0;
  slots.may_verify[s]   = (slots.state[s] == SlotLoading && slots.result[s] == LoadResultOk);
  if (slots.state[s] != SlotValid) close_period(s, vif.cycle);
endfunction

// A slot drained to EMPTY has written the completion of every chunk that held it.
function void check_refs_released(int unsigned slot);
  foreach (sb.pending[i]) begin
    cgn_desc_t desc = sb.pending[i].desc;
    if (32'(desc.slot) == slot && acquire_cycle.exists(desc.tag)) begin
      // Ring position from the posting order, because the poll may be between its steps
      int unsigned seq = sb.pending[i].seq;
      int unsigned index = seq % host.cq_size;
      bit phase = ((seq / host.cq_size) % 2) == 0;
      bit [255:0] beat;
      cgn_cpl_t cpl;
      cgn_dram_read_beat(host.cq_base + 64'(32 * index), beat);
      cpl = beat;
      tb_check(cpl.flags[CplFlagPhase] == phase && cpl.tag == desc.tag, $sformatf(
               "slot %0d EMPTY while chunk %h, which holds it since cycle %0d, has no completion at ring index %0d",
               slot, desc.tag, acquire_cycle[desc.tag], index));
    end
  end
endfunction

task automatic churn_cmd(int unsigned code, int unsigned slot, cgn_image_kind_e kind,
                         bit sync_before, output cgn_cmd_result_e result);
  logic             [31:0] data;
  longint unsigned         issued;
  longint unsigned         cmd_cycle;
  bit                      seen;
  cgn_tb_slot_model        hyp       [4];
  int                      chosen;
  string                   name;

  if (sync_before) churn_sync();
  if (code == SlotCmdLoad && slot < cfg.NumSlots) begin
    longint unsigned addr = image_addr(slot, kind);
    host.wr(RegSlotModelLo, addr[31:0]);
    host.wr(RegSlotModelHi, 32'(addr[39:32]));
  end
  issued = vif.cycle;
  host.wr(RegSlotCmd, {16'h0, 8'(slot), 5'h0, 3'(code)});
  do begin
    host.rd(RegSlotCmdResult, data);
  end while (data[31]);
  result = cgn_cmd_result_e'(data[1:0]);

  // A LOAD or VERIFY may end, and a RETIRING slot may drain, while the command travels.
  hyp[0] = slots.copy();
  hyp[1] = slots.copy();
  if (slot < cfg.NumSlots) hyp[1].settle_slot(slot);
  hyp[2] = slots.copy();
  hyp[2].settle_engine();
  hyp[3] = hyp[1].copy();
  hyp[3].settle_engine();
  chosen = -1;
  for (int h = 0; h < 4; h++) begin
    if (hyp[h].predict(code, slot) == result) begin
      chosen = h;
      break;
    end
  end
  begin
    cgn_slot_cmd_e op = cgn_slot_cmd_e'(code);
    name = (code >= 1 && code <= 5) ? op.name() : $sformatf("code %0d", code);
  end
  if (chosen < 0) begin
    cgn_cmd_result_e expected = slots.predict(code, slot);
    tb_fail($sformatf("slot command %s on slot %0d (image kind %0d): result %s, model expects %s",
                      name, slot, kind, result.name(), expected.name()));
    if (result == CmdResultRefused) slots.refused++;
    if (result == CmdResultBusy) slots.busy++;
    if (result == CmdResultRange) slots.range++;
  end else begin
    tb_pass();
    slots = hyp[chosen];
    slots.apply(code, slot, result, kind);
  end

  // Cycle at which the command reached the slot table
  seen = 0;
  for (int i = slot_cmd_log.size() - 1; i >= 0; i--) begin
    if (slot_cmd_log[i].cycle >= issued && slot_cmd_log[i].slot == slot) begin
      cmd_cycle = slot_cmd_log[i].cycle;
      seen      = 1;
      break;
    end
  end
  if (trace) begin
    tb_info($sformatf("slot command %s on slot %0d (image kind %0d): %s at cycle %0d", name, slot,
                      kind, result.name(), seen ? cmd_cycle : 0));
  end
  if (result == CmdResultOk) begin
    if (!seen) begin
      tb_fail($sformatf("accepted %s on slot %0d never reached the slot table", name, slot));
      cmd_cycle = vif.cycle;
    end
    if (code == SlotCmdActivate) valid_period[slot].push_back('{cmd_cycle, ForeverCycle});
    if (code == SlotCmdRetire || code == SlotCmdErase) close_period(slot, cmd_cycle);
  end
  churn_sync();
endtask

task automatic churn_wait_engine(int unsigned timeout = 2000000);
  longint unsigned limit = vif.cycle + timeout;
  while (slots.engine_busy() && vif.cycle < limit) begin
    host.wait_cycles(64);
    churn_poll();
    churn_sync();
  end
  tb_check(!slots.engine_busy(), "LOAD or VERIFY never ended");
endtask

task automatic churn_wait_empty(int unsigned slot, int unsigned timeout = 2000000);
  longint unsigned limit = vif.cycle + timeout;
  while (slots.state[slot] != SlotEmpty && vif.cycle < limit) begin
    host.wait_cycles(64);
    churn_poll();
    churn_sync();
  end
  tb_check(slots.state[slot] == SlotEmpty, $sformatf("slot %0d never became EMPTY", slot));
endtask

task automatic churn_expect_cmd(int unsigned code, int unsigned slot, cgn_image_kind_e kind,
                                cgn_cmd_result_e expected);
  cgn_cmd_result_e result;
  churn_cmd(code, slot, kind, 1, result);
  tb_check(result == expected, $sformatf("slot command %0d on slot %0d: %s, expected %s", code,
                                         slot, result.name(), expected.name()));
endtask

// LOAD, VERIFY and ACTIVATE of the good image, from any state
task automatic churn_bring_up(int unsigned slot);
  if (slots.state[slot] != SlotEmpty) begin
    churn_expect_cmd(SlotCmdErase, slot, ImageGood, CmdResultOk);
    churn_wait_empty(slot);
  end
  churn_wait_engine();
  churn_expect_cmd(SlotCmdLoad, slot, ImageGood, CmdResultOk);
  churn_wait_engine();
  churn_expect_cmd(SlotCmdVerify, slot, ImageGood, CmdResultOk);
  churn_wait_engine();
  churn_expect_cmd(SlotCmdActivate, slot, ImageGood, CmdResultOk);
endtask

// Every failing image once, on one slot, while the others serve chunks
task automatic churn_bad_images(int unsigned slot);
  cgn_image_kind_e kinds[$] = '{ImageLoadSlverr, ImageLoadDecerr, ImageBadProgCrc, ImageBadWgtCrc,
                                ImageBadDim, ImageVerifyBus};
  kinds.shuffle();
  foreach (kinds[i]) begin
    if (slots.state[slot] != SlotEmpty) begin
      churn_expect_cmd(SlotCmdErase, slot, ImageGood, CmdResultOk);
      churn_wait_empty(slot);
    end
    churn_wait_engine();
    churn_expect_cmd(SlotCmdLoad, slot, kinds[i], CmdResultOk);
    churn_wait_engine();
    if (slots.load_outcome(kinds[i]) == LoadResultOk) begin
      churn_expect_cmd(SlotCmdVerify, slot, kinds[i], CmdResultOk);
      churn_wait_engine();
    end else begin
      churn_expect_cmd(SlotCmdVerify, slot, kinds[i], CmdResultRefused);
    end
    churn_expect_cmd(SlotCmdActivate, slot, kinds[i], CmdResultRefused);
  end

  // ERASE during a LOAD, then during a VERIFY
  churn_expect_cmd(SlotCmdErase, slot, ImageGood, CmdResultOk);
  churn_wait_empty(slot);
  churn_wait_engine();
  churn_expect_cmd(SlotCmdLoad, slot, ImageGood, CmdResultOk);
  churn_expect_cmd(SlotCmdErase, slot, ImageGood, CmdResultOk);
  churn_wait_empty(slot);
  churn_wait_engine();
  churn_expect_cmd(SlotCmdLoad, slot, ImageGood, CmdResultOk);
  churn_wait_engine();
  churn_expect_cmd(SlotCmdVerify, slot, ImageGood, CmdResultOk);
  host.wait_cycles($urandom_range(200, 0));
  churn_expect_cmd(SlotCmdErase, slot, ImageGood, CmdResultOk);
  churn_wait_empty(slot);
  churn_bring_up(slot);
endtask

// -----------------------------------------------------------------------------
// Chunks whose outcome depends on the slot state at dispatch
// -----------------------------------------------------------------------------
function bit fails_first_check(cgn_desc_t desc);
  if (desc.flags != 0 || desc.reserved != 0) return 1;
  if (desc.samples == 0 || 32'(desc.samples) > cfg.MaxSamples) return 1;
  if (desc.sample_addr[4:0] != 0 || desc.result_addr[4:0] != 0) return 1;
  return desc.sample_addr[63:40] != 0 || desc.result_addr[63:40] != 0;
endfunction

task automatic churn_submit(cgn_desc_t desc);
  cgn_tb_chunk chunk;
  chunk = sb.add(desc, beam, mad_floor, vif.cycle);
  sb.mark_result_area(desc.result_addr);
  last_post_slot = 32'(desc.slot);
  host.post(desc);
endtask

// Sets the expected status from the dispatch record and the VALID periods.
function void churn_expect(cgn_tb_chunk chunk, cgn_cpl_t cpl);
  cgn_desc_t   desc = chunk.desc;
  int unsigned slot = 32'(desc.slot);
  if (fails_first_check(desc) || slot >= cfg.NumSlots) return;
  if (acquire_cycle.exists(desc.tag)) begin
    longint unsigned cycle = acquire_cycle[desc.tag];
    tb_check(dispatch_slot[desc.tag] == slot, $sformatf(
             "chunk %h of slot %0d dispatched on slot %0d", desc.tag, slot, dispatch_slot[desc.tag]));
    tb_check(valid_at(slot, cycle), $sformatf(
             "chunk %h took a reference on slot %0d at cycle %0d, outside a VALID period", desc.tag,
             slot, cycle));
    if (cpl.status == 8'(StatusOk)) begin
      tb_check(weight_reads.exists(desc.tag) && weight_reads[desc.tag] > 0 &&
               param_reads[desc.tag] > 0, $sformatf(
               "chunk %h completed OK without weight and parameter reads", desc.tag));
    end
    return;
  end
  if (valid_never(slot, chunk.post_cycle, vif.cycle)) begin
    chunk.expect_status = StatusSlot;
  end else if (!valid_throughout(slot, chunk.post_cycle, vif.cycle) &&
               cpl.status == 8'(StatusSlot)) begin
    chunk.expect_status = StatusSlot;
  end
endfunction

// Both processes poll, so a full completion ring never holds a reference; one poll runs at a time.
task automatic churn_poll();
  cgn_cpl_t    cpl;
  bit          found;
  int unsigned index;
  if (polling) return;
  polling = 1;
  do begin
    bit phase = host.cq_phase;
    host.poll_cpl(cpl, found, index);
    if (found) begin
      if (trace) begin
        tb_info($sformatf("completion tag %h slot %0d status %0d at ring index %0d", cpl.tag, cpl.slot,
                          cpl.status, index));
      end
      if (sb.pending.size() > 0) churn_expect(sb.pending[0], cpl);
      sb.check(cpl, index, phase, vif.cycle);
    end
  end while (found);
  polling = 0;
endtask

task automatic churn_drain(longint unsigned timeout = 0);
  longint unsigned limit = vif.cycle + ((timeout == 0) ? drain_timeout : timeout);
  while (sb.pending.size() > 0 && vif.cycle < limit) begin
    host.wait_cycles(poll_interval);
    churn_poll();
  end
  tb_check(sb.pending.size() == 0, $sformatf(
           "%0d descriptors without completion after the drain timeout", sb.pending.size()));
endtask

function cgn_tb_rand_desc churn_picker();
  cgn_tb_rand_desc pick = new();
  pick.num_slots   = cfg.NumSlots;
  pick.max_samples = cfg.MaxSamples;
  pick.loaded_mask = '0;
  for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
    pick.loaded_mask[s] = (slots.state[s] == SlotValid);
    pick.slot_limit[s]  = max_samples(s);
  end
  return pick;
endfunction

task automatic churn_stream(int unsigned count, int unsigned max_gap);
  for (int unsigned i = 0; i < count; i++) begin
    cgn_tb_rand_desc pick = churn_picker();
    cgn_desc_t       desc;
    if (pick.randomize() == 0) tb_fail("randomize of a descriptor");
    desc = make_desc(pick.slot, pick.samples, 32'(pick.pattern));
    pick.apply(desc);
    while (host.sq_full()) begin
      host.wait_cycles(poll_interval);
      churn_poll();
      host.refresh_sq_head();
    end
    churn_submit(desc);
    if (trace) tb_info($sformatf("posted tag %h slot %0d, %0d samples", desc.tag, desc.slot, desc.samples));
    churn_poll();
    host.wait_cycles($urandom_range(max_gap, 0));
  end
  stream_done = 1;
endtask

// Random commands until the stream ends; keeps two slots serving.
task automatic churn_commands(int unsigned count);
  cgn_tb_rand_slot_cmd cmd = new();
  cmd.num_slots = cfg.NumSlots;
  for (int unsigned i = 0; i < count && !stream_done; i++) begin
    cgn_cmd_result_e result;
    int unsigned     valid = 0;
    int unsigned     idle[$];
    if (cmd.randomize() == 0) tb_fail("randomize of a slot command");
    host.wait_cycles(cmd.gap);
    if (cmd.at_dispatch) cmd.slot = 8'(last_post_slot);
    churn_cmd(32'(cmd.code), 32'(cmd.slot), cmd.image, !cmd.at_dispatch, result);
    for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
      if (slots.state[s] == SlotValid) valid++;
      else idle.push_back(s);
    end
    if (valid < 2) churn_bring_up(idle[$urandom_range(idle.size() - 1, 0)]);
  end
endtask

// -----------------------------------------------------------------------------
// Slot commands in the cycle of a dispatch
// -----------------------------------------------------------------------------
task automatic churn_same_cycle();
  cgn_desc_t       desc;
  cgn_cmd_result_e result;
  longint unsigned t0;
  longint unsigned dispatch_delay;
  longint unsigned cmd_delay;
  int unsigned     index;
  int unsigned     codes[$] = '{SlotCmdActivate, SlotCmdLoad, SlotCmdVerify, SlotCmdRetire,
                                 SlotCmdErase};

  // Fixed DRAM latency and no host delays make the dispatch delay repeatable.
  dram.set_fixed(1);
  dram.fixed_latency = 24;
  lite.no_delay      = 1;
  churn_drain();
  if (slots.state[0] != SlotValid) churn_bring_up(0);
  host.wait_cycles(500);

  // The shortest of three delays, because a leftover fetch can delay one of them
  dispatch_delay = ForeverCycle;
  for (int i = 0; i < 3; i++) begin
    desc = make_desc(0, 64, 0);
    t0   = vif.cycle;
    churn_submit(desc);
    while (!acquire_cycle.exists(desc.tag) && vif.cycle < t0 + 100000) host.wait_cycles(1);
    if (acquire_cycle.exists(desc.tag) && acquire_cycle[desc.tag] - t0 < dispatch_delay) begin
      dispatch_delay = acquire_cycle[desc.tag] - t0;
    end
    churn_drain();
    host.wait_cycles(300);
  end
  if (dispatch_delay == ForeverCycle) dispatch_delay = 0;
  churn_sync();
  index = slot_cmd_log.size();
  t0 = vif.cycle;
  churn_cmd(SlotCmdActivate, 0, ImageGood, 0, result);
  cmd_delay = (slot_cmd_log.size() > index) ? slot_cmd_log[index].cycle - t0 : 0;
  tb_info($sformatf("dispatch %0d cycles after the doorbell, slot command %0d cycles after its write",
                    dispatch_delay, cmd_delay));
  tb_check(dispatch_delay > cmd_delay + 4, "dispatch delay too short to place a command beside it");

  foreach (codes[c]) begin
    for (int k = -3; k <= 3; k++) begin
      longint unsigned at;
      if (slots.state[0] != SlotValid) churn_bring_up(0);
      churn_drain();
      host.wait_cycles(300);
      desc = make_desc(0, 64, 0);
      t0   = vif.cycle;
      at   = t0 + dispatch_delay - cmd_delay + longint'(k);
      fork
        churn_submit(desc);
        begin
          while (vif.cycle < at) @(posedge vif.clk_i);
          churn_cmd(codes[c], 0, ImageGood, 0, result);
        end
      join
      churn_drain();
    end
  end
  tb_check(cmd_dispatch_hits > 0, "no slot command met a dispatch on its slot");
  tb_info($sformatf("slot command and dispatch on one slot in %0d cycles", cmd_dispatch_hits));
  dram.set_fixed(0);
  lite.no_delay = 0;
endtask

// -----------------------------------------------------------------------------
// slot_churn
// -----------------------------------------------------------------------------
task automatic test_slot_churn();
  cgn_tb_rand_dram dram_knobs = new();
  cgn_tb_rand_regs regs = new();
  cgn_desc_t       desc;
  logic     [31:0] data;
  int              kinds[$] = '{0, 5, 0, 5};
  int unsigned     chunks = 60;
  int unsigned     commands = 60;
  longint unsigned limit;
  void'($value$plusargs("chunks=%d", chunks));
  void'($value$plusargs("commands=%d", commands));

  slots = new(cfg.NumSlots);
  slot_logs_clear();
  trace = $test$plusargs("trace");
  if (dram_knobs.randomize() == 0) tb_fail("randomize of the DRAM knobs");
  dram_knobs.apply(dram);
  lite.max_delay = $urandom_range(4, 0);
  start($urandom_range(16, 4), $urandom_range(16, 4));

  // Two or three networks on four slots
  if ($urandom_range(1, 0) && build_net(2, 3, seed + 2)) kinds[2] = 3;
  foreach (kinds[s]) begin
    net_kind[s] = kinds[s];
    churn_images(s, kinds[s]);
  end
  for (int unsigned s = 0; s < cfg.NumSlots; s++) sb.slot_state[s] = SlotValid;
  regs.max_beam = cfg.MaxBeam;
  random_regs(regs);
  for (int unsigned s = 0; s < cfg.NumSlots; s++) churn_bring_up(s);

  // Failing images on slot 3 and random commands, while chunks stream on every slot
  stream_done = 0;
  fork
    churn_stream(chunks, 400);
    begin
      churn_bad_images(3);
      churn_commands(commands);
    end
  join
  churn_drain();
  churn_wait_engine();

  // RETIRE with chunks still in the ring
  if (slots.state[1] != SlotValid) churn_bring_up(1);
  host.enable(0);
  for (int i = 0; i < 3; i++) churn_submit(make_desc(1, $urandom_range(max_samples(1), 16), 0));
  churn_expect_cmd(SlotCmdRetire, 1, ImageGood, CmdResultOk);
  churn_wait_empty(1);
  host.enable(1);
  churn_drain();
  churn_bring_up(1);

  // RETIRE with chunks holding references
  if (slots.state[2] != SlotValid) churn_bring_up(2);
  for (int i = 0; i < 4; i++) begin
    desc = make_desc(2, max_samples(2), 0);
    churn_submit(desc);
  end
  limit = vif.cycle + 200000;
  while (!acquire_cycle.exists(desc.tag) && vif.cycle < limit) host.wait_cycles(8);
  churn_expect_cmd(SlotCmdRetire, 2, ImageGood, CmdResultOk);
  host.slot_status(2, data);
  tb_check(data[1:0] == SlotRetiring && data[12:8] > 0, $sformatf(
           "slot 2 state %0d with %0d references after RETIRE beside a running chunk", data[1:0],
           data[12:8]));
  churn_drain();
  churn_wait_empty(2);
  churn_bring_up(2);

  churn_same_cycle();

  // Every slot drains to zero references and loads again.
  churn_drain();
  for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
    churn_expect_cmd((slots.state[s] == SlotValid) ? SlotCmdRetire : SlotCmdErase, s, ImageGood,
                     CmdResultOk);
  end
  for (int unsigned s = 0; s < cfg.NumSlots; s++) churn_wait_empty(s);
  for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
    host.slot_status(s, data);
    tb_check(data[1:0] == SlotEmpty && data[12:8] == 0, $sformatf(
             "slot %0d state %0d with %0d references at the end", s, data[1:0], data[12:8]));
  end
  for (int unsigned s = 0; s < cfg.NumSlots; s++) churn_bring_up(s);
  for (int unsigned s = 0; s < cfg.NumSlots; s++) churn_submit(make_desc(s, $urandom_range(400, 1), 0));
  churn_drain();

  tb_check(load_run_hits > 0, "no LOAD or VERIFY ran while the array worked");
  tb_info($sformatf("%0d slot commands: %0d refused, %0d busy, %0d out of range",
                    slot_cmd_log.size(), slots.refused, slots.busy, slots.range));
  tb_info($sformatf("%0d cycles with a LOAD or VERIFY beside a running chunk", load_run_hits));
  final_checks();
endtask
