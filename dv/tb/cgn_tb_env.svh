// =============================================================================
// cgn_tb_env.svh
// Test environment and top-level tests
// =============================================================================

class cgn_tb_env;

  virtual cgn_tb_if vif;
  cgn_cfg_t         cfg;
  int unsigned      seed;
  cgn_tb_dram       dram;
  cgn_tb_lite       lite;
  cgn_tb_host       host;
  cgn_tb_sb         sb;

  int unsigned      beam          = 8;
  int unsigned      mad_floor     = 1;
  int unsigned      chunk_id;
  int unsigned      poll_interval = 32;
  longint unsigned  drain_timeout = 4000000;

  function new(virtual cgn_tb_if tb_vif, cgn_cfg_t tb_cfg, int unsigned tb_seed);
    vif  = tb_vif;
    cfg  = tb_cfg;
    seed = tb_seed;
    dram = new();
    lite = new(vif);
    host = new(vif, lite, cfg);
    sb   = new(cfg);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and bring-up
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int unsigned cycles = 8);
    @(negedge vif.clk_i);
    vif.rst_req = 1'b1;
    repeat (cycles) @(negedge vif.clk_i);
    vif.rst_req = 1'b0;
    @(posedge vif.clk_i);
  endtask

  task automatic check_reset_values();
    logic [31:0] data;
    host.expect_reg(RegId, IdValue, '1, "ID");
    host.expect_reg(RegCfgArray, {
                    8'(cfg.NumLanes), 8'(cfg.NumSlots), 8'(cfg.SpadBanks), 8'(cfg.ArrayDim)}, '1,
                    "CFG_ARRAY");
    host.expect_reg(RegCfgSpad, cfg.SpadBytes, '1, "CFG_SPAD");
    host.expect_reg(RegCfgLimits, {
                    8'(cfg.RawAreas), 8'(cfg.RobDepth), 8'(cfg.MaxLayers), 8'(cfg.MaxBeam)}, '1,
                    "CFG_LIMITS");
    host.expect_reg(RegCfgChunk, {16'(cfg.MaxFrames), 16'(cfg.MaxSamples)}, '1, "CFG_CHUNK");
    host.expect_reg(RegCtrl, 0, '1, "CTRL");
    host.expect_reg(RegSqHead, 0, 32'hFFFF, "SQ_HEAD");
    host.expect_reg(RegCqTail, 0, 32'hFFFF, "CQ_TAIL");
    host.expect_reg(RegEvents, 0, 32'h3F, "EVENTS");
    host.expect_reg(RegBeamActive, 8, 32'h3F, "BEAM_WIDTH_ACTIVE");
    host.expect_reg(RegMadActive, 1, 32'hFFFF, "MAD_FLOOR_ACTIVE");
    for (int unsigned s = 0; s < cfg.NumSlots; s++) begin
      host.expect_reg(RegSlotStatus + 4 * s, 0, 32'h1F77, $sformatf("SLOT_STATUS[%0d]", s));
    end
    host.counter(CntCplOk, data);
    tb_check(data == 0, $sformatf("CPL_OK counter %0d after reset", data));
    beam      = 8;
    mad_floor = 1;
  endtask

  task automatic start(int unsigned sq_entries = 16, int unsigned cq_entries = 16);
    apply_reset();
    check_reset_values();
    host.setup_rings(SqBase, sq_entries, CqBase, cq_entries);
    host.enable(1);
  endtask

  function longint unsigned model_addr(int unsigned slot);
    return ModelBase + ModelStride * 64'(slot);
  endfunction

  function longint unsigned weight_addr(int unsigned slot);
    return WeightBase + WeightStride * 64'(slot);
  endfunction

  function bit build_net(int unsigned slot, int kind, int unsigned net_seed);
    int bytes = cgn_net_build(
        net_seed,
        kind,
        model_addr(
            slot
        ),
        weight_addr(
            slot
        ),
        cfg.ArrayDim,
        cfg.SpadBytes,
        cfg.RawAreas,
        cfg.AccDepth
    );
    if (bytes < 0) begin
      tb_info($sformatf("network kind %0d does not fit this configuration", kind));
      return 0;
    end
    tb_info($sformatf("slot %0d: network kind %0d, %0d weight bytes", slot, kind, bytes));
    return 1;
  endfunction

  task automatic bring_up(int unsigned slot, int kind, int unsigned net_seed);
    if (!build_net(slot, kind, net_seed)) begin
      tb_fail($sformatf("cannot build network kind %0d", kind));
      return;
    end
    host.bring_up(slot, model_addr(slot));
    sb.slot_loaded(slot, model_addr(slot));
  endtask

  // Brings up the first kind in the list that fits this configuration.
  task automatic bring_up_first_fit(int unsigned slot, int kinds[$], int unsigned net_seed);
    foreach (kinds[i]) begin
      if (build_net(slot, kinds[i], net_seed)) begin
        host.bring_up(slot, model_addr(slot));
        sb.slot_loaded(slot, model_addr(slot));
        return;
      end
    end
    tb_fail($sformatf("no network kind fits slot %0d", slot));
  endtask

  task automatic set_shadow(int unsigned new_beam, int unsigned new_floor);
    host.set_beam_floor(new_beam, new_floor);
    beam      = new_beam;
    mad_floor = new_floor;
  endtask

  // ---------------------------------------------------------------------------
  // Chunks
  // ---------------------------------------------------------------------------
  function cgn_desc_t make_desc(int unsigned slot, int unsigned samples, int pattern);
    cgn_desc_t   desc;
    int unsigned id = chunk_id++;
    desc             = '0;
    desc.tag         = {seed[11:0], 20'(id)};
    desc.samples     = 16'(samples);
    desc.slot        = 8'(slot);
    desc.sample_addr = SampleBase + SampleStride * 64'(id % 4096);
    desc.result_addr = ResultBase + ResultStride * 64'(id % 65536);
    if (samples > 0) cgn_samples_build(seed * 7919 + id, pattern, samples, desc.sample_addr);
    return desc;
  endfunction

  function int unsigned max_samples(int unsigned slot);
    return sb.slot_max_samples[slot];
  endfunction

  task automatic submit(cgn_desc_t desc, output cgn_tb_chunk chunk);
    chunk      = sb.add(desc, beam, mad_floor, vif.cycle);
    chunk.dump = (dump_dir != "");
    if (chunk.dump) dump_tag[desc.tag] = 1'b1;
    host.post(desc);
  endtask

  task automatic submit_simple(cgn_desc_t desc);
    cgn_tb_chunk chunk;
    submit(desc, chunk);
  endtask

  // Reads every completion that has arrived; returns the number read.
  task automatic poll(output int unsigned count);
    cgn_cpl_t    cpl;
    bit          found;
    int unsigned index;
    count = 0;
    do begin
      bit phase = host.cq_phase;
      host.poll_cpl(cpl, found, index);
      if (found) begin
        sb.check(cpl, index, phase, vif.cycle);
        count++;
      end
    end while (found);
  endtask

  task automatic drain(longint unsigned timeout = 0);
    longint unsigned limit;
    int unsigned     count;
    limit = vif.cycle + ((timeout == 0) ? drain_timeout : timeout);
    while (sb.pending.size() > 0 && vif.cycle < limit) begin
      host.wait_cycles(poll_interval);
      poll(count);
    end
    tb_check(sb.pending.size() == 0, $sformatf(
             "%0d descriptors without completion after the drain timeout", sb.pending.size()));
  endtask

  // Posts while the ring has room and reads completions as they arrive.
  task automatic stream(cgn_desc_t descs[$]);
    int unsigned count;
    cgn_tb_chunk chunk;
    foreach (descs[i]) begin
      while (host.sq_full()) begin
        host.wait_cycles(poll_interval);
        poll(count);
        host.refresh_sq_head();
      end
      submit(descs[i], chunk);
      poll(count);
    end
    drain();
  endtask

  // No further completion appears, and the status counters agree.
  task automatic final_checks(bit check_counters = 1);
    cgn_cpl_t           cpl;
    bit                 found;
    int unsigned        index;
    logic        [31:0] value;
    tb_info($sformatf(
            "completions: OK %0d, SLOT %0d, PARAM %0d, BUS %0d, DESC %0d",
            sb.status_count[StatusOk],
            sb.status_count[StatusSlot],
            sb.status_count[StatusParam],
            sb.status_count[StatusBus],
            sb.status_count[StatusDesc]
            ));
    host.wait_cycles(2000);
    host.poll_cpl(cpl, found, index);
    tb_check(!found, $sformatf("extra completion at ring index %0d (tag %h)", index, cpl.tag));
    if (!check_counters) return;
    for (int unsigned i = CntCplOk; i <= CntCplDesc; i++) begin
      host.counter(i, value);
      tb_check(value == sb.status_count[i], $sformatf(
               "completion counter %0d reads %0d, scoreboard saw %0d", i, value, sb.status_count[i]
               ));
    end
    host.counter(CntSaturations, value);
    tb_check(value == 32'(sb.saturation_sum), $sformatf(
             "SATURATIONS counter %0d, completions sum to %0d", value, sb.saturation_sum));
    host.counter(CntFloorHits, value);
    tb_check(value == sb.floor_hits, $sformatf(
             "FLOOR_HITS counter %0d, completions flag %0d", value, sb.floor_hits));
    wait_idle();
  endtask

  task automatic wait_idle(int unsigned timeout = 20000);
    logic [31:0] data;
    int unsigned waited = 0;
    do begin
      host.wait_cycles(32);
      waited += 32;
      host.rd(RegStatus, data);
    end while (!data[0] && waited < timeout);
    tb_check(data[0] == 1'b1, "STATUS.IDLE not set with no work outstanding");
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  task automatic run(string name);
    tb_info($sformatf("test %s, seed %0d, ArrayDim %0d", name, seed, cfg.ArrayDim));
    case (name)
      "smoke":       test_smoke();
      "two_slots":   test_two_slots();
      "reject":      test_reject();
      "mad_floor":   test_mad_floor();
      "cpl_error":   test_cpl_error();
      "bus_error":   test_bus_error();
      "random":      test_random();
      "reset":       test_reset();
      "slot_swap":   test_slot_swap();
      "slot_swap_reads": test_slot_swap_reads();
      "retire_busy": test_retire_busy();
      "perf":        test_perf();
      "lanes":       test_lanes();
      "slot_cmds":   test_slot_cmds();
      "decode":      test_decode();
      "greedy_w1":   test_greedy_w1();
      "all_blank":   test_all_blank();
      "repeat_split": test_repeat_split();
      "short_chunks": test_short_chunks();
      "retire_queued": test_retire_queued();
      "dw_narrow":   test_dw_narrow();
      "dw_edge":     test_dw_edge();
      "dw_split_word": test_dw_split_word();
      "dw_stride_reject": test_dw_stride_reject();
      "slot_churn":  test_slot_churn();
      "reg_race":    test_reg_race();
      "ring_regs":   test_ring_regs();
      "cmd_refused": test_cmd_refused();
      "axi_stress":  test_axi_stress();
      "soak":        test_soak();
      "err_timing":  test_err_timing();
      "reg_map":     test_reg_map();
      "ring_place":  test_ring_place();
      "area_top":    test_area_top();
      "stale_fetch": test_stale_fetch();
      "reset_phases": test_reset_phases();
      "event_mask":  test_event_mask();
      "slot_matrix": test_slot_matrix();
      "reg_port":    test_reg_port();
      "halt_busy":   test_halt_busy();
      "err_matrix":  test_err_matrix();
      "sq_rewind":   test_sq_rewind();
      "abort_reload": test_abort_reload();
      "max_layers":  test_max_layers();
      "meet":        test_meet();
      "b2b_stage":   test_b2b_stage();
      "tie_order":   test_tie_order();
      "sat_head":    test_sat_head();
      "weight_bounds": test_weight_bounds();
      "bus_fields":  test_bus_fields();
      "halt_fetch":  test_halt_fetch();
      "reverify":    test_reverify();
      "array_counters": test_array_counters();
      "ring_unset":  test_ring_unset();
      "cmd_pending": test_cmd_pending();
      "verify_rules": test_verify_rules();
      "raw_areas":   test_raw_areas();
      "dw_wait":     test_dw_wait();
      "read_order":  test_read_order();
      "cpl_order":   test_cpl_order();
      "cpl_first":   test_cpl_first();
      "commit_race": test_commit_race();
      "idle_held":   test_idle_held();
      "refs_full":   test_refs_full();
      "desc_bounds": test_desc_bounds();
      "ring_fit":    test_ring_fit();
      "cq_phase":    test_cq_phase();
      "fetch_stop":  test_fetch_stop();
      "halt_desc":   test_halt_desc();
      "requant_rails": test_requant_rails();
      "cpl_clear":   test_cpl_clear();
      "slot_cycles": test_slot_cycles();
      "int8_hold":   test_int8_hold();
      "erase_window": test_erase_window();
      default:       tb_fail($sformatf("unknown test %s", name));
    endcase
    sb.free_all();
  endtask

  `include "cgn_tb_tests.svh"
  `include "cgn_tb_tests_corner.svh"
  `include "cgn_tb_tests_churn.svh"
  `include "cgn_tb_tests_regs.svh"
  `include "cgn_tb_stress_host.svh"
  `include "cgn_tb_tests_stress.svh"
  `include "cgn_tb_tests_errors.svh"
  `include "cgn_tb_tests_edges.svh"
  `include "cgn_tb_tests_audit.svh"
  `include "cgn_tb_tests_meet.svh"
  `include "cgn_tb_tests_stage.svh"
  `include "cgn_tb_tests_ties.svh"
  `include "cgn_tb_tests_sathead.svh"
  `include "cgn_tb_tests_spec.svh"
  `include "cgn_tb_tests_rules.svh"
  `include "cgn_tb_tests_order.svh"
  `include "cgn_tb_tests_hold.svh"
  `include "cgn_tb_tests_rails.svh"
  `include "cgn_tb_tests_events.svh"
  `include "cgn_tb_tests_slot_cycles.svh"
  `include "cgn_tb_tests_int8hold.svh"
  `include "cgn_tb_tests_erase.svh"
  `include "cgn_tb_tests_swap_reads.svh"

endclass
