// =============================================================================
// cgn_tb_tests_rails.svh
// Requantizer results past both rails
// =============================================================================

// -----------------------------------------------------------------------------
// requant_rails
// -----------------------------------------------------------------------------
localparam int RailLevel = 30000;
localparam int RailSteps[16] = '{
    0, 800, 50, -3000, 100, -50, 3000, -100, 200, -800, 10, -200, 400, -10, -400, 0
};

// Each offset is held for four samples. In the longer chunks the median is the level and the MAD
// is 100, so the INT8 input takes the values 0, +-2, +-8, +-16, +-32, +-64, 127 and -128.
function automatic void write_rail_samples(longint unsigned addr, int unsigned count);
  for (int unsigned i = 0; i < count; i += 2) begin
    int unsigned first = 32'(RailLevel + RailSteps[(i/4)%16]);
    int unsigned second = 32'(RailLevel + RailSteps[((i+1)/4)%16]);
    cgn_dram_write32(addr + 64'(2 * i), {second[15:0], first[15:0]});
  end
endfunction

// Results of every layer of the chunks, from the model: q past the upper or lower rail with the
// result on that rail, results inside the rails, and both kinds on channels of shift 0.
task automatic count_rails(cgn_tb_chunk chunks[$], output int unsigned above[],
                           output int unsigned below[], output int unsigned in_range[],
                           output int unsigned zero_clamped[], output int unsigned zero_in_range[]);
  bit             [255:0] beat;
  cgn_model_hdr_t         header;
  cgn_layer_t             layers [$];
  cgn_dram_read_beat(model_addr(0), beat);
  header = beat;
  for (int unsigned l = 0; l < header.layers; l++) begin
    cgn_dram_read_beat(model_addr(0) + 64'(ModelLayerOffset) + 64'(32 * l), beat);
    layers.push_back(beat);
  end
  above         = new[layers.size()];
  below         = new[layers.size()];
  in_range      = new[layers.size()];
  zero_clamped  = new[layers.size()];
  zero_in_range = new[layers.size()];

  foreach (layers[l]) begin
    bit      head = l == layers.size() - 1;
    longint  top = head ? 32767 : 127;
    longint  bottom = -top - 1;
    bit      zero_shift[] = new[32'(layers[l].cout)];
    for (int unsigned c = 0; c < 32'(layers[l].cout); c++) begin
      longint unsigned at = header.weight_addr + 64'(layers[l].param_off) + 64'(8 * c + 4);
      logic [31:0] word = cgn_dram_read32(at);
      zero_shift[c] = word[23:16] == 0;
    end
    foreach (chunks[i]) begin
      int steps = cgn_model_layer_steps(chunks[i].handle, l);
      for (int t = 0; t < steps; t++) begin
        for (int c = 0; c < 32'(layers[l].cout); c++) begin
          longint q = cgn_model_requant(chunks[i].handle, l, t, c);
          int     result = cgn_model_result(chunks[i].handle, l, t, c);
          bit     clamped = 0;
          if (q > top && longint'(result) == top) begin
            above[l]++;
            clamped = 1;
          end else if (q < bottom && longint'(result) == bottom) begin
            below[l]++;
            clamped = 1;
          end else if (q <= top && q >= bottom) begin
            in_range[l]++;
          end
          if (zero_shift[c] && clamped) zero_clamped[l]++;
          if (zero_shift[c] && q <= top && q >= bottom) zero_in_range[l]++;
        end
      end
    end
  end
endtask

task automatic test_requant_rails();
  cgn_tb_chunk chunks[$];
  cgn_tb_chunk chunk;
  cgn_desc_t   desc;
  int unsigned widths[3] = '{8, 32, 1};
  int unsigned lengths[7] = '{3072, 1500, 97, 3072, 640, 7, 1};
  int unsigned groups[7] = '{0, 0, 0, 1, 1, 2, 2};
  int          patterns[3] = '{0, 3, 4};
  int unsigned above[];
  int unsigned below[];
  int unsigned in_range[];
  int unsigned zero_clamped[];
  int unsigned zero_in_range[];
  bit          int8_rails = 0;
  bit          zero_both = 0;
  int          last;
  start();
  bring_up(0, 13, seed);

  // Fixed samples at each width
  foreach (widths[w]) begin
    set_shadow(widths[w], 1);
    foreach (lengths[i]) begin
      if (groups[i] != w) continue;
      desc = make_desc(0, lengths[i], 0);
      write_rail_samples(desc.sample_addr, lengths[i]);
      submit(desc, chunk);
      chunks.push_back(chunk);
    end
    drain();
  end

  // Seeded random-walk, full-scale and uniform samples
  set_shadow(8, 1);
  foreach (patterns[p]) begin
    submit_simple(make_desc(0, $urandom_range(max_samples(0), 64), patterns[p]));
  end
  drain();
  tb_check(sb.status_count[StatusOk] == chunks.size() + $size(patterns), $sformatf(
           "%0d of %0d chunks completed OK", sb.status_count[StatusOk],
           chunks.size() + $size(patterns)));

  // Rails reached by the fixed chunks
  count_rails(chunks, above, below, in_range, zero_clamped, zero_in_range);
  last = above.size() - 1;
  foreach (above[l]) begin
    tb_info($sformatf("rails: layer %0d, %0d above, %0d below, %0d inside", l, above[l], below[l],
                      in_range[l]));
    tb_info($sformatf("rails: layer %0d, shift 0 on %0d clamped and %0d inside", l, zero_clamped[l],
                      zero_in_range[l]));
    tb_check(in_range[l] > 0, $sformatf("layer %0d has no result inside the rails", l));
    if (l < last && above[l] > 0 && below[l] > 0) int8_rails = 1;
    if (zero_clamped[l] > 0 && zero_in_range[l] > 0) zero_both = 1;
  end
  tb_check(last >= 1 && int8_rails, "no hidden layer past both INT8 rails");
  tb_check(last >= 0 && above[last] > 0, "no logit past +32,767");
  tb_check(last >= 0 && below[last] > 0, "no logit past -32,768");
  tb_check(zero_both, "no layer with shift 0 both on a clamped result and on one inside the rails");
  final_checks();
endtask
