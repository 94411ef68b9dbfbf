// =============================================================================
// cgn_tb_tests_errors.svh
// Errors injected at their worst moments
// =============================================================================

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
  // failing entry belongs to an OK chunk, then a PARAM chunk, a chunk that ended BUS and a DESC.
  dram.min_latency = 20;
  dram.max_latency = 300;
  set_shadow(8, 1);
  fail_index = host.cq_size - 1;
  for (int unsigned variant = 0; variant < 4; variant++) begin
    int unsigned position = (fail_index + host.cq_size - host.cq_head) % host.cq_size;
    dram.add_error(host.cq_base + 64'(32 * fail_index), 32, 0, 1, AxiRespDecerr, 2);
    sleep_until = vif.cycle + 20000;
    for (int unsigned i = 0; i < 6; i++) begin
      desc = make_desc(i % 2, $urandom_range(max_samples(i % 2), 200), 0);
      if (i == position && variant == 1) desc.flags = 8'h04;

      // The failing descriptor is fetched alone, apart from the burst fault of the first section.
      if (i == position && variant == 3) begin
        stress_wait(3000);
        dram.add_error(host.sq_base + 64'(32 * host.sq_tail), 32, 1, 0, AxiRespSlverr, 1);
        stress_submit(desc, chunk, StatusDesc);
        stress_wait(3000);
        continue;
      end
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
