// =============================================================================
// cgn_tb_sb.svh
// Completion scoreboard in ring order
// =============================================================================

class cgn_tb_sb;

  cgn_cfg_t        cfg;
  cgn_tb_chunk     pending         [ $];
  cgn_tb_chunk     finished        [ $];
  int unsigned     status_count    [ 5];
  longint unsigned saturation_sum;
  int unsigned     floor_hits;
  int unsigned     quality_checks;
  int unsigned     next_seq;

  // Slot view kept by the test, as software would
  cgn_slot_state_e slot_state      [];
  longint unsigned slot_model      [];
  int unsigned     slot_max_samples[];

  function new(cgn_cfg_t tb_cfg);
    cfg              = tb_cfg;
    slot_state       = new[cfg.NumSlots];
    slot_model       = new[cfg.NumSlots];
    slot_max_samples = new[cfg.NumSlots];
    foreach (slot_state[i]) slot_state[i] = SlotEmpty;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------
  // max_samples follows from the product of the strides in the model image. The product is held at
  // MaxSamples, which already sets the limit, so that 32 layers of stride 6 do not overflow it.
  function void slot_loaded(int unsigned slot, longint unsigned model_addr);
    bit              [255:0] beat;
    cgn_model_hdr_t          header;
    cgn_layer_t              layer;
    longint unsigned         product = 1;
    longint unsigned         limit;
    cgn_dram_read_beat(model_addr, beat);
    header = beat;
    for (int unsigned l = 0; l < header.layers; l++) begin
      cgn_dram_read_beat(model_addr + 64'(ModelLayerOffset) + 64'(32 * l), beat);
      layer = beat;
      product *= (layer.stride == 0) ? 64'd1 : 64'(layer.stride);
      if (product > 64'(cfg.MaxSamples)) product = 64'(cfg.MaxSamples);
    end
    limit                  = longint'(cfg.MaxFrames) * product;
    slot_model[slot]       = model_addr;
    slot_max_samples[slot] = (limit < 64'(cfg.MaxSamples)) ? 32'(limit) : cfg.MaxSamples;
    slot_state[slot]       = SlotValid;
  endfunction

  function cgn_status_e predict_status(cgn_desc_t desc);
    if (desc.flags != 0 || desc.reserved != 0) return StatusParam;
    if (desc.samples == 0 || 32'(desc.samples) > cfg.MaxSamples) return StatusParam;
    if (desc.sample_addr[4:0] != 0 || desc.result_addr[4:0] != 0) return StatusParam;
    if (desc.sample_addr[63:40] != 0 || desc.result_addr[63:40] != 0) return StatusParam;
    if (desc.sample_addr + 2 * 64'(desc.samples) > 64'h100_0000_0000) return StatusParam;
    if (desc.result_addr + 64'(ResultAreaBytes) > 64'h100_0000_0000) return StatusParam;
    if (32'(desc.slot) >= cfg.NumSlots) return StatusSlot;
    if (slot_state[desc.slot] != SlotValid) return StatusSlot;
    if (32'(desc.samples) > slot_max_samples[desc.slot]) return StatusParam;
    return StatusOk;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected chunks
  // ---------------------------------------------------------------------------
  function cgn_tb_chunk add(cgn_desc_t desc, int unsigned beam, int unsigned mad_floor,
                            longint unsigned now);
    cgn_tb_chunk chunk = new();
    chunk.seq           = next_seq++;
    chunk.desc          = desc;
    chunk.beam          = beam;
    chunk.mad_floor     = mad_floor;
    chunk.post_cycle    = now;
    chunk.expect_status = predict_status(desc);
    if (chunk.expect_status == StatusOk) begin
      chunk.handle = cgn_model_predict(
          slot_model[desc.slot],
          desc.sample_addr,
          32'(desc.samples),
          beam,
          mad_floor,
          cfg.ArrayDim,
          cfg.AccDepth,
          chunk.predicted
      );
    end else begin
      mark_result_area(desc.result_addr);
    end
    pending.push_back(chunk);
    return chunk;
  endfunction

  // A rejected chunk's result area holds a pattern that must survive.
  localparam bit [255:0] Sentinel = {8{32'hA5C3_5A3C}};

  function void mark_result_area(longint unsigned addr);
    if (addr[4:0] != 0 || addr >= (64'd1 << 40)) return;
    for (int unsigned i = 0; i < ResultAreaBytes / 32; i++) begin
      cgn_dram_write_beat(addr + 64'(32 * i), Sentinel, '1);
    end
  endfunction

  function int unsigned check_result_area_untouched(longint unsigned addr);
    bit [255:0] beat;
    int unsigned bad = 0;
    if (addr[4:0] != 0 || addr >= (64'd1 << 40)) return 0;
    for (int unsigned i = 0; i < ResultAreaBytes / 32; i++) begin
      cgn_dram_read_beat(addr + 64'(32 * i), beat);
      if (beat != Sentinel) bad++;
    end
    return bad;
  endfunction

  // ---------------------------------------------------------------------------
  // Completion check
  // ---------------------------------------------------------------------------
  function void check(cgn_cpl_t cpl, int unsigned index, bit phase, longint unsigned now);
    cgn_tb_chunk chunk;
    cgn_cpl_t    expected;
    cgn_cpl_t    mask;
    string       where;
    if (pending.size() == 0) begin
      tb_fail($sformatf(
              "completion at ring index %0d with no descriptor outstanding: tag %h status %0d",
              index,
              cpl.tag,
              cpl.status
              ));
      return;
    end
    chunk = pending.pop_front();
    chunk.cpl_cycle = now;
    where = $sformatf("completion %0d (ring index %0d, tag %h)", chunk.seq, index, chunk.desc.tag);

    mask = '1;
    if (chunk.expect_status == StatusOk) begin
      expected = chunk.predicted;
    end else begin
      expected = '0;
    end
    // A DESC completion carries only its status and phase.
    if (chunk.expect_status != StatusDesc) begin
      expected.tag  = chunk.desc.tag;
      expected.slot = chunk.desc.slot;
    end
    expected.status              = 8'(chunk.expect_status);
    expected.flags[CplFlagPhase] = phase;

    // BUS keeps tag, slot and status; median, MAD and saturations are free.
    if (chunk.expect_bus || (chunk.allow_bus && cpl.status == 8'(StatusBus))) begin
      expected.status             = 8'(StatusBus);
      expected.bases              = '0;
      expected.frames             = '0;
      mask.median                 = '0;
      mask.mad                    = '0;
      mask.saturations            = '0;
      mask.flags[CplFlagFloorHit] = 1'b0;
    end

    if ((cpl & mask) != (expected & mask)) begin
      tb_fail($sformatf("%s mismatch", where));
      $display(
          "    observed: tag %h status %0d flags %02h bases %0d frames %0d sat %0d slot %0d median %0d mad %0d",
          cpl.tag, cpl.status, cpl.flags, cpl.bases, cpl.frames, cpl.saturations, cpl.slot,
          cpl.median, cpl.mad);
      $display(
          "    expected: tag %h status %0d flags %02h bases %0d frames %0d sat %0d slot %0d median %0d mad %0d",
          expected.tag, expected.status, expected.flags, expected.bases, expected.frames,
          expected.saturations, expected.slot, expected.median, expected.mad);
      if (cpl.reserved_lo != 0 || cpl.reserved_hi != 0) $display("    reserved bytes not zero");
    end else begin
      tb_pass();
    end

    if (cpl.status < 5) status_count[cpl.status[2:0]]++;
    saturation_sum += 64'(cpl.saturations);
    if (cpl.flags[CplFlagFloorHit]) floor_hits++;

    if (cpl.status == 8'(StatusOk) && chunk.handle >= 0) begin
      int mismatches = cgn_model_check_result(chunk.handle, chunk.desc.result_addr);
      if (cpl.bases > 0) quality_checks++;
      tb_check(mismatches == 0, $sformatf("%s: %0d result area mismatches", where, mismatches));
    end else if (chunk.expect_status inside {StatusSlot, StatusParam, StatusDesc}) begin
      int unsigned bad = check_result_area_untouched(chunk.desc.result_addr);
      tb_check(bad == 0, $sformatf("%s: %0d result beats written for a rejected chunk", where, bad
               ));
    end

    if (chunk.dump && dump_dir != "") write_chunk_dump(chunk, cpl);
    finished.push_back(chunk);
  endfunction

  // ---------------------------------------------------------------------------
  // Chunk summary for the NumPy checks
  // ---------------------------------------------------------------------------
  function void write_chunk_dump(cgn_tb_chunk chunk, cgn_cpl_t cpl);
    string         dir;
    string         bases;
    bit    [255:0] beat;
    int            fd;
    dir = $sformatf("%s/chunk%08h", dump_dir, chunk.desc.tag);
    void'($system({"mkdir -p ", dir}));
    if (chunk.handle >= 0) cgn_model_dump(chunk.handle, dir);
    bases = "";
    for (int unsigned i = 0; i < cpl.bases; i++) begin
      if (i % 32 == 0) cgn_dram_read_beat(chunk.desc.result_addr + 64'(i), beat);
      bases = {bases, string'(beat[8*(i%32)+:8])};
    end
    fd = $fopen({dir, "/chunk.txt"}, "w");
    if (fd == 0) return;
    $fdisplay(fd, "tag %0d", chunk.desc.tag);
    $fdisplay(fd, "slot %0d", chunk.desc.slot);
    $fdisplay(fd, "samples %0d", chunk.desc.samples);
    $fdisplay(fd, "beam %0d", chunk.beam);
    $fdisplay(fd, "mad_floor %0d", chunk.mad_floor);
    $fdisplay(fd, "array_dim %0d", cfg.ArrayDim);
    $fdisplay(fd, "status %0d", cpl.status);
    $fdisplay(fd, "frames %0d", cpl.frames);
    $fdisplay(fd, "nbases %0d", cpl.bases);
    $fdisplay(fd, "bases %s", bases);
    $fclose(fd);
  endfunction

  function void free_all();
    foreach (finished[i]) begin
      if (finished[i].handle >= 0) cgn_model_free(finished[i].handle);
      finished[i].handle = -1;
    end
    finished.delete();
  endfunction

endclass
