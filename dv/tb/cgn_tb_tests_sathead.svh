// =============================================================================
// cgn_tb_tests_sathead.svh
// Log-softmax of frames with saturated logits
// =============================================================================

// -----------------------------------------------------------------------------
// sat_head
// -----------------------------------------------------------------------------
task automatic test_sat_head();
  localparam int NearClamp = 32000;
  cgn_tb_chunk chunks[$];
  cgn_tb_chunk chunk;
  int unsigned widths[3] = '{1, 8, 32};
  int unsigned checks_before;
  int unsigned with_bases = 0;
  int unsigned saturated = 0;
  int unsigned frames = 0;
  start();
  bring_up(0, 12, seed);
  checks_before = sb.quality_checks;

  // Chunks at each width
  foreach (widths[w]) begin
    set_shadow(widths[w], 1);
    for (int i = 0; i < 4; i++) begin
      submit(make_desc(0, $urandom_range(max_samples(0), 64), 0), chunk);
      chunks.push_back(chunk);
    end
    drain();
  end

  // Saturated frames in the model
  foreach (chunks[i]) begin
    cgn_cpl_t cpl = predicted_cpl(chunks[i]);
    for (int unsigned f = 0; f < cpl.frames; f++) begin
      bit [79:0]   logits;
      int unsigned near_clamp = 0;
      cgn_model_logits(chunks[i].handle, f, logits);
      for (int unsigned c = 0; c < 5; c++) begin
        if (32'($signed(logits[16*c+:16])) >= NearClamp) near_clamp++;
      end
      if (near_clamp > 1) saturated++;
    end
    frames += 32'(cpl.frames);
    if (cpl.bases > 0) with_bases++;
  end
  tb_info($sformatf("sat head: %0d of %0d frames with two or more logits saturated", saturated,
                    frames));
  tb_check(saturated > 0, "no frame with two saturated logits");

  // Completions and result checks
  tb_check(sb.status_count[StatusOk] == chunks.size(), $sformatf(
           "%0d of %0d chunks completed OK", sb.status_count[StatusOk], chunks.size()));
  tb_check(with_bases > 0, "no chunk with a base");
  tb_check(sb.quality_checks - checks_before >= with_bases, $sformatf(
           "qualities compared for %0d of %0d chunks with bases", sb.quality_checks - checks_before,
           with_bases));
  final_checks();
endtask
