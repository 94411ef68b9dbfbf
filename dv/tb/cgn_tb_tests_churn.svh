// =============================================================================
// cgn_tb_tests_churn.svh
// Random, slot churn and register race tests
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

// -----------------------------------------------------------------------------
// random
// -----------------------------------------------------------------------------
task automatic test_random();
  cgn_tb_rand_dram  dram_knobs  = new();
  cgn_tb_rand_rings rings       = new();
  cgn_tb_rand_regs  regs        = new();
  cgn_tb_rand_desc  pick        = new();
  cgn_desc_t        descs       [$];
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
    descs.delete();
    pick.loaded_mask = '0;
    for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
      pick.loaded_mask[s] = (sb.slot_state[s] == SlotValid);
      pick.slot_limit[s]  = max_samples(s);
    end
    for (int unsigned i = 0; i < chunks / batches; i++) begin
      cgn_desc_t desc;
      if (pick.randomize() == 0) tb_fail("randomize of a descriptor");
      desc = make_desc(pick.slot, pick.samples, 32'(pick.pattern));
      pick.apply(desc);
      descs.push_back(desc);
    end
    stream(descs);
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
    churn_sync();
  end
  tb_check(!slots.engine_busy(), "LOAD or VERIFY never ended");
endtask

task automatic churn_wait_empty(int unsigned slot, int unsigned timeout = 2000000);
  longint unsigned limit = vif.cycle + timeout;
  while (slots.state[slot] != SlotEmpty && vif.cycle < limit) begin
    host.wait_cycles(64);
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

task automatic churn_poll();
  cgn_cpl_t    cpl;
  bit          found;
  int unsigned index;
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

  desc = make_desc(0, 64, 0);
  t0 = vif.cycle;
  churn_submit(desc);
  while (!acquire_cycle.exists(desc.tag) && vif.cycle < t0 + 100000) host.wait_cycles(1);
  dispatch_delay = acquire_cycle.exists(desc.tag) ? acquire_cycle[desc.tag] - t0 : 0;
  churn_drain();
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

// -----------------------------------------------------------------------------
// reg_race
// -----------------------------------------------------------------------------
task automatic test_reg_race();
  typedef struct {
    int unsigned write_addr;
    logic [31:0] value;
    logic [31:0] mask;
    int unsigned read_addr;
  } pair_t;
  pair_t         pairs      [$];
  cgn_tb_lite_op write_op;
  cgn_tb_lite_op read_op;
  cgn_tb_lite_op first;
  int unsigned   together = 0;
  logic   [31:0] data;
  logic   [31:0] prior;
  cgn_tb_chunk   chunk;
  start();
  bring_up(0, 0, seed);
  lite.no_delay = 1;

  // Read and write in one cycle, to one register and to two registers
  for (int i = 0; i < 24; i++) begin
    pair_t pair;
    case (i % 4)
      0: pair = '{RegEventEn, 32'($urandom) & 32'h3F, 32'h3F, RegEventEn};
      1: pair = '{RegSlotModelLo, 32'($urandom) & 32'hFFFF_FFE0, 32'hFFFF_FFE0, RegSlotModelLo};
      2: pair = '{RegBeamWidth, 32'($urandom_range(cfg.MaxBeam, 1)), 32'h3F, RegBeamWidth};
      default: pair = '{RegSlotModelHi, 32'($urandom) & 32'hFF, 32'hFF, RegEventEn};
    endcase
    host.rd(pair.read_addr, prior);
    lite.write_with_read(pair.write_addr, pair.value, pair.read_addr, write_op, read_op);
    tb_check(write_op.resp == AxiRespOkay && read_op.resp == AxiRespOkay, $sformatf(
             "write and read of 0x%03h and 0x%03h: responses %0d and %0d", pair.write_addr,
             pair.read_addr, write_op.resp, read_op.resp));
    if (read_op.aw_cycle == write_op.aw_cycle && read_op.aw_cycle == write_op.w_cycle) together++;
    if (read_op.aw_cycle >= write_op.aw_cycle && read_op.aw_cycle >= write_op.w_cycle) begin
      logic [31:0] expected = (pair.read_addr == pair.write_addr) ? pair.value : prior;
      tb_check((read_op.rdata & pair.mask) == (expected & pair.mask), $sformatf(
               "read of 0x%03h beside a write of %h to 0x%03h returned %h, expected %h",
               pair.read_addr, pair.value, pair.write_addr, read_op.rdata, expected));
    end
  end
  tb_info($sformatf("%0d of 24 read and write pairs arrived in one cycle", together));
  tb_check(together > 0, "no read and write arrived in one cycle");
  host.wr(RegEventEn, 0);
  set_shadow(8, 1);

  // Side effects of the write are seen by the read beside it.
  race_ring_reset(RegSqSize, RegSqTail, "SQ_TAIL");
  race_ring_reset(RegSqSize, RegSqHead, "SQ_HEAD");
  race_ring_reset(RegCqSize, RegCqTail, "CQ_TAIL");
  race_halt_clear();

  // Reset during chunk traffic and a LOAD, then a write in the first cycle after it
  submit(make_desc(0, max_samples(0), 0), chunk);
  submit(make_desc(0, max_samples(0), 0), chunk);
  if (build_net(1, 0, seed + 1)) host.start_load(1, model_addr(1));
  host.wait_cycles($urandom_range(300, 20));
  @(negedge vif.clk_i);
  vif.rst_req = 1'b1;
  repeat (4) @(negedge vif.clk_i);
  first = lite.post_write_now(RegEventEn, 32'h15);
  vif.rst_req = 1'b0;
  lite.wait_done(first);
  tb_check(!first.aborted && first.resp == AxiRespOkay, $sformatf(
           "write in the first cycle after reset: response %0d", first.resp));
  host.expect_reg(RegEventEn, 32'h15, 32'h3F, "EVENT_EN written in the first cycle after reset");
  host.wr(RegEventEn, 0);
  foreach (sb.pending[i]) sb.finished.push_back(sb.pending[i]);
  sb.pending.delete();
  sb.status_count   = '{default: 0};
  sb.saturation_sum = 0;
  sb.floor_hits     = 0;
  foreach (sb.slot_state[s]) sb.slot_state[s] = SlotEmpty;
  check_reset_values();
  host.rd(RegStatus, data);
  tb_check(data[2] == 1'b0, "STATUS.LOAD_BUSY after reset");

  // The block runs again from a clean start.
  cgn_dram_clear();
  host.setup_rings(SqBase, 8, CqBase, 8);
  host.enable(1);
  bring_up(0, 0, seed);
  submit(make_desc(0, 300, 0), chunk);
  drain();
  final_checks();
endtask

// Runs chunks so the ring indices are not zero, then rewrites a ring size at a clean point.
task automatic race_ring_reset(int unsigned size_reg, int unsigned read_reg, string name);
  cgn_tb_lite_op write_op;
  cgn_tb_lite_op read_op;
  logic   [31:0] data;
  for (int i = 0; i < 3; i++) submit_simple(make_desc(0, $urandom_range(200, 1), 0));
  drain();
  host.enable(0);
  wait_idle();
  host.rd(read_reg, data);
  tb_check(data[15:0] != 0, $sformatf("%s reads zero before the size write", name));
  lite.write_with_read(size_reg, (size_reg == RegSqSize) ? host.sq_size : host.cq_size, read_reg,
                       write_op, read_op);
  tb_check(write_op.resp == AxiRespOkay, $sformatf("size write at a clean point answered %0d",
                                                   write_op.resp));
  if (read_op.aw_cycle == write_op.aw_cycle && read_op.aw_cycle == write_op.w_cycle) begin
    tb_check(read_op.rdata[15:0] == 0, $sformatf(
             "%s read beside a write of its ring size returned %0d", name, read_op.rdata[15:0]));
  end else begin
    tb_fail($sformatf("size write and %s read did not arrive in one cycle", name));
  end
  if (size_reg == RegSqSize) begin
    host.sq_tail      = 0;
    host.sq_head_seen = 0;
  end else begin
    for (int unsigned i = 0; i < host.cq_size; i++) cgn_dram_write_beat(host.cq_base + 32 * i, '0, '1);
    host.cq_head  = 0;
    host.cq_phase = 1;
  end
  host.enable(1);
endtask

// A halt after a failed completion write, then the ENABLE write that clears it beside a STATUS read
task automatic race_halt_clear();
  cgn_tb_lite_op   write_op;
  cgn_tb_lite_op   read_op;
  cgn_tb_chunk     chunk;
  logic     [31:0] data;
  longint unsigned limit;
  int unsigned     count;
  dram.add_error(host.cq_base + 64'(32 * host.cq_head), 32, 0, 1, AxiRespSlverr);
  submit(make_desc(0, 64, 0), chunk);
  limit = vif.cycle + 200000;
  do begin
    host.wait_cycles(64);
    host.rd(RegStatus, data);
  end while (!data[1] && vif.cycle < limit);
  tb_check(data[1], "STATUS.HALTED not set after a failed completion write");
  dram.clear_errors();
  host.enable(0);
  lite.write_with_read(RegCtrl, 1, RegStatus, write_op, read_op);
  if (read_op.aw_cycle == write_op.aw_cycle && read_op.aw_cycle == write_op.w_cycle) begin
    tb_check(!read_op.rdata[1], "STATUS read beside the ENABLE write shows HALTED");
  end else begin
    tb_fail("ENABLE write and STATUS read did not arrive in one cycle");
  end
  drain();
  host.wr(RegEvents, 32'h3F);
  poll(count);
endtask

// -----------------------------------------------------------------------------
// ring_regs
// -----------------------------------------------------------------------------
task automatic ring_writes_refused(string when);
  logic [31:0] status;
  logic [31:0] status_after;
  logic [ 1:0] resp;
  int unsigned offsets[6] = '{RegCqSize, RegCqBaseLo, RegCqBaseHi, RegSqSize, RegSqBaseLo, RegSqBaseHi};
  logic [31:0] values[6] = '{32'h4, 32'h0040_0000, 32'h3, 32'h4, 32'h0080_0000, 32'h2};
  foreach (offsets[i]) begin
    host.rd(RegStatus, status);
    lite.write(offsets[i], values[i], resp);
    host.rd(RegStatus, status_after);
    if (status_after[0] && !status[0]) begin
      tb_info($sformatf("block went idle around the write of 0x%03h %s", offsets[i], when));
      continue;
    end
    tb_check(resp == AxiRespSlverr, $sformatf("write of 0x%03h %s answered %0d, expected SLVERR",
                                              offsets[i], when, resp));
  end
  host.expect_reg(RegSqSize, host.sq_size, 32'hFFFF, "SQ_SIZE");
  host.expect_reg(RegCqSize, host.cq_size, 32'hFFFF, "CQ_SIZE");
  host.expect_reg(RegSqBaseLo, host.sq_base[31:0], 32'hFFFF_FFE0, "SQ_BASE_LO");
  host.expect_reg(RegSqBaseHi, 32'(host.sq_base[39:32]), 32'hFF, "SQ_BASE_HI");
  host.expect_reg(RegCqBaseLo, host.cq_base[31:0], 32'hFFFF_FFE0, "CQ_BASE_LO");
  host.expect_reg(RegCqBaseHi, 32'(host.cq_base[39:32]), 32'hFF, "CQ_BASE_HI");
endtask

task automatic test_ring_regs();
  logic     [31:0] data;
  longint unsigned limit;
  dram.min_latency = 150;
  dram.max_latency = 400;
  start(8, 8);
  bring_up(0, 0, seed);

  // Enabled with chunks in flight
  for (int i = 0; i < 4; i++) submit_simple(make_desc(0, max_samples(0), 0));
  host.wait_cycles(200);
  ring_writes_refused("while enabled");

  // Disabled with chunks still in flight and completion writes to come
  host.enable(0);
  host.rd(RegStatus, data);
  tb_check(!data[0], "STATUS.IDLE set with chunks in flight");
  ring_writes_refused("while disabled and not idle");
  if (num_failed > 0) begin
    tb_info("rings moved under chunks in flight, later steps skipped");
    return;
  end
  host.enable(1);
  drain();
  for (int unsigned i = 0; i < 8; i++) begin
    bit [255:0] beat;
    cgn_dram_read_beat(64'h03_0040_0000 + 64'(32 * i), beat);
    tb_check(beat == '0, $sformatf("completion written at the refused CQ_BASE, entry %0d", i));
  end

  // Disabled and idle, the writes are accepted and move the rings.
  host.enable(0);
  limit = vif.cycle + 50000;
  do begin
    host.wait_cycles(32);
    host.rd(RegStatus, data);
  end while (!data[0] && vif.cycle < limit);
  tb_check(data[0], "STATUS.IDLE not set after the drain");
  host.setup_rings(SqBase + 64'h8000, 4, CqBase + 64'h8000, 4);
  host.expect_reg(RegSqHead, 0, 32'hFFFF, "SQ_HEAD after SQ_SIZE");
  host.expect_reg(RegCqTail, 0, 32'hFFFF, "CQ_TAIL after CQ_SIZE");
  host.enable(1);
  for (int i = 0; i < 6; i++) submit_simple(make_desc(0, $urandom_range(300, 1), 0));
  drain();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// cmd_refused
// -----------------------------------------------------------------------------
task automatic test_cmd_refused();
  logic            [31:0] data;
  cgn_cmd_result_e        result;
  cgn_load_result_e       load;
  dram.min_latency = 300;
  dram.max_latency = 400;
  start();
  host.clear_counters();
  host.wr(RegEvents, 32'h3F);
  if (!build_net(0, 0, seed) || !build_net(1, 0, seed + 1)) begin
    tb_fail("network kind 0 does not fit");
    return;
  end

  // RANGE and BUSY are results of their own, not refusals.
  host.expect_slot_cmd(SlotCmdLoad, cfg.NumSlots, CmdResultRange);
  host.wr(RegSlotCmd, {16'h0, 8'd0, 5'h0, 3'd6});
  do begin
    host.rd(RegSlotCmdResult, data);
  end while (data[31]);
  tb_check(data[1:0] == CmdResultRange, $sformatf("command code 6 answered %0d", data[1:0]));
  host.start_load(0, model_addr(0));
  host.wr(RegSlotModelLo, 32'(model_addr(1)));
  host.slot_cmd(SlotCmdLoad, 1, result);
  tb_check(result == CmdResultBusy, $sformatf("LOAD during a LOAD answered %s", result.name()));
  host.counter(CntCmdRefused, data);
  tb_check(data == 0, $sformatf("CMD_REFUSED counter %0d after RANGE and BUSY results only", data));
  host.expect_reg(RegEvents, 0, 32'h10, "EVENTS.SLOT_REFUSED after RANGE and BUSY results only");

  // One REFUSED result
  host.expect_slot_cmd(SlotCmdActivate, 2, CmdResultRefused);
  host.counter(CntCmdRefused, data);
  tb_check(data == 1, $sformatf("CMD_REFUSED counter %0d after one refusal", data));
  host.expect_reg(RegEvents, 32'h10, 32'h10, "EVENTS.SLOT_REFUSED after a refusal");
  host.wait_load(0, load);
  tb_check(load == LoadResultOk, $sformatf("LOAD of slot 0 ended %s", load.name()));
  final_checks();
endtask
