// =============================================================================
// tb_cgn_sig_env.sv
// Normalizer stimulus, DMA and scratchpad models, checks
// =============================================================================

module tb_cgn_sig_env
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnDefaultCfg,
  parameter int unsigned Seed      = 1,
  parameter int unsigned NumChunks = 60
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   passed_o,
  output int   failed_o
);

  localparam int unsigned Bytes     = Cfg.ArrayDim;
  localparam int unsigned VecWidth  = Bytes * 8;
  localparam int unsigned NumWords  = Cfg.SpadBytes / Bytes;
  localparam int unsigned Int8Word  = (Cfg.SpadBytes - Int8AreaBytes) / Bytes;
  localparam int unsigned Int8Words = Int8AreaBytes / Bytes;
  localparam int unsigned RawWord   = (Cfg.SpadBytes - Int8AreaBytes
                                          - Cfg.RawAreas * RawAreaBytes) / Bytes;
  localparam int unsigned RawWords    = RawAreaBytes / Bytes;
  localparam int unsigned MaxErrors   = 20;
  localparam int unsigned CycleBudget = 215_000;

  typedef logic [VecWidth-1:0] word_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                    tb_rst_n = 1'b1;
  logic                    chunk_valid;
  cgn_ctx_t                chunk;
  logic                    chunk_ready;
  logic                    norm_valid;
  cgn_norm_rpt_t           norm;
  logic                    raw_free_valid;
  logic [RawAreaWidth-1:0] raw_free_area;
  logic                    smp_req_valid;
  cgn_dma_req_t            smp_req;
  logic                    smp_req_ready;
  logic                    smp_rsp_valid;
  cgn_dma_rdata_t          smp_rsp;
  logic                    smp_rsp_ready;
  logic                    sp_req_valid;
  logic                    sp_req_ready;
  logic                    sp_req_we;
  spad_addr_t              sp_req_addr;
  word_t                   sp_req_wdata;
  logic                    sp_rsp_valid;
  word_t                   sp_rsp_rdata;
  logic                    in_valid;
  cgn_ctx_t                in_chunk;
  logic                    in_ready;
  logic                    in_consumed;

  cgn_sig #(
    .Cfg (Cfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni && tb_rst_n),
    .chunk_valid_i    (chunk_valid),
    .chunk_i          (chunk),
    .chunk_ready_o    (chunk_ready),
    .norm_valid_o     (norm_valid),
    .norm_o           (norm),
    .raw_free_valid_o (raw_free_valid),
    .raw_free_area_o  (raw_free_area),
    .smp_req_valid_o  (smp_req_valid),
    .smp_req_o        (smp_req),
    .smp_req_ready_i  (smp_req_ready),
    .smp_rsp_valid_i  (smp_rsp_valid),
    .smp_rsp_i        (smp_rsp),
    .smp_rsp_ready_o  (smp_rsp_ready),
    .sp_req_valid_o   (sp_req_valid),
    .sp_req_ready_i   (sp_req_ready),
    .sp_req_we_o      (sp_req_we),
    .sp_req_addr_o    (sp_req_addr),
    .sp_req_wdata_o   (sp_req_wdata),
    .sp_rsp_valid_i   (sp_rsp_valid),
    .sp_rsp_rdata_i   (sp_rsp_rdata),
    .in_valid_o       (in_valid),
    .in_chunk_o       (in_chunk),
    .in_ready_i       (in_ready),
    .in_consumed_i    (in_consumed)
  );

  // ---------------------------------------------------------------------------
  // Hand-off after the INT8 writes
  // ---------------------------------------------------------------------------
  logic stalled_handoff;
  int   stalled_handoffs = 0;

  cgn_sig_handoff_check #(
    .Cfg (Cfg)
  ) u_handoff_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni && tb_rst_n),
    .in_valid_i        (in_valid),
    .in_ready_i        (in_ready),
    .in_samples_i      (in_chunk.samples),
    .sp_req_valid_i    (sp_req_valid),
    .sp_req_ready_i    (sp_req_ready),
    .sp_req_we_i       (sp_req_we),
    .sp_req_addr_i     (sp_req_addr),
    .stalled_handoff_o (stalled_handoff)
  );

  always @(posedge clk_i) begin
    if (stalled_handoff) stalled_handoffs++;
  end

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned rng_state = Seed * 32'h9E37_79B9 + 32'd7;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  assign passed_o = passed;
  assign failed_o = failed;

  function automatic void check(string what, longint got, longint want);
    if (got == want) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxErrors) begin
        $display("[sig A=%0d] %s: got %0d, want %0d", Bytes, what, got, want);
      end
    end
  endfunction

  function automatic longint wide(int unsigned value);
    return longint'(value);
  endfunction

  function automatic void fail(string what);
    failed++;
    if (failed <= MaxErrors) begin
      $display("[sig A=%0d] %s", Bytes, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Chunks and reference normalization
  // ---------------------------------------------------------------------------
  int unsigned chunk_samples[NumChunks];
  int unsigned chunk_offset [NumChunks];
  int unsigned chunk_floor [NumChunks];
  int unsigned chunk_scale [NumChunks];
  logic        chunk_err [NumChunks];
  int unsigned chunk_area [NumChunks];
  int unsigned exp_median [NumChunks];
  int unsigned exp_mad [NumChunks];
  int unsigned exp_sat [NumChunks];
  logic        exp_hit [NumChunks];
  cgn_ctx_t    sent_ctx [NumChunks];
  logic [15:0] sample_store [$];
  logic [7:0]  int8_store [$];

  function automatic int unsigned lower_median(int values[$]);
    int sorted[$] = values;
    sorted.sort();
    return sorted[(sorted.size()-1)/2];
  endfunction

  // Chunk numbers index small arrays
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned chunk_mad(int unsigned index);
    int          values [$];
    int          distances [$];
    int unsigned median;
    for (int i = 0; i < chunk_samples[index]; i++) begin
      values.push_back(int'(sample_store[chunk_offset[index]+i]));
    end
    median = lower_median(values);
    foreach (values[i]) begin
      distances.push_back((values[i] < int'(median)) ? int'(median) - values[i] : values[i] - int'(median));
    end
    return lower_median(distances);
  endfunction

  function automatic void reference(int unsigned index);
    int          values [$];
    int          distances [$];
    int unsigned n = chunk_samples[index];
    longint      divisor;
    longint      recip;
    longint      gain;
    int unsigned saturations = 0;
    for (int i = 0; i < n; i++) begin
      values.push_back(int'(sample_store[chunk_offset[index]+i]));
    end
    exp_median[index] = lower_median(values);
    for (int i = 0; i < n; i++) begin
      int delta = values[i] - int'(exp_median[index]);
      distances.push_back(delta < 0 ? -delta : delta);
    end
    exp_mad[index] = lower_median(distances);
    divisor = (exp_mad[index] < chunk_floor[index]) ? longint'(chunk_floor[index])
                                                    : longint'(exp_mad[index]);
    exp_hit[index] = exp_mad[index] < chunk_floor[index];
    recip = (longint'(1) << 24) / divisor;
    gain = (longint'(chunk_scale[index]) * recip) >> 16;
    for (int i = 0; i < n; i++) begin
      longint product = longint'(values[i]) * gain - longint'(exp_median[index]) * gain;
      longint rounded;
      longint clamped;
      if (product >= 0) begin
        rounded = (product + (longint'(1) << 15)) >>> 16;
      end else begin
        rounded = -((-product + (longint'(1) << 15)) >>> 16);
      end
      clamped = rounded > 127 ? 127 : (rounded < -128 ? -128 : rounded);
      if (clamped != rounded) begin
        saturations++;
      end
      int8_store.push_back(8'(clamped));
    end
    exp_sat[index] = saturations;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NumEdges    = 10;
  localparam int unsigned FirstShape  = 8 + NumEdges;
  localparam int unsigned FirstRandom = FirstShape + 8;

  function automatic int unsigned edge_count(int unsigned edge_index);
    int unsigned word_samples = Bytes / 2;
    case (edge_index)
      0:       return 15;
      1:       return 16;
      2:       return 17;
      3:       return word_samples - 1;
      4:       return word_samples;
      5:       return word_samples + 1;
      6:       return Bytes - 1;
      7:       return Bytes;
      8:       return Bytes + 1;
      default: return 2 * Bytes + 1;
    endcase
  endfunction

  function automatic int unsigned pick_count();
    case (rnd_below(
        8
    ))
      0:       return 1 + rnd_below(3);
      1:       return Cfg.MaxSamples;
      2:       return 1 + rnd_below(Cfg.MaxSamples);
      default: return 1 + rnd_below(600);
    endcase
  endfunction

  // Distribution shapes, from adversarial to signal-like
  function automatic void make_chunk(int unsigned index, int unsigned n, int unsigned kind);
    int unsigned level = rnd_below(65536);
    int unsigned other = rnd_below(65536);
    int unsigned spread = 1 + rnd_below(300);
    chunk_samples[index] = n;
    chunk_offset[index]  = sample_store.size();
    chunk_floor[index]   = (rnd_below(4) == 0) ? 1 + rnd_below(3000) : 1;
    chunk_scale[index]   = (rnd_below(4) == 0) ? 1 + rnd_below(65535) : 256 + rnd_below(4096);
    chunk_err[index]     = (rnd_below(16) == 0);
    for (int i = 0; i < n; i++) begin
      int value;
      case (kind)
        0: value = int'(rnd_below(65536));
        1: value = int'(level);
        2: value = int'((rnd_below(2) == 0) ? level : other);
        3: value = (rnd_below(2) == 0) ? 0 : 65535;
        4: begin
          value = int'(level & 32'hFF00) + int'(rnd_below(2 * spread)) - int'(spread) + 128;
        end
        5: begin
          value              = int'(level) + int'(rnd_below(3)) - 1;
          chunk_floor[index] = 20 + rnd_below(200);
        end
        // Directed shapes, never drawn at random
        10: value = 65535;
        11: value = 0;
        12: value = 254 + int'(rnd_below(4));
        13: value = (rnd_below(2) == 0) ? 0 : 65535;
        14, 15: value = int'(level) + int'(rnd_below(101)) - 50;
        default: begin
          if (rnd_below(40) == 0) begin
            level = 300 + rnd_below(600);
          end
          value = int'(level) + int'(rnd_below(31)) - 15;
        end
      endcase
      value = value < 0 ? 0 : (value > 65535 ? 65535 : value);
      sample_store.push_back(16'(value));
    end
    case (kind)
      10, 11: chunk_floor[index] = 1;
      13: begin
        chunk_floor[index] = 1;
        chunk_scale[index] = 65535;
      end
      14: begin
        chunk_floor[index] = 65535;
        chunk_scale[index] = 1;
      end
      15: begin
        chunk_floor[index] = chunk_mad(index);
        if (chunk_floor[index] == 0) begin
          chunk_floor[index] = 1;
        end
      end
      default: begin
      end
    endcase
    reference(index);
  endfunction

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  word_t        spad_mem [NumWords];
  word_t        rsp_data_q [$];
  longint       rsp_time_q [$];
  int unsigned  raw_free_list [$];
  int unsigned  next_send;
  int unsigned  next_req;
  int unsigned  next_norm;
  int unsigned  next_in;
  int unsigned  beat_chunk;
  int unsigned  beat_index;
  int unsigned  beats_total;
  logic         beat_busy;
  int unsigned  dma_chunks [$];
  logic         int8_owned;
  int unsigned  consume_delay;
  logic         chunk_fire;
  logic         smp_req_fire;
  logic         sp_fire;
  logic         beat_fire;
  logic         sp_we;
  spad_addr_t   sp_addr;
  word_t        sp_wdata;
  cgn_dma_req_t smp_sent;
  longint       cycle;
  longint       first_beat_cycle;
  longint       budget_max;
  int unsigned  stall_pct;
  int unsigned  resets_done;
  int unsigned  reset_from;
  int unsigned  reset_hold;
  logic         idle_check;
  int unsigned  in_hold;
  logic         in_hold_done;
  int unsigned  sp_hold;
  logic         sp_hold_done;
  int unsigned  last_hold;
  logic         last_hold_done;
  int unsigned  last_held;

  function automatic logic go();
    return rnd_below(100) >= stall_pct;
  endfunction

  // Reset points, taken in order: anywhere, in a raw area fill, in a rank
  // search, in the reciprocal, with an INT8 word in the port register, and
  // with a chunk offered while the next one waits for the INT8 area
  localparam int unsigned NumResets    = 6;
  localparam int unsigned ResetFrom    = 30;
  localparam int unsigned ResetEvery   = 6;
  localparam int unsigned InHoldAt     = 24;
  localparam int unsigned InHoldCycles = 3000;
  localparam int unsigned SpHoldAt     = 12;
  localparam int unsigned SpHoldCycles = 2000;
  localparam int unsigned LastHoldAt   = 8;
  localparam int unsigned LastHoldFor  = 40;
  localparam int unsigned SlowFrom     = 16;
  localparam int unsigned SlowTo       = 22;

  function automatic logic reset_point(int unsigned point);
    case (point)
      0:       return rnd_below(400) == 0;
      1:       return u_dut.fill_valid && (u_dut.fill_offset_q != '0);
      2:       return u_dut.u_norm.u_hist.state_q != '0;
      3:       return u_dut.u_norm.u_recip.busy_q;
      4:       return u_dut.out_valid_q && u_dut.out_int8_q;
      default: return u_dut.offer_valid_q && (u_dut.u_norm.state_q == 4'd8);
    endcase
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [255:0] beat_data(int unsigned index, int unsigned beat);
    logic [255:0] data = '0;
    for (int s = 0; s < 16; s++) begin
      int unsigned sample = beat * 16 + s;
      if (sample < chunk_samples[index]) begin
        data[16*s+:16] = sample_store[chunk_offset[index]+sample];
      end else begin
        data[16*s+:16] = 16'(rnd());
      end
    end
    return data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void check_int8(int unsigned index);
    int unsigned n = chunk_samples[index];
    int unsigned words = (n + Bytes - 1) / Bytes;
    int unsigned errors = 0;
    for (int w = 0; w < words; w++) begin
      word_t got = spad_mem[Int8Word+w];
      for (int b = 0; b < Bytes; b++) begin
        int unsigned sample = w * Bytes + b;
        logic        [7:0] want = (sample < n) ? int8_store[chunk_offset[index]+sample] : 8'h00;
        logic signed [7:0] got_byte = got[8*b+:8];
        if (got_byte !== want) begin
          errors++;
          if (errors <= 3) begin
            fail(
                $sformatf(
                "chunk %0d int8 byte %0d: got %0d, want %0d", index, sample, got_byte, $signed(want)
                ));
          end
        end
      end
    end
    if (errors == 0) begin
      passed++;
    end
  endfunction

  // Models idle with every raw area free, at the start and at a reset
  function automatic void drop_traffic();
    chunk_valid   = 1'b0;
    smp_rsp_valid = 1'b0;
    sp_rsp_valid  = 1'b0;
    in_consumed   = 1'b0;
    in_hold       = 0;
    sp_hold       = 0;
    last_hold     = 0;
    beat_busy     = 1'b0;
    int8_owned    = 1'b0;
    chunk_fire    = 1'b0;
    smp_req_fire  = 1'b0;
    sp_fire       = 1'b0;
    beat_fire     = 1'b0;
    dma_chunks.delete();
    rsp_data_q.delete();
    rsp_time_q.delete();
    raw_free_list.delete();
    for (int area = 0; area < Cfg.RawAreas; area++) begin
      raw_free_list.push_back(area);
    end
  endfunction

  // A port refused while its hold counts down
  function automatic logic held_ready(inout int unsigned hold);
    if (hold == 0) return go();
    hold--;
    return 1'b0;
  endfunction

  initial begin
    drop_traffic();
    chunk            = '0;
    smp_req_ready    = 1'b0;
    smp_rsp          = '0;
    sp_req_ready     = 1'b0;
    sp_rsp_rdata     = '0;
    in_ready         = 1'b0;
    next_send        = 0;
    next_req         = 0;
    next_norm        = 0;
    next_in          = 0;
    beat_chunk       = 0;
    beat_index       = 0;
    beats_total      = 0;
    consume_delay    = 0;
    cycle            = 0;
    first_beat_cycle = 0;
    budget_max       = 0;
    stall_pct        = 25;
    resets_done      = 0;
    reset_from       = ResetFrom;
    reset_hold       = 0;
    idle_check       = 1'b0;
    in_hold_done     = 1'b0;
    sp_hold_done     = 1'b0;
    last_hold_done   = 1'b0;
    last_held        = 0;
    @(posedge rst_ni);
    forever begin
      @(negedge clk_i);
      cycle++;

      // Resets in mid-traffic, the chunks in flight are dropped
      if (reset_hold != 0) begin
        reset_hold--;
        if (reset_hold == 0) begin
          tb_rst_n   = 1'b1;
          idle_check = 1'b1;
        end
        continue;
      end
      if (idle_check) begin
        idle_check = 1'b0;
        check("outputs idle after reset", longint'({chunk_ready, smp_req_valid, sp_req_valid, in_valid,
                                                    norm_valid, raw_free_valid}), 64'b100000);
      end
      if (resets_done < NumResets && next_send >= reset_from && reset_point(resets_done)) begin
        resets_done++;
        reset_hold = 3;
        tb_rst_n   = 1'b0;
        drop_traffic();
        $display("[sig A=%0d] reset %0d at cycle %0d, chunks %0d to %0d dropped", Bytes,
                 resets_done, cycle, next_in, next_send - 1);
        next_req   = next_send;
        next_norm  = next_send;
        next_in    = next_send;
        reset_from = next_send + ResetEvery;
        continue;
      end

      // Every handshake is slow for a stretch of chunks
      stall_pct = (next_send >= SlowFrom && next_send < SlowTo) ? 85 : 25;

      // Transfers of the last edge
      if (chunk_fire) begin
        chunk_valid = 1'b0;
        next_send++;
      end
      if (smp_req_fire) begin
        check("sample request address", longint'(smp_sent.addr), longint'(next_req) * 32'h4000);
        check("sample request beats", longint'(smp_sent.beats), wide(
              (chunk_samples[next_req] + 15) / 16));
        check("sample request ctx", longint'(smp_sent.ctx), wide(next_req % 16));
        dma_chunks.push_back(next_req);
        next_req++;
      end
      if (beat_fire) begin
        beat_index++;
        if (beat_index == beats_total) begin
          beat_busy = 1'b0;
        end
      end
      if (sp_fire) begin
        if (sp_we) begin
          if (int'(sp_addr) >= Int8Word && int'(sp_addr) < Int8Word + Int8Words && int8_owned) begin
            fail("INT8 area written while the sequencer still reads it");
          end
          if (int'(sp_addr) < RawWord) begin
            fail($sformatf("write below the staging area at word %0d", sp_addr));
          end else if (int'(sp_addr) < Int8Word) begin
            automatic int unsigned area = (int'(sp_addr) - RawWord) / RawWords;
            foreach (raw_free_list[i]) begin
              if (raw_free_list[i] == area) begin
                fail($sformatf("write to free raw area %0d", area));
              end
            end
          end
          spad_mem[int'(sp_addr)] = sp_wdata;
        end else begin
          // Mostly the bare read latency, sometimes a wait behind other streams
          rsp_data_q.push_back(spad_mem[int'(sp_addr)]);
          rsp_time_q.push_back(cycle + 1 + longint'((rnd_below(8) == 0) ? rnd_below(16) : rnd_below(3)));
        end
      end

      // Scratchpad read responses, in order with a varying delay
      sp_rsp_valid = 1'b0;
      if (rsp_time_q.size() != 0 && rsp_time_q[0] <= cycle) begin
        void'(rsp_time_q.pop_front());
        sp_rsp_valid = 1'b1;
        sp_rsp_rdata = rsp_data_q.pop_front();
      end

      // Reports
      if (raw_free_valid) begin
        check("raw area freed", longint'(raw_free_area), longint'(chunk_area[next_norm]));
        raw_free_list.push_back(int'(raw_free_area));
      end
      if (norm_valid) begin
        check("norm ctx", longint'(norm.ctx), wide(next_norm % 16));
        if (!chunk_err[next_norm]) begin
          check("median", longint'(norm.median), longint'(exp_median[next_norm]));
          check("MAD", longint'(norm.mad), longint'(exp_mad[next_norm]));
          check("saturations", longint'(norm.saturations), longint'(exp_sat[next_norm]));
          check("floor hit", longint'(norm.floor_hit), longint'(exp_hit[next_norm]));
        end
        if (next_norm == 0) begin
          budget_max = cycle - first_beat_cycle;
        end
        next_norm++;
      end

      // The last INT8 word of a chunk waits at the port once while the
      // sequencer is ready, and the chunk must not be offered before it goes
      if (last_hold == 0 && !last_hold_done && next_send >= LastHoldAt && u_dut.out_valid_q
          && u_dut.out_int8_q && u_dut.u_norm.state_q == 4'd9 && u_dut.u_norm.write_count == '0) begin
        last_hold      = LastHoldFor;
        last_hold_done = 1'b1;
      end
      if (last_hold != 0 && in_valid) begin
        fail($sformatf("chunk %0d offered while its last INT8 word waits at the port", next_in));
      end

      // Sequencer side
      in_consumed = 1'b0;
      if (int8_owned) begin
        if (consume_delay == 0) begin
          in_consumed = 1'b1;
          int8_owned  = 1'b0;
        end else begin
          consume_delay--;
        end
      end
      // The sequencer refuses the INT8 input for a long time, once before the
      // resets and once to reach the last reset point
      if (in_hold == 0 && in_valid && ((!in_hold_done && next_in == InHoldAt)
          || (resets_done == NumResets - 1 && next_send >= reset_from))) begin
        in_hold      = InHoldCycles;
        in_hold_done = 1'b1;
      end
      in_ready = held_ready(in_hold);
      if (last_hold != 0 && in_hold == 0) begin
        in_ready = 1'b1;
      end
      if (in_valid && in_ready) begin
        if (in_chunk === sent_ctx[next_in]) begin
          passed++;
        end else begin
          fail($sformatf("offered chunk %0d differs from the chunk sent", next_in));
        end
        if (!chunk_err[next_in]) begin
          check_int8(next_in);
        end
        int8_owned    = 1'b1;
        consume_delay = rnd_below(60);
        next_in++;
      end

      // Command side, with a free raw area
      if (!chunk_valid && next_send < NumChunks && raw_free_list.size() != 0 && go()) begin
        automatic int unsigned pick = rnd_below(raw_free_list.size());
        chunk_area[next_send] = raw_free_list[pick];
        raw_free_list.delete(pick);
        chunk               = '0;
        chunk.ctx           = ctx_id_t'(next_send % 16);
        chunk.tag           = 32'h1000 + next_send;
        chunk.samples       = sample_cnt_t'(chunk_samples[next_send]);
        chunk.sample_addr   = dram_addr_t'(next_send) * 40'h4000;
        chunk.result_addr   = dram_addr_t'(rnd()) << 5;
        chunk.slot          = slot_id_t'(rnd());
        chunk.flags         = 8'(rnd());
        chunk.beam          = BeamWidth'(rnd());
        chunk.mad_floor     = 16'(chunk_floor[next_send]);
        chunk.input_scale   = 16'(chunk_scale[next_send]);
        chunk.raw_area      = RawAreaWidth'(chunk_area[next_send]);
        chunk_valid         = 1'b1;
        sent_ctx[next_send] = chunk;
      end

      // DMA
      smp_req_ready = go();
      if (!beat_busy && dma_chunks.size() != 0) begin
        beat_chunk  = dma_chunks.pop_front();
        beat_index  = 0;
        beats_total = (chunk_samples[beat_chunk] + 15) / 16;
        beat_busy   = 1'b1;
        if (beat_chunk == 0) begin
          first_beat_cycle = cycle;
        end
      end
      if (smp_rsp_valid && !beat_fire) begin
        // Held until taken
      end else if (beat_busy && go()) begin
        smp_rsp_valid = 1'b1;
        smp_rsp.data  = beat_data(beat_chunk, beat_index);
        smp_rsp.last  = (beat_index + 1 == beats_total);
        smp_rsp.err   = chunk_err[beat_chunk] && (beat_index == 0);
        smp_rsp.ctx   = ctx_id_t'(beat_chunk % 16);
        if (smp_rsp.err) begin
          smp_rsp.data = {8{rnd()}};
        end
      end else begin
        smp_rsp_valid = 1'b0;
      end

      // The scratchpad port is refused for a long time once, in an output pass
      if (sp_hold == 0 && !sp_hold_done && next_send >= SpHoldAt && u_dut.out_int8_q) begin
        sp_hold      = SpHoldCycles;
        sp_hold_done = 1'b1;
      end
      sp_req_ready = held_ready(sp_hold);
      if (last_hold != 0) begin
        last_hold--;
        last_held++;
        sp_req_ready = 1'b0;
      end

      // Handshakes at the next edge
      #1;
      chunk_fire   = chunk_valid && chunk_ready;
      smp_req_fire = smp_req_valid && smp_req_ready;
      sp_fire      = sp_req_valid && sp_req_ready;
      sp_we        = sp_req_we;
      sp_addr      = sp_req_addr;
      sp_wdata     = sp_req_wdata;
      smp_sent     = smp_req;
      beat_fire    = smp_rsp_valid && smp_rsp_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned kind;
    int unsigned run_seed;
    done_o = 1'b0;

    // make passes +seed, which moves the stimulus off the fixed default
    if ($value$plusargs("seed=%d", run_seed)) begin
      rng_state = ((Seed ^ (run_seed << 8)) * 32'h9E37_79B9 + 32'd7) | 32'd1;
    end

    // A full-size chunk first, alone, for the cycle budget
    make_chunk(0, Cfg.MaxSamples, 6);
    chunk_err[0] = 1'b0;
    make_chunk(1, 1, 0);
    make_chunk(2, 2, 2);
    make_chunk(3, Cfg.MaxSamples, 0);
    make_chunk(4, 300, 1);
    make_chunk(5, 777, 3);
    make_chunk(6, 1000, 5);
    make_chunk(7, 2, 3);

    // Counts at the beat, word and INT8 word edges of this configuration
    for (int edge_index = 0; edge_index < NumEdges; edge_index++) begin
      make_chunk(8 + edge_index, edge_count(edge_index), rnd_below(7));
    end

    // Full bins, bin edges, both gain extremes and a floor equal to the MAD
    make_chunk(FirstShape, Cfg.MaxSamples, 10);
    make_chunk(FirstShape + 1, Cfg.MaxSamples, 11);
    make_chunk(FirstShape + 2, 1000, 12);
    make_chunk(FirstShape + 3, Cfg.MaxSamples, 13);
    make_chunk(FirstShape + 4, 1, 13);
    make_chunk(FirstShape + 5, 500, 14);
    make_chunk(FirstShape + 6, 700, 15);
    make_chunk(FirstShape + 7, 3, 15);
    for (int index = FirstRandom; index < NumChunks; index++) begin
      kind = rnd_below(8);
      make_chunk(index, pick_count(), kind);
    end

    while (next_in < NumChunks || int8_owned) begin
      @(posedge clk_i);
    end
    repeat (20) @(posedge clk_i);

    check("all reports", longint'(next_norm), longint'(NumChunks));
    check("directed resets", longint'(resets_done), longint'(NumResets));
    check("long port and input holds", longint'({sp_hold_done, in_hold_done}), 64'b11);
    check("last INT8 word held at the port", longint'(last_held), longint'(LastHoldFor));
    check("all areas back", longint'(raw_free_list.size()), longint'(Cfg.RawAreas));
    $display("[sig A=%0d] %0d hand-offs after a held-off INT8 write", Bytes, stalled_handoffs);
    if (stalled_handoffs > 0) begin
      passed++;
    end else begin
      fail("no hand-off after a held-off INT8 write");
    end
    $display("[sig A=%0d] %0d chunks, %0d with a sample bus error", Bytes, NumChunks,
             chunk_err.sum() with (int'(item)));
    $display("[sig A=%0d] %0d samples: %0d cycles from first beat to report", Bytes,
             Cfg.MaxSamples, budget_max);
    if (budget_max > 0 && budget_max < longint'(CycleBudget)) begin
      passed++;
    end else begin
      fail("cycle budget exceeded");
    end
    done_o = 1'b1;
  end

endmodule
