// =============================================================================
// cgn_tb_tests_int8hold.svh
// INT8 input written while the normalizer's port is busy with a later chunk's samples
// =============================================================================

// -----------------------------------------------------------------------------
// int8_hold
// -----------------------------------------------------------------------------
// Sample bytes of a chunk whose read bursts have returned their last beat
function automatic longint unsigned int8_hold_returned(cgn_desc_t desc);
  longint unsigned lo = desc.sample_addr;
  longint unsigned hi = desc.sample_addr + 64'(2 * 32'(desc.samples));
  longint unsigned bytes = 0;
  foreach (dram.rd_log[i]) begin
    longint unsigned first = dram.rd_log[i].addr;
    longint unsigned last = first + (64'(dram.rd_log[i].len) + 1) * 64'(BeatBytes);
    if (dram.rd_log[i].id != axi_id_t'(AxiIdSample) || last <= lo || first >= hi) continue;
    bytes += ((last < hi) ? last : hi) - ((first > lo) ? first : lo);
  end
  return bytes;
endfunction

// Cycle of the first sample read address of a chunk, 0 while none was taken
function automatic longint unsigned int8_hold_first_ar(cgn_desc_t desc);
  foreach (dram.ax_log[i]) begin
    if (dram.ax_log[i].write || dram.ax_log[i].id != AxiIdSample) continue;
    if (dram.ax_log[i].addr == desc.sample_addr) return dram.ax_log[i].cycle;
  end
  return 0;
endfunction

// Cycles of the first and last returned sample burst of a chunk
task automatic int8_hold_window(cgn_desc_t desc, output longint unsigned first_cycle,
                                output longint unsigned last_cycle);
  longint unsigned lo = desc.sample_addr;
  longint unsigned hi = desc.sample_addr + 64'(2 * 32'(desc.samples));
  first_cycle = 0;
  last_cycle  = 0;
  foreach (dram.rd_log[i]) begin
    if (dram.rd_log[i].id != axi_id_t'(AxiIdSample)) continue;
    if (dram.rd_log[i].addr < lo || dram.rd_log[i].addr >= hi) continue;
    if (first_cycle == 0 || dram.rd_log[i].cycle < first_cycle) first_cycle = dram.rd_log[i].cycle;
    if (dram.rd_log[i].cycle > last_cycle) last_cycle = dram.rd_log[i].cycle;
  end
endtask

// On the MaxLayers program (kind 10), whose layers take longer than the normalization of a chunk
// of the slot's limit, a first chunk of the slot's limit runs its layers while a second chunk is
// normalized, and a third chunk of the slot's limit waits for a raw area. The third takes the
// first chunk's area once the first is normalized, so its first sample read marks the start of
// the second chunk's normalization. The first trial of each length of the second chunk also
// posts a fourth chunk, which takes the second chunk's area once the second is normalized, and
// so times that normalization. In the later trials the third chunk's sample data is held in the
// DRAM model and released 25 % to 70 % of the second chunk's length in cycles before that
// normalization ends, in its last part, where the INT8 input is written, while the first chunk's
// layers keep the scratchpad streams busy. The released beats come back to back, two scratchpad
// words each, and with the bank conflicts of those layers fill the normalizer's port queue while
// INT8 words of the second chunk wait to enter it.
task automatic test_int8_hold();
  cgn_tb_chunk     chunk;
  cgn_tb_chunk     first;
  cgn_tb_chunk     second;
  cgn_tb_chunk     third;
  cgn_tb_chunk     fourth;
  longint unsigned alone;
  longint unsigned limit_cycle;
  longint unsigned third_ar;
  longint unsigned fourth_ar;
  longint unsigned release_at;
  longint unsigned norm_cycles = 0;
  longint unsigned fill_first;
  longint unsigned fill_last;
  longint unsigned lead;
  int unsigned     limit;
  int unsigned     ok_before;
  int unsigned     chunks = 0;
  int unsigned     held = 0;
  int unsigned     in_window = 0;
  int unsigned     lengths [$] = '{5120, 3000};
  int unsigned     percents [$] = '{0, 25, 40, 55, 70};
  int unsigned     trial = 0;
  bit              fixed_mode = dram.fixed_mode;
  int unsigned     fixed_latency = dram.fixed_latency;

  start();
  if (cfg.RawAreas != 2) begin
    tb_fail($sformatf("int8_hold needs two raw areas, this build has %0d", cfg.RawAreas));
    return;
  end
  bring_up(0, 10, seed);
  limit = max_samples(0);

  // Short fixed latency, so that the reserved sample beats return on every cycle once released
  dram.set_fixed(1);
  dram.fixed_latency = 16;
  dram.log_enable    = 1;

  submit(make_desc(0, limit, 0), chunk);
  drain();
  alone = chunk.cpl_cycle - chunk.post_cycle;
  tb_info($sformatf("int8 hold: %0d samples take %0d cycles alone", limit, alone));

  ok_before = sb.status_count[StatusOk];
  foreach (lengths[n]) begin
    int unsigned length = (lengths[n] < limit) ? lengths[n] : limit;
    foreach (percents[k]) begin
      dram.rd_log.delete();
      dram.ax_log.delete();
      submit(make_desc(0, limit, int'(trial % 5)), first);
      submit(make_desc(0, length, int'((trial + 1) % 5)), second);
      chunks += 2;

      // The first trial of a length holds nothing and times the second chunk's normalization
      if (percents[k] == 0) begin
        submit(make_desc(0, limit, int'((trial + 2) % 5)), third);
        submit(make_desc(0, 64, int'((trial + 3) % 5)), fourth);
        chunks += 2;
        drain();
        third_ar    = int8_hold_first_ar(third.desc);
        fourth_ar   = int8_hold_first_ar(fourth.desc);
        norm_cycles = fourth_ar - third_ar;
        tb_check(third_ar != 0 && fourth_ar > third_ar, $sformatf(
                 "trial %0d: sample reads of the third and fourth chunks at %0d and %0d", trial,
                 third_ar, fourth_ar));
        tb_info($sformatf("int8 hold: trial %0d, second chunk of %0d samples normalized from %0d to %0d, %0d cycles",
                          trial, length, third_ar, fourth_ar, norm_cycles));
        trial++;
        continue;
      end

      // Sample data is held once the second chunk's samples are all in
      limit_cycle = vif.cycle + drain_timeout;
      while (int8_hold_returned(second.desc) < 64'(2 * length) && vif.cycle < limit_cycle) begin
        host.wait_cycles(4);
      end
      tb_check(int8_hold_returned(second.desc) == 64'(2 * length), $sformatf(
               "trial %0d: the second chunk's samples did not all return", trial));
      dram.r_hold_until[AxiIdSample] = '1;
      submit(make_desc(0, limit, int'((trial + 2) % 5)), third);
      chunks++;

      // The third chunk dispatches once the first is normalized
      while (int8_hold_first_ar(third.desc) == 0 && vif.cycle < limit_cycle) host.wait_cycles(1);
      third_ar   = int8_hold_first_ar(third.desc);
      lead       = 64'(length) * 64'(percents[k]) / 100;
      release_at = third_ar + norm_cycles - lead;
      tb_check(third_ar != 0 && vif.cycle < release_at, $sformatf(
               "trial %0d: sample read of the third chunk at %0d, release at %0d", trial, third_ar,
               release_at));
      dram.r_hold_until[AxiIdSample] = release_at;
      drain();
      dram.r_hold_until[AxiIdSample] = 0;

      int8_hold_window(third.desc, fill_first, fill_last);
      tb_info($sformatf({"int8 hold: trial %0d, second chunk of %0d samples normalized from %0d, third ",
                         "chunk's samples released at %0d, %0d cycles before the end, and returned %0d..%0d"},
                        trial, length, third_ar, release_at, lead, fill_first, fill_last));
      tb_check(fill_first >= release_at, $sformatf(
               "trial %0d: a sample burst of the third chunk returned at %0d, before the release at %0d",
               trial, fill_first, release_at));
      if (fill_first >= release_at && fill_first < third_ar + norm_cycles) in_window++;
      held++;
      trial++;
    end
  end
  tb_check(sb.status_count[StatusOk] - ok_before == chunks, $sformatf(
           "%0d of %0d chunks completed OK", sb.status_count[StatusOk] - ok_before, chunks));
  tb_check(in_window == held, $sformatf(
           "%0d of %0d held sample bursts returned before the end of the chunk ahead's normalization",
           in_window, held));

  dram.log_enable    = 0;
  dram.fixed_mode    = fixed_mode;
  dram.fixed_latency = fixed_latency;
  final_checks();
endtask
