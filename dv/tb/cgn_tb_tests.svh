// =============================================================================
// cgn_tb_tests.svh
// Top-level test bodies of the environment class
// =============================================================================

// -----------------------------------------------------------------------------
// smoke
// -----------------------------------------------------------------------------
task automatic test_smoke();
  cgn_desc_t descs[$];
  start();
  bring_up(0, 0, seed);
  descs.push_back(make_desc(0, $urandom_range(max_samples(0), 64), 0));
  stream(descs);
  final_checks();
endtask

// -----------------------------------------------------------------------------
// two_slots
// -----------------------------------------------------------------------------
task automatic test_two_slots();
  cgn_desc_t descs[$];
  start();
  bring_up(0, 0, seed);
  bring_up_first_fit(1, '{1, 5, 3}, seed + 1);
  for (int i = 0; i < 6; i++) begin
    int unsigned slot = i % 2;
    descs.push_back(make_desc(slot, $urandom_range(max_samples(slot) / 4, 16), i % 5));
  end
  stream(descs);
  final_checks();
endtask

// -----------------------------------------------------------------------------
// Register port rules
// -----------------------------------------------------------------------------
task automatic check_register_rules();
  logic [31:0] data;
  logic [ 1:0] resp;

  // Access rules
  host.wr(RegId, 32'h1234, AxiRespSlverr);
  host.expect_reg(RegId, IdValue, '1, "ID after write");
  host.rd('h3FC, data, AxiRespSlverr);
  tb_check(data == 0, $sformatf("unmapped read returned %h", data));
  host.wr('h3FC, 1, AxiRespSlverr);
  lite.write(RegEventEn, 32'h3F, resp, 4'h3);
  tb_check(resp == AxiRespSlverr, "partial WSTRB write accepted");
  host.expect_reg(RegEventEn, 0, 32'h3F, "EVENT_EN after partial write");
  host.wr(RegEventEn + 2, 1, AxiRespSlverr);
  host.expect_reg(RegCommit, 0, '1, "COMMIT (write-only)");

  // Shadow registers
  host.wr(RegBeamWidth, 0, AxiRespSlverr);
  host.wr(RegBeamWidth, cfg.MaxBeam + 1, AxiRespSlverr);
  host.wr(RegMadFloor, 0, AxiRespSlverr);
  host.expect_reg(RegBeamActive, beam, 32'h3F, "BEAM_WIDTH_ACTIVE");
  host.expect_reg(RegMadActive, mad_floor, 32'hFFFF, "MAD_FLOOR_ACTIVE");
  host.wr(RegBeamWidth, 3);
  host.expect_reg(RegBeamActive, beam, 32'h3F, "BEAM_WIDTH_ACTIVE before COMMIT");
  set_shadow(beam, mad_floor);

  // Ring registers while enabled
  host.wr(RegSqSize, 8, AxiRespSlverr);
  host.wr(RegSqBaseLo, 0, AxiRespSlverr);
  host.wr(RegCqSize, 8, AxiRespSlverr);
  host.wr(RegSqTail, host.sq_size, AxiRespSlverr);
  host.wr(RegCqHead, host.cq_size, AxiRespSlverr);
  host.enable(0);
  host.wr(RegSqSize, 1, AxiRespSlverr);
  host.wr(RegSqSize, 32769, AxiRespSlverr);
  host.expect_reg(RegSqSize, host.sq_size, 32'hFFFF, "SQ_SIZE");
  host.expect_reg(RegSqBaseLo, host.sq_base[31:0], '1, "SQ_BASE_LO");
  host.expect_reg(RegCqBaseHi, 32'(host.cq_base[39:32]), 32'hFF, "CQ_BASE_HI");
  host.enable(1);

  // Slot command results
  host.expect_slot_cmd(SlotCmdActivate, 2, CmdResultRefused);
  host.expect_slot_cmd(SlotCmdRetire, 2, CmdResultRefused);
  host.expect_slot_cmd(SlotCmdVerify, 2, CmdResultRefused);
  host.expect_slot_cmd(SlotCmdLoad, cfg.NumSlots, CmdResultRange);
  host.expect_slot_cmd(SlotCmdLoad, 0, CmdResultRefused);
  host.expect_reg(RegEvents, 32'h10, 32'h10, "EVENTS.SLOT_REFUSED");
  host.counter(CntCmdRefused, data);
  tb_check(data >= 4, $sformatf("CMD_REFUSED counter %0d after four refusals", data));
  host.wr(RegEvents, 32'h10);
  host.expect_reg(RegEvents, 0, 32'h10, "EVENTS.SLOT_REFUSED after W1C");
endtask

// -----------------------------------------------------------------------------
// reject
// -----------------------------------------------------------------------------
task automatic test_reject();
  cgn_desc_t descs[$];
  cgn_desc_t desc;
  logic [31:0] data;
  start();

  // Slot 0 valid, 1 retired, 2 empty, 3 loading
  bring_up(0, 0, seed);
  check_register_rules();
  bring_up(1, 0, seed + 1);
  host.expect_slot_cmd(SlotCmdRetire, 1, CmdResultOk);
  sb.slot_state[1] = SlotRetiring;
  if (build_net(3, 0, seed + 3)) begin
    host.bring_up(3, model_addr(3), 0);
    sb.slot_state[3] = SlotLoading;
  end
  host.wr(RegEventEn, 32'h3F);
  host.wr(RegEvents, 32'h3F);

  descs.push_back(make_desc(0, 100, 0));
  desc = make_desc(0, 100, 0);
  desc.flags = 8'h01;
  descs.push_back(desc);
  desc = make_desc(0, 100, 0);
  desc.reserved = 64'h5;
  descs.push_back(desc);
  desc = make_desc(0, 0, 0);
  descs.push_back(desc);
  desc = make_desc(0, cfg.MaxSamples + 1, 0);
  descs.push_back(desc);
  descs.push_back(make_desc(0, 77, 4));
  desc = make_desc(0, 100, 0);
  desc.sample_addr += 4;
  descs.push_back(desc);
  desc = make_desc(0, 100, 0);
  desc.result_addr += 16;
  descs.push_back(desc);
  desc = make_desc(0, 100, 0);
  desc.sample_addr[40] = 1'b1;
  descs.push_back(desc);
  desc = make_desc(0, 100, 0);
  desc.result_addr[47] = 1'b1;
  descs.push_back(desc);
  desc = make_desc(cfg.NumSlots, 100, 0);
  descs.push_back(desc);
  desc = make_desc(7, 100, 0);
  descs.push_back(desc);
  desc = make_desc(255, 0, 0);
  descs.push_back(desc);
  descs.push_back(make_desc(1, 100, 0));
  descs.push_back(make_desc(2, 100, 0));
  descs.push_back(make_desc(3, 100, 0));
  descs.push_back(make_desc(0, max_samples(0) + 1, 0));
  descs.push_back(make_desc(2, max_samples(0) + 1, 0));
  descs.push_back(make_desc(0, max_samples(0), 0));
  stream(descs);

  host.expect_reg(RegEvents, 32'h3, 32'h3, "EVENTS.COMPLETION and ERROR");
  host.expect_reg(RegEvents, 32'h0, 32'h4, "EVENTS.FATAL");
  tb_check(vif.irq, "irq_o low with enabled events pending");
  host.wr(RegEvents, 32'h3F);
  host.wr(RegEventEn, 0);
  host.rd(RegEvents, data);
  final_checks();
endtask

// -----------------------------------------------------------------------------
// mad_floor
// -----------------------------------------------------------------------------
task automatic test_mad_floor();
  cgn_desc_t descs[$];
  start();
  bring_up(0, 0, seed);
  descs.push_back(make_desc(0, 1, 0));
  descs.push_back(make_desc(0, 2, 0));
  descs.push_back(make_desc(0, 2, 1));
  descs.push_back(make_desc(0, 2, 2));
  descs.push_back(make_desc(0, 3, 2));
  descs.push_back(make_desc(0, 300, 1));
  descs.push_back(make_desc(0, 401, 3));
  descs.push_back(make_desc(0, 256, 2));
  stream(descs);

  host.wr(RegMadFloor, 0, AxiRespSlverr);
  set_shadow(8, 4000);
  descs.delete();
  descs.push_back(make_desc(0, 1, 0));
  descs.push_back(make_desc(0, 2, 2));
  descs.push_back(make_desc(0, 600, 0));
  descs.push_back(make_desc(0, 600, 4));
  descs.push_back(make_desc(0, 512, 3));
  stream(descs);

  set_shadow(8, 65535);
  descs.delete();
  descs.push_back(make_desc(0, 333, 4));
  stream(descs);
  tb_check(sb.floor_hits >= 4, $sformatf("only %0d floor hits", sb.floor_hits));
  tb_check(sb.saturation_sum > 0, "no saturations on the clipped chunks");
  final_checks();
endtask

// -----------------------------------------------------------------------------
// cpl_error
// -----------------------------------------------------------------------------
task automatic test_cpl_error();
  cgn_desc_t descs[$];
  cgn_tb_chunk chunk;
  int unsigned count;
  int unsigned fail_index = 2;
  logic [31:0] data;
  longint unsigned limit;
  start(16, 8);
  bring_up(0, 0, seed);
  host.wr(RegEventEn, 32'h04);
  dram.add_error(CqBase + 32 * fail_index, 32, 0, 1, AxiRespSlverr);
  for (int i = 0; i < 6; i++) begin
    submit(make_desc(0, $urandom_range(200, 16), 0), chunk);
  end

  // Halt on the failed completion write
  limit = vif.cycle + drain_timeout;
  do begin
    host.wait_cycles(64);
    poll(count);
    host.rd(RegStatus, data);
  end while (!data[1] && vif.cycle < limit);
  tb_check(data[1] == 1'b1, "STATUS.HALTED not set after a completion write error");
  host.expect_reg(RegCqErrIndex, fail_index, 32'hFFFF, "CQ_ERR_INDEX");
  host.expect_reg(RegEvents, 32'h4, 32'h4, "EVENTS.FATAL");
  tb_check(vif.irq, "irq_o low with FATAL enabled");
  host.wait_cycles(500);
  poll(count);
  tb_check(sb.pending.size() == 6 - fail_index, $sformatf(
           "%0d completions before the halt, expected %0d", 6 - sb.pending.size(), fail_index));

  // Retry
  dram.clear_errors();
  host.wr(RegEvents, 32'h3F);
  host.enable(0);
  host.enable(1);
  host.expect_reg(RegStatus, 0, 32'h2, "STATUS.HALTED after re-enable");
  tb_check(!vif.irq, "irq_o high after FATAL cleared");
  drain();
  submit(make_desc(0, 64, 0), chunk);
  drain();

  // The slot retires once every reference is released.
  host.expect_slot_cmd(SlotCmdRetire, 0, CmdResultOk);
  limit = vif.cycle + 20000;
  do begin
    host.wait_cycles(32);
    host.slot_status(0, data);
  end while (data[1:0] != SlotEmpty && vif.cycle < limit);
  tb_check(data[1:0] == SlotEmpty && data[12:8] == 0, $sformatf(
           "slot 0 state %0d refs %0d after RETIRE", data[1:0], data[12:8]));
  host.expect_reg(RegEvents, 32'h20, 32'h20, "EVENTS.SLOT_EMPTY");
  sb.slot_state[0] = SlotEmpty;
  final_checks();
endtask

// -----------------------------------------------------------------------------
// bus_error
// -----------------------------------------------------------------------------
task automatic test_bus_error();
  cgn_desc_t desc;
  cgn_cpl_t    predicted;
  cgn_tb_chunk chunk;
  logic [31:0] data;
  start();
  bring_up(0, 0, seed);
  bring_up(1, 0, seed + 1);

  // Weights of slot 1 fail from now on; only one chunk uses slot 1.
  dram.add_error(weight_addr(1), WeightStride, 1, 0, AxiRespSlverr);

  submit(make_desc(0, 150, 0), chunk);
  desc = make_desc(0, 300, 0);
  dram.add_error(desc.sample_addr + 64, 32, 1, 0, AxiRespSlverr);
  submit(desc, chunk);
  chunk.expect_bus = 1;
  submit(make_desc(0, 180, 0), chunk);
  submit(make_desc(1, 200, 0), chunk);
  chunk.expect_bus = 1;
  submit(make_desc(0, 90, 4), chunk);
  desc = make_desc(0, 400, 0);
  dram.add_error(desc.result_addr + 64'(ResultMoveOffset), 32, 0, 1, AxiRespDecerr);
  submit(desc, chunk);
  chunk.expect_bus = 1;

  // A bases write happens only when the chunk has bases.
  desc = make_desc(0, 250, 0);
  dram.add_error(desc.result_addr, 32, 0, 1, AxiRespSlverr);
  submit(desc, chunk);
  predicted = chunk.predicted;
  chunk.expect_bus = (predicted.bases != 0);
  chunk.allow_bus = 1;
  submit(make_desc(0, 120, 0), chunk);
  drain();

  // The block still runs after the errors.
  dram.clear_errors();
  host.rd(RegStatus, data);
  tb_check(!data[1], "STATUS.HALTED after chunk bus errors");
  submit(make_desc(1, 100, 0), chunk);
  drain();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// reset
// -----------------------------------------------------------------------------
task automatic test_reset();
  cgn_desc_t       descs  [$];
  cgn_tb_chunk     chunk;
  cgn_tb_lite_op   first;
  int unsigned     count;
  int unsigned     lengths[$];
  longint unsigned limit;
  start();
  bring_up(0, 0, seed);
  for (int i = 0; i < 6; i++) begin
    lengths.push_back($urandom_range(max_samples(0), 32));
    submit(make_desc(0, lengths[i], 0), chunk);
  end

  // Reset while chunks and AXI traffic are in flight
  limit = vif.cycle + drain_timeout;
  do begin
    host.wait_cycles(64);
    poll(count);
  end while (sb.finished.size() == 0 && vif.cycle < limit);
  host.wait_cycles($urandom_range(400, 1));
  limit = vif.cycle + 50000;
  while (dram.rd_outstanding + dram.wr_outstanding == 0 && vif.cycle < limit) begin
    @(posedge vif.clk_i);
  end
  tb_info($sformatf(
          "reset with %0d reads and %0d writes outstanding, %0d chunks pending",
          dram.rd_outstanding,
          dram.wr_outstanding,
          sb.pending.size()
          ));
  @(negedge vif.clk_i);
  vif.rst_req = 1'b1;
  repeat (5) @(negedge vif.clk_i);
  first = lite.post_read_now(RegId);
  vif.rst_req = 1'b0;
  lite.wait_done(first);
  tb_check(!first.aborted && first.resp == AxiRespOkay && first.rdata == IdValue, $sformatf(
           "first access after reset: resp %0d data %h", first.resp, first.rdata));

  foreach (sb.pending[i]) sb.finished.push_back(sb.pending[i]);
  sb.pending.delete();
  sb.free_all();
  sb.status_count   = '{default: 0};
  sb.saturation_sum = 0;
  sb.floor_hits     = 0;
  foreach (sb.slot_state[s]) sb.slot_state[s] = SlotEmpty;
  check_reset_values();

  // Full re-run on fresh DRAM contents
  cgn_dram_clear();
  host.setup_rings(SqBase, 16, CqBase, 16);
  host.enable(1);
  bring_up(0, 0, seed);
  foreach (lengths[i]) descs.push_back(make_desc(0, lengths[i], 0));
  stream(descs);
  final_checks();
endtask

// -----------------------------------------------------------------------------
// retire_busy
// -----------------------------------------------------------------------------
task automatic test_retire_busy();
  cgn_tb_chunk chunk;
  logic [31:0] data;
  longint unsigned limit;
  start();
  bring_up(0, 0, seed);
  bring_up(1, 0, seed + 1);
  for (int i = 0; i < 5; i++) submit(make_desc(0, max_samples(0), 0), chunk);
  host.wait_sq_drained();

  // Retire with references held
  host.expect_slot_cmd(SlotCmdRetire, 0, CmdResultOk);
  sb.slot_state[0] = SlotRetiring;
  host.slot_status(0, data);
  tb_check(data[1:0] == SlotRetiring && data[12:8] > 0 || sb.finished.size() == 5, $sformatf(
           "slot 0 state %0d refs %0d right after RETIRE", data[1:0], data[12:8]));
  host.expect_slot_cmd(SlotCmdRetire, 0, CmdResultRefused);
  host.expect_slot_cmd(SlotCmdLoad, 0, CmdResultRefused);
  submit(make_desc(0, 100, 0), chunk);
  submit(make_desc(1, 100, 0), chunk);
  drain();

  limit = vif.cycle + 20000;
  do begin
    host.wait_cycles(32);
    host.slot_status(0, data);
  end while (data[1:0] != SlotEmpty && vif.cycle < limit);
  tb_check(data[1:0] == SlotEmpty && data[12:8] == 0, $sformatf(
           "slot 0 state %0d refs %0d after its chunks completed", data[1:0], data[12:8]));
  host.expect_reg(RegEvents, 32'h20, 32'h20, "EVENTS.SLOT_EMPTY");
  sb.slot_state[0] = SlotEmpty;

  // The slot can be loaded again.
  bring_up(0, 5, seed + 2);
  submit(make_desc(0, 200, 0), chunk);
  drain();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// slot_swap
// -----------------------------------------------------------------------------
task automatic test_slot_swap();
  cgn_desc_t        descs          [$];
  cgn_desc_t        desc;
  cgn_tb_chunk      chunk;
  int unsigned      chunks = 3;
  int unsigned      samples;
  longint unsigned  t0;
  longint unsigned  base_cycles;
  longint unsigned  load_cycles;
  longint unsigned  activate_cycle;
  longint unsigned  dispatch_cycle;
  bit               load_done;
  longint unsigned  load_end;
  real              drop;
  cgn_load_result_e result;
  void'($value$plusargs("chunks=%d", chunks));

  dram.set_fixed(1);
  lite.no_delay = 1;
  start();
  bring_up(0, 1, seed);
  samples = max_samples(0) / 2;

  // Baseline throughput on slot 0
  for (int unsigned i = 0; i < chunks; i++) descs.push_back(make_desc(0, samples, 0));
  t0 = vif.cycle;
  stream(descs);
  base_cycles = vif.cycle - t0;

  // Same load while slot 1 loads and verifies
  if (!build_net(1, 2, seed + 1)) begin
    tb_fail("reference network does not fit");
    return;
  end
  descs.delete();
  for (int unsigned i = 0; i < chunks; i++) descs.push_back(make_desc(0, samples, 0));
  load_done = 0;
  fork
    begin
      host.bring_up(1, model_addr(1), 0);
      load_done = 1;
      load_end  = vif.cycle;
    end
  join_none
  t0 = vif.cycle;
  stream(descs);
  load_cycles = vif.cycle - t0;
  while (!load_done) host.wait_cycles(64);
  $display(
      "INFO slot_swap LOAD and VERIFY took %0d cycles, the chunk stream %0d cycles (%0d without)",
      load_end - t0, load_cycles, base_cycles);
  drop = 100.0 * (real'(load_cycles) - real'(base_cycles)) / real'(base_cycles);
  $display("TARGET slot_swap_throughput_drop_pct measured=%0.2f limit=10 %s", drop,
           drop <= 10.0 ? "PASS" : "FAIL");
  tb_check(drop <= 10.0, $sformatf("throughput drop %0.2f%% during LOAD and VERIFY", drop));

  // ACTIVATE with slot 0 busy, then post for slot 1 at once
  descs.delete();
  for (int unsigned i = 0; i < 2; i++) submit(make_desc(0, samples, 0), chunk);
  host.wait_cycles(2000);
  desc = make_desc(1, 640, 0);
  dram.ax_log.delete();
  dram.log_enable = 1;
  activate_cycle  = vif.cycle;
  host.expect_slot_cmd(SlotCmdActivate, 1, CmdResultOk);
  sb.slot_loaded(1, model_addr(1));
  submit(desc, chunk);
  dispatch_cycle = 0;
  while (dispatch_cycle == 0 && vif.cycle < activate_cycle + 100000) begin
    host.wait_cycles(8);
    foreach (dram.ax_log[i]) begin
      if (!dram.ax_log[i].write && dram.ax_log[i].id == AxiIdSample &&
          dram.ax_log[i].addr == desc.sample_addr) begin
        dispatch_cycle = dram.ax_log[i].cycle;
        break;
      end
    end
  end
  dram.log_enable = 0;
  $display("TARGET slot_swap_activate_to_dispatch_cycles measured=%0d limit=2000 %s",
           dispatch_cycle - activate_cycle,
           (dispatch_cycle != 0 && dispatch_cycle - activate_cycle <= 2000) ? "PASS" : "FAIL");
  tb_check(dispatch_cycle != 0 && dispatch_cycle - activate_cycle <= 2000,
           "chunk on the activated slot not dispatched within 2,000 cycles");
  drain();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// perf
// -----------------------------------------------------------------------------
task automatic test_perf();
  cgn_desc_t              descs      [          $];
  int unsigned            chunks = 4;
  int unsigned            samples;
  logic            [31:0] value      [NumCounters];
  longint unsigned        t0;
  longint unsigned        cycles;
  real                    strided;
  real                    pointwise;
  real                    combined;
  real                    per_chunk;
  real                    interval;
  int unsigned            done;
  void'($value$plusargs("chunks=%d", chunks));

  dram.set_fixed(1);
  lite.no_delay = 1;
  start();
  bring_up(0, 2, seed);
  samples = (max_samples(0) < cfg.MaxSamples) ? max_samples(0) : cfg.MaxSamples;
  for (int unsigned i = 0; i < chunks; i++) descs.push_back(make_desc(0, samples, 0));
  foreach (descs[i]) dump_tag[descs[i].tag] = (i == 0);
  host.clear_counters();
  pass_first_cycle = 0;
  pass_last_cycle  = 0;
  cpl_event_cycles.delete();
  t0 = vif.cycle;
  foreach (descs[i]) submit_simple(descs[i]);
  drain();
  cycles = vif.cycle - t0;
  for (int unsigned i = 0; i < NumCounters; i++) host.counter(i, value[i]);

  strided = 100.0 * real'(value[CntStridedBusy]) / real'(value[CntStridedCycles] + 1);
  pointwise = 100.0 * real'(value[CntPwBusy]) / real'(value[CntPwCycles] + 1);
  combined  = 100.0 * real'(value[CntStridedBusy] + value[CntPwBusy]) /
              real'(value[CntStridedCycles] + value[CntPwCycles] + 1);
  $display("INFO perf strided busy %0d of %0d cycles (%0.2f%%)", value[CntStridedBusy],
           value[CntStridedCycles], strided);
  $display("INFO perf pointwise busy %0d of %0d cycles (%0.2f%%)", value[CntPwBusy],
           value[CntPwCycles], pointwise);
  $display("INFO perf pointwise wait on the depthwise engine (DW_WAIT) %0d cycles",
           value[CntDwWait]);
  $display("INFO perf cycles %0d for %0d chunks, %0.1f cycles per frame", cycles, chunks,
           real'(cycles) / real'(chunks * samples / 5));
  $display("TARGET perf_array_busy_pct measured=%0.2f limit=80 %s", combined,
           combined >= 80.0 ? "PASS" : "FAIL");
  tb_check(combined >= 80.0, $sformatf(
           "array busy %0.2f%% on strided and pointwise layers", combined));

  // Real time: 236,300 cycles per chunk of 4,537 new samples
  per_chunk = real'(pass_last_cycle - pass_first_cycle) / real'(chunks);
  $display("INFO perf array passes from cycle %0d to %0d, %0.1f cycles per output frame",
           pass_first_cycle, pass_last_cycle, per_chunk / real'(samples / 5));
  $display("TARGET perf_cycles_per_chunk measured=%0.0f limit=236300 %s", per_chunk,
           (pass_first_cycle != 0 && per_chunk <= 236300.0) ? "PASS" : "FAIL");
  tb_check(pass_first_cycle != 0 && per_chunk <= 236300.0, $sformatf(
           "%0.0f cycles per chunk from the first to the last array pass", per_chunk));

  // The completion event follows the write response, so it can trail the entry that drain() saw
  t0 = vif.cycle;
  while (cpl_event_cycles.size() < chunks && vif.cycle < t0 + 20000) host.wait_cycles(16);
  done = cpl_event_cycles.size();
  tb_check(done == chunks, $sformatf("%0d completion events for %0d chunks", done, chunks));
  if (done >= 3) begin
    interval = real'(cpl_event_cycles[done-1] - cpl_event_cycles[1]) / real'(done - 2);
    foreach (cpl_event_cycles[i]) begin
      if (i > 0) $display("INFO perf completion %0d after %0d cycles", i,
                          cpl_event_cycles[i] - cpl_event_cycles[i-1]);
    end
    $display("TARGET perf_completion_interval_cycles measured=%0.0f limit=236300 %s", interval,
             interval <= 236300.0 ? "PASS" : "FAIL");
    tb_check(interval <= 236300.0, $sformatf(
             "%0.0f cycles between completions in steady state", interval));
  end else begin
    $display("TARGET perf_completion_interval_cycles measured=none limit=236300 FAIL");
    tb_fail("fewer than three completions, no steady-state interval");
  end
  final_checks();
endtask

// -----------------------------------------------------------------------------
// lanes
// -----------------------------------------------------------------------------
task automatic test_lanes();
  cgn_tb_chunk chunk;
  int unsigned widths       [3] = '{32, 8, 1};
  int unsigned position     [logic             [31:0]];
  bit          out_of_order;
  start();
  lane_done_tags.delete();
  bring_up(0, 0, seed);
  bring_up(1, 5, seed + 1);

  // Slot 1 gives peaked frames, where every width must match greedy decoding.
  foreach (widths[w]) begin
    lane_log.delete();
    set_shadow(widths[w], 1);
    submit(make_desc(0, (widths[w] == 32) ? 400 : 800, 0), chunk);
    submit(make_desc(0, 40, 0), chunk);
    submit(make_desc(0, 120, 4), chunk);
    submit(make_desc(0, 30, 0), chunk);
    submit(make_desc(1, $urandom_range(max_samples(1), 16), 0), chunk);
    submit(make_desc(1, $urandom_range(200, 1), 4), chunk);
    drain();

    // Lane cycles per frame from the back-pointer write interval
    begin
      longint unsigned worst = 0;
      real             average = 0.0;
      int unsigned     limit = 5 * widths[w] + 8;
      foreach (lane_log[i]) begin
        if (lane_log[i].max_interval > worst) worst = lane_log[i].max_interval;
        if (lane_log[i].frames >= 16) begin
          real per_frame = real'(lane_log[i].decode_cycles) / real'(lane_log[i].frames);
          if (per_frame > average) average = per_frame;
        end
      end
      $display("INFO lane width %0d: %0.2f cycles per frame from start to done, waits included",
               widths[w], average);
      $display("TARGET lane_cycles_per_frame_w%0d measured=%0d limit=%0d %s", widths[w], worst,
               limit, (lane_log.size() > 0 && worst <= 64'(limit)) ? "PASS" : "FAIL");
      tb_check(lane_log.size() > 0 && worst <= 64'(limit), $sformatf(
               "lane at width %0d took %0d cycles for one frame", widths[w], worst));
    end
  end

  // At least one chunk finished on its lane before an older one.
  foreach (sb.finished[i]) position[sb.finished[i].desc.tag] = i;
  out_of_order = 0;
  for (int i = 1; i < lane_done_tags.size(); i++) begin
    if (position.exists(
            lane_done_tags[i]
        ) && position.exists(
            lane_done_tags[i-1]
        ) && position[lane_done_tags[i]] < position[lane_done_tags[i-1]]) begin
      out_of_order = 1;
    end
  end
  tb_check(out_of_order, "lanes never finished out of ring order");
  final_checks();
endtask

// -----------------------------------------------------------------------------
// slot_cmds
// -----------------------------------------------------------------------------
task automatic test_slot_cmds();
  cgn_tb_chunk      chunk;
  cgn_load_result_e result;
  cgn_cmd_result_e  cmd_result;
  logic      [31:0] data;
  start();
  if (!build_net(0, 0, seed)) begin
    tb_fail("cannot build network kind 0");
    return;
  end

  // LOAD with a bus error on the quality table only
  dram.add_error(model_addr(0) + 64'(ModelQualOffset), ModelQualBytes, 1, 0, AxiRespSlverr);
  host.start_load(0, model_addr(0));
  host.wait_load(0, result);
  tb_check(result == LoadResultBus, $sformatf("LOAD with a bad quality table ended %s", result.name()));
  dram.clear_errors();
  host.expect_slot_cmd(SlotCmdVerify, 0, CmdResultRefused);
  host.expect_slot_cmd(SlotCmdActivate, 0, CmdResultRefused);
  host.slot_status(0, data);
  tb_check(data[1:0] == SlotLoading && data[2] == 1'b0, $sformatf(
           "slot 0 state %0d verified %0d after a failed LOAD", data[1:0], data[2]));

  // ERASE, then a clean LOAD and VERIFY
  host.expect_slot_cmd(SlotCmdErase, 0, CmdResultOk);
  host.slot_status(0, data);
  tb_check(data[1:0] == SlotEmpty, $sformatf("slot 0 state %0d after ERASE", data[1:0]));
  host.bring_up(0, model_addr(0), 0);

  // A repeated VERIFY clears the mark while it runs, so ACTIVATE is refused meanwhile
  host.slot_cmd(SlotCmdVerify, 0, cmd_result);
  tb_check(cmd_result == CmdResultOk, $sformatf("repeated VERIFY answered %s", cmd_result.name()));
  host.slot_status(0, data);
  if (data[6:4] == LoadResultRunning) begin
    tb_check(data[2] == 1'b0, "verified mark still set while VERIFY runs");
    host.expect_slot_cmd(SlotCmdActivate, 0, CmdResultRefused);
  end else begin
    tb_info("repeated VERIFY ended before its status was read");
  end
  host.wait_load(0, result);
  tb_check(result == LoadResultOk, $sformatf("repeated VERIFY ended %s", result.name()));
  host.expect_slot_cmd(SlotCmdActivate, 0, CmdResultOk);
  sb.slot_loaded(0, model_addr(0));

  // Unknown command codes and slots out of range
  host.wr(RegSlotCmd, {16'h0, 8'd0, 5'h0, 3'd6});
  do begin
    host.rd(RegSlotCmdResult, data);
  end while (data[31]);
  tb_check(data[1:0] == CmdResultRange, $sformatf("unknown command code answered %0d", data[1:0]));
  host.expect_slot_cmd(SlotCmdErase, cfg.NumSlots, CmdResultRange);

  // The slot serves chunks afterwards
  submit(make_desc(0, 300, 0), chunk);
  drain();
  final_checks();
endtask

// -----------------------------------------------------------------------------
// decode
// -----------------------------------------------------------------------------
task automatic test_decode();
  cgn_desc_t   descs[$];
  int unsigned widths[3] = '{1, 8, 32};
  start();
  bring_up(0, 6, seed);

  // Basecaller-like chunks at every width, for the float64 agreement check
  foreach (widths[w]) begin
    set_shadow(widths[w], 1);
    descs.delete();
    for (int i = 0; i < 12; i++) begin
      descs.push_back(make_desc(0, $urandom_range(max_samples(0), 400), 0));
    end
    stream(descs);
  end
  final_checks();
endtask
