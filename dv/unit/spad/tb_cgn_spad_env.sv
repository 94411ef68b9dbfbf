// =============================================================================
// tb_cgn_spad_env.sv
// Scratchpad stimulus, reference memory and checks
// =============================================================================

module tb_cgn_spad_env
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg     = CgnDefaultCfg,
  parameter int unsigned Seed    = 1,
  parameter int unsigned NumRand = 400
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
  localparam int unsigned Quarter   = NumWords / 4;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned NumBanks  = Cfg.SpadBanks;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned WordWidth = $clog2(NumWords);
  localparam int unsigned NumShared = 5;
  localparam int unsigned WaitLimit = 12;
  localparam int unsigned WinLimit  = NumShared;
  localparam int unsigned BankWords = 64;

  typedef logic [VecWidth-1:0] word_t;

  typedef enum int unsigned {
    PhaseIdle,
    PhaseInit,
    PhaseTraffic,
    PhaseFlush,
    PhaseRate,
    PhaseConflict,
    PhaseReadBack,
    PhaseDirected
  } phase_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         win_cmd_valid;
  cgn_win_cmd_t win_cmd;
  logic         win_cmd_ready;
  logic         win_vec_valid;
  word_t        win_vec;
  logic         win_vec_ready;
  logic         pw_valid;
  logic         pw_ready;
  spad_addr_t   pw_addr;
  word_t        pw_wdata;
  logic         rr_valid;
  logic         rr_ready;
  spad_addr_t   rr_addr;
  logic         rr_rsp_valid;
  word_t        rr_rsp_rdata;
  logic         dw_valid;
  logic         dw_ready;
  spad_addr_t   dw_addr;
  logic         dw_rsp_valid;
  word_t        dw_rsp_rdata;
  logic         dww_valid;
  logic         dww_ready;
  spad_addr_t   dww_addr;
  word_t        dww_wdata;
  logic         sg_valid;
  logic         sg_ready;
  logic         sg_we;
  spad_addr_t   sg_addr;
  word_t        sg_wdata;
  logic         sg_rsp_valid;
  word_t        sg_rsp_rdata;
  logic         wr_empty;

  logic tb_rst_n = 1'b1;

  cgn_spad #(
    .Cfg (Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni && tb_rst_n),
    .win_cmd_valid_i (win_cmd_valid),
    .win_cmd_i       (win_cmd),
    .win_cmd_ready_o (win_cmd_ready),
    .win_vec_valid_o (win_vec_valid),
    .win_vec_o       (win_vec),
    .win_vec_ready_i (win_vec_ready),
    .pw_req_valid_i  (pw_valid),
    .pw_req_ready_o  (pw_ready),
    .pw_req_addr_i   (pw_addr),
    .pw_req_wdata_i  (pw_wdata),
    .rr_req_valid_i  (rr_valid),
    .rr_req_ready_o  (rr_ready),
    .rr_req_addr_i   (rr_addr),
    .rr_rsp_valid_o  (rr_rsp_valid),
    .rr_rsp_rdata_o  (rr_rsp_rdata),
    .dw_req_valid_i  (dw_valid),
    .dw_req_ready_o  (dw_ready),
    .dw_req_addr_i   (dw_addr),
    .dw_rsp_valid_o  (dw_rsp_valid),
    .dw_rsp_rdata_o  (dw_rsp_rdata),
    .dw_wr_valid_i   (dww_valid),
    .dw_wr_ready_o   (dww_ready),
    .dw_wr_addr_i    (dww_addr),
    .dw_wr_wdata_i   (dww_wdata),
    .sg_req_valid_i  (sg_valid),
    .sg_req_ready_o  (sg_ready),
    .sg_req_we_i     (sg_we),
    .sg_req_addr_i   (sg_addr),
    .sg_req_wdata_i  (sg_wdata),
    .sg_rsp_valid_o  (sg_rsp_valid),
    .sg_rsp_rdata_o  (sg_rsp_rdata),
    .wr_empty_o      (wr_empty)
  );

  // ---------------------------------------------------------------------------
  // Random numbers and reference memory
  // ---------------------------------------------------------------------------
  int unsigned rng_state = Seed * 32'h9E37_79B9 + 32'd1;
  logic [7:0]  ref_mem [Cfg.SpadBytes];

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  function automatic word_t rnd_word();
    word_t value;
    for (int i = 0; i < VecWidth / 32; i++) begin
      value[32*i+:32] = rnd();
    end
    return value;
  endfunction

  function automatic word_t ref_word(int unsigned word);
    word_t value;
    for (int b = 0; b < Bytes; b++) begin
      value[8*b+:8] = ref_mem[word*Bytes+b];
    end
    return value;
  endfunction

  function automatic void ref_write(int unsigned word, word_t value);
    for (int b = 0; b < Bytes; b++) begin
      ref_mem[word*Bytes+b] = value[8*b+:8];
    end
  endfunction

  // Bank of a word, as the scratchpad layout section gives it
  function automatic int unsigned bank_of(int unsigned word);
    int unsigned bank = word % NumBanks;
    for (int bit_index = BankWidth; bit_index < WordWidth; bit_index++) begin
      bank ^= ((word >> bit_index) & 1) << ((bit_index - BankWidth) % BankWidth);
    end
    return bank;
  endfunction

  // The first BankWords words of a region that sit in one bank
  function automatic void bank_words(int unsigned bank, int unsigned first, int unsigned words,
                                     ref int unsigned list[$]);
    list.delete();
    for (int unsigned word = first; word < first + words && list.size() < BankWords; word++) begin
      if (bank_of(word) == bank) begin
        list.push_back(word);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  assign passed_o = passed;
  assign failed_o = failed;

  function automatic void check_word(string what, word_t got, word_t want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxErrors) begin
        $display("[spad A=%0d] %s mismatch\n  got  %h\n  want %h", Bytes, what, got, want);
      end
    end
  endfunction

  function automatic void fail(string what);
    failed++;
    if (failed <= MaxErrors) begin
      $display("[spad A=%0d] %s", Bytes, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Window commands
  // ---------------------------------------------------------------------------
  cgn_win_cmd_t cmd_queue [$];
  word_t        vec_expect[$];

  function automatic void expect_cmd(cgn_win_cmd_t cmd);
    for (int i = 0; i < int'(cmd.count); i++) begin
      longint offset = longint'(cmd.start) + longint'(i) * longint'(cmd.step);
      word_t value = '0;
      for (int b = 0; b < Bytes; b++) begin
        longint pos = offset + longint'(b);
        if (b < int'(cmd.width) && pos >= 0 && pos < longint'(cmd.limit)) begin
          value[8*b+:8] = ref_mem[int'(longint'(cmd.base)+pos)];
        end
      end
      vec_expect.push_back(value);
    end
  endfunction

  // Region [first_word, first_word + words) holds the window's whole range
  function automatic cgn_win_cmd_t make_cmd(int unsigned first_word, int unsigned words);
    cgn_win_cmd_t cmd;
    int unsigned  kind = rnd_below(6);
    int unsigned  stride = 1 + rnd_below(6);
    int unsigned  kernel = 1 + rnd_below(15);
    int unsigned  dilate = 1 + rnd_below(8);
    int unsigned  tap = rnd_below(kernel);
    int unsigned  pad = rnd_below(kernel * dilate);
    int unsigned steps;
    int unsigned out_steps;
    int unsigned t0;
    int unsigned chans;
    int unsigned row_words;
    int unsigned group;
    int unsigned taps;
    int unsigned limit;
    // Only the low bits of the offset go into the command
    /* verilator lint_off UNUSEDSIGNAL */
    longint start;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned max_bytes;
    int unsigned base_word;

    cmd = '0;
    case (kind)
      // Aligned rows of C >= A channels
      0: begin
        row_words = 1 + rnd_below(4);
        steps = 1 + rnd_below(48);
        group = rnd_below(row_words);
        limit = steps * row_words * Bytes;
        out_steps = (steps + stride - 1) / stride;
        t0 = rnd_below(out_steps);
        start     = (longint'(t0 * stride + tap * dilate) - longint'(pad)) * row_words * Bytes
            + group * Bytes;
        cmd.step = 16'(row_words * Bytes * stride);
        cmd.width = 9'(Bytes);
        cmd.count = 10'(1 + rnd_below(out_steps - t0));
      end
      // Packed taps at dilation 1
      1, 2: begin
        chans = 1 + rnd_below(Bytes - 1);
        if (rnd_below(2) == 0) begin
          chans = (rnd_below(2) == 0) ? 1 : Bytes / 4;
        end
        taps      = Bytes / chans;
        steps     = 1 + rnd_below(200);
        limit     = steps * chans;
        out_steps = (steps + stride - 1) / stride;
        t0        = rnd_below(out_steps);
        group     = rnd_below((kernel + taps - 1) / taps);
        start     = (longint'(t0 * stride + group * taps) - longint'(pad)) * chans;
        cmd.step  = 16'(chans * stride);
        cmd.width = 9'(taps * chans);
        cmd.count = 10'(1 + rnd_below(out_steps - t0));
      end
      // Packed, one tap per vector at a dilation
      3: begin
        chans     = 1 + rnd_below(Bytes - 1);
        steps     = 1 + rnd_below(200);
        limit     = steps * chans;
        out_steps = (steps + stride - 1) / stride;
        t0        = rnd_below(out_steps);
        start     = (longint'(t0 * stride + tap * dilate) - longint'(pad)) * chans;
        cmd.step  = 16'(chans * stride);
        cmd.width = 9'(chans);
        cmd.count = 10'(1 + rnd_below(out_steps - t0));
      end
      // Regions of one word or less
      4: begin
        limit     = 1 + rnd_below(Bytes);
        start     = longint'(rnd_below(2 * Bytes)) - longint'(Bytes);
        cmd.step  = 16'(rnd_below(4));
        cmd.width = 9'(rnd_below(Bytes + 4));
        cmd.count = 10'(1 + rnd_below(8));
      end
      // Anything legal
      default: begin
        limit     = 1 + rnd_below(words * Bytes / 2);
        start     = longint'(rnd_below(limit + 4 * Bytes)) - longint'(2 * Bytes);
        cmd.step  = 16'(rnd_below(1537));
        cmd.width = 9'(rnd_below(Bytes + 8));
        cmd.count = 10'(1 + rnd_below(40));
      end
    endcase

    max_bytes = words * Bytes;
    if (limit > max_bytes) begin
      limit = max_bytes;
    end
    base_word = first_word + rnd_below(words - (limit + Bytes - 1) / Bytes + 1);
    cmd.base  = spad_addr_t'(base_word * Bytes);
    cmd.start = start[21:0];
    cmd.limit = spad_addr_t'(limit);
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream drivers
  // ---------------------------------------------------------------------------
  phase_e      phase = PhaseIdle;
  logic        full_rate = 1'b0;
  int unsigned stall_pct = 30;
  int unsigned init_next [3];
  int unsigned init_end [3];
  word_t       rr_expect [$];
  word_t       dw_expect [$];
  word_t       sg_expect [$];
  int unsigned rr_left;
  int unsigned dw_left;
  int unsigned dww_left;
  int unsigned sg_left;
  int unsigned pw_left;
  int unsigned rr_lo;
  int unsigned rr_words;
  logic        cmd_fire;
  logic        pw_fire;
  logic        rr_fire;
  logic        dw_fire;
  logic        dww_fire;
  logic        sg_fire;
  longint      vec_count;
  longint      cycle;
  int unsigned ro_words [$];
  int unsigned pw_words [$];
  int unsigned dw_words [$];
  int unsigned sg_words [$];
  int unsigned back_words [$];
  int unsigned stall_run [NumShared];
  int unsigned stall_max [NumShared];
  logic        stall_now [NumShared];
  int unsigned win_run;
  int unsigned win_max;
  logic        reset_req;
  int unsigned resets_done;
  spad_addr_t  pw_script_addr [$];
  word_t       pw_script_data [$];

  function automatic logic go();
    return rnd_below(100) >= stall_pct;
  endfunction

  initial begin
    win_cmd_valid = 1'b0;
    win_cmd       = '0;
    win_vec_ready = 1'b0;
    pw_valid      = 1'b0;
    pw_addr       = '0;
    pw_wdata      = '0;
    rr_valid      = 1'b0;
    rr_addr       = '0;
    dw_valid      = 1'b0;
    dw_addr       = '0;
    dww_valid     = 1'b0;
    dww_addr      = '0;
    dww_wdata     = '0;
    sg_valid      = 1'b0;
    sg_we         = 1'b0;
    sg_addr       = '0;
    sg_wdata      = '0;
    cmd_fire      = 1'b0;
    pw_fire       = 1'b0;
    rr_fire       = 1'b0;
    dw_fire       = 1'b0;
    dww_fire      = 1'b0;
    sg_fire       = 1'b0;
    vec_count     = 0;
    cycle         = 0;
    rr_left       = 0;
    dw_left       = 0;
    dww_left      = 0;
    sg_left       = 0;
    pw_left       = 0;
    rr_lo         = 0;
    rr_words      = 0;
    for (int stream = 0; stream < NumShared; stream++) begin
      stall_run[stream] = 0;
      stall_max[stream] = 0;
    end
    win_run     = 0;
    win_max     = 0;
    reset_req   = 1'b0;
    resets_done = 0;
    forever begin
      @(negedge clk_i);
      cycle++;

      // A write taken at the last edge is still queued in this cycle
      if (pw_fire || dww_fire || (sg_fire && sg_we)) begin
        if (wr_empty) begin
          fail("wr_empty high with a write just accepted");
        end else begin
          passed++;
        end
      end

      // Transfers of the last edge
      if (cmd_fire) begin
        expect_cmd(win_cmd);
        win_cmd_valid = 1'b0;
      end
      if (pw_fire) begin
        ref_write(int'(pw_addr), pw_wdata);
        pw_valid = 1'b0;
      end
      if (rr_fire) begin
        rr_expect.push_back(ref_word(int'(rr_addr)));
        rr_valid = 1'b0;
      end
      if (dw_fire) begin
        dw_expect.push_back(ref_word(int'(dw_addr)));
        dw_valid = 1'b0;
      end
      if (dww_fire) begin
        ref_write(int'(dww_addr), dww_wdata);
        dww_valid = 1'b0;
      end
      if (sg_fire) begin
        if (sg_we) begin
          ref_write(int'(sg_addr), sg_wdata);
        end else begin
          sg_expect.push_back(ref_word(int'(sg_addr)));
        end
        sg_valid = 1'b0;
      end

      // Responses of this cycle
      if (rr_rsp_valid) begin
        if (rr_expect.size() == 0) begin
          failed++;
          $display("[spad A=%0d] unexpected rr response", Bytes);
        end else begin
          check_word("rr read", rr_rsp_rdata, rr_expect.pop_front());
        end
      end
      if (dw_rsp_valid) begin
        if (dw_expect.size() == 0) begin
          failed++;
          $display("[spad A=%0d] unexpected dw response", Bytes);
        end else begin
          check_word("dw read", dw_rsp_rdata, dw_expect.pop_front());
        end
      end
      if (sg_rsp_valid) begin
        if (sg_expect.size() == 0) begin
          failed++;
          $display("[spad A=%0d] unexpected sg response", Bytes);
        end else begin
          check_word("sg read", sg_rsp_rdata, sg_expect.pop_front());
        end
      end

      // Window output with random backpressure
      win_vec_ready = full_rate || go();
      if (win_vec_valid && win_vec_ready) begin
        vec_count++;
        if (vec_expect.size() == 0) begin
          failed++;
          $display("[spad A=%0d] unexpected window vector", Bytes);
        end else begin
          check_word("window vector", win_vec, vec_expect.pop_front());
        end
      end

      // Reset in mid-traffic, everything in flight is dropped
      if (reset_req) begin
        reset_req     = 1'b0;
        tb_rst_n      = 1'b0;
        win_cmd_valid = 1'b0;
        pw_valid      = 1'b0;
        rr_valid      = 1'b0;
        dw_valid      = 1'b0;
        dww_valid     = 1'b0;
        sg_valid      = 1'b0;
        cmd_fire      = 1'b0;
        pw_fire       = 1'b0;
        rr_fire       = 1'b0;
        dw_fire       = 1'b0;
        dww_fire      = 1'b0;
        sg_fire       = 1'b0;
        cmd_queue.delete();
        vec_expect.delete();
        rr_expect.delete();
        dw_expect.delete();
        sg_expect.delete();
        repeat (3) @(negedge clk_i);
        tb_rst_n = 1'b1;
        @(negedge clk_i);
        cycle += 4;
        if (wr_empty && win_cmd_ready && !win_vec_valid && pw_ready && rr_ready && dw_ready && dww_ready
            && sg_ready && !rr_rsp_valid && !dw_rsp_valid && !sg_rsp_valid) begin
          passed++;
        end else begin
          fail("ports not idle after reset");
        end
        resets_done++;
        continue;
      end

      // New requests
      if (!win_cmd_valid && cmd_queue.size() != 0 && (full_rate || go())) begin
        win_cmd_valid = 1'b1;
        win_cmd       = cmd_queue.pop_front();
      end

      if (!pw_valid && go()) begin
        if (phase == PhaseInit && init_next[0] < init_end[0]) begin
          pw_valid = 1'b1;
          pw_addr  = spad_addr_t'(init_next[0]);
          pw_wdata = rnd_word();
          init_next[0]++;
        end else if (phase == PhaseTraffic && pw_left != 0) begin
          pw_valid = 1'b1;
          pw_addr  = spad_addr_t'(2 * Quarter + rnd_below(Quarter));
          pw_wdata = rnd_word();
          pw_left--;
        end else if (phase == PhaseConflict && pw_left != 0) begin
          pw_valid = 1'b1;
          pw_addr  = spad_addr_t'(pw_words[rnd_below(pw_words.size())]);
          pw_wdata = rnd_word();
          pw_left--;
        end else if (phase == PhaseDirected && pw_script_addr.size() != 0) begin
          pw_valid = 1'b1;
          pw_addr  = pw_script_addr.pop_front();
          pw_wdata = pw_script_data.pop_front();
        end
      end

      if (!rr_valid && rr_left != 0 && go()) begin
        rr_valid = 1'b1;
        rr_addr  = spad_addr_t'(rr_lo + rnd_below(rr_words));
        if (phase == PhaseConflict) begin
          rr_addr = spad_addr_t'(ro_words[rnd_below(ro_words.size())]);
        end else if (phase == PhaseReadBack) begin
          rr_addr = spad_addr_t'(back_words[rr_left-1]);
        end
        rr_left--;
      end

      // Depthwise reads stay in the read-only half, so they never race its writes
      if (!dw_valid && go()) begin
        if (phase == PhaseTraffic && dw_left != 0) begin
          dw_valid = 1'b1;
          dw_addr  = spad_addr_t'(rnd_below(2 * Quarter));
          dw_left--;
        end else if (phase == PhaseConflict && dw_left != 0) begin
          dw_valid = 1'b1;
          dw_addr  = spad_addr_t'(ro_words[rnd_below(ro_words.size())]);
          dw_left--;
        end
      end

      if (!dww_valid && go()) begin
        if (phase == PhaseInit && init_next[1] < init_end[1]) begin
          dww_valid = 1'b1;
          dww_addr  = spad_addr_t'(init_next[1]);
          dww_wdata = rnd_word();
          init_next[1]++;
        end else if (phase == PhaseTraffic && dww_left != 0) begin
          dww_valid = 1'b1;
          dww_addr  = spad_addr_t'(3 * Quarter + rnd_below(Quarter / 2));
          dww_wdata = rnd_word();
          dww_left--;
        end else if (phase == PhaseConflict && dww_left != 0) begin
          dww_valid = 1'b1;
          dww_addr  = spad_addr_t'(dw_words[rnd_below(dw_words.size())]);
          dww_wdata = rnd_word();
          dww_left--;
        end
      end

      if (!sg_valid && go()) begin
        if (phase == PhaseInit && init_next[2] < init_end[2]) begin
          sg_valid = 1'b1;
          sg_we    = 1'b1;
          sg_addr  = spad_addr_t'(init_next[2]);
          sg_wdata = rnd_word();
          init_next[2]++;
        end else if (phase == PhaseTraffic && sg_left != 0) begin
          sg_valid = 1'b1;
          sg_we    = rnd_below(2) == 0;
          sg_wdata = rnd_word();
          if (sg_we || rnd_below(2) == 0) begin
            sg_addr = spad_addr_t'(3 * Quarter + Quarter / 2 + rnd_below(Quarter / 2));
          end else begin
            sg_addr = spad_addr_t'(rnd_below(2 * Quarter));
          end
          sg_left--;
        end else if (phase == PhaseConflict && sg_left != 0) begin
          sg_valid = 1'b1;
          sg_we    = rnd_below(2) == 0;
          sg_wdata = rnd_word();
          if (sg_we || rnd_below(2) == 0) begin
            sg_addr = spad_addr_t'(sg_words[rnd_below(sg_words.size())]);
          end else begin
            sg_addr = spad_addr_t'(ro_words[rnd_below(ro_words.size())]);
          end
          sg_left--;
        end
      end

      // Handshakes at the next edge
      #1;
      cmd_fire = win_cmd_valid && win_cmd_ready;
      pw_fire  = pw_valid && pw_ready;
      rr_fire  = rr_valid && rr_ready;
      dw_fire  = dw_valid && dw_ready;
      dww_fire = dww_valid && dww_ready;
      sg_fire  = sg_valid && sg_ready;

      // Longest run of refused cycles at each shared port
      stall_now[0] = pw_valid && !pw_ready;
      stall_now[1] = rr_valid && !rr_ready;
      stall_now[2] = dw_valid && !dw_ready;
      stall_now[3] = dww_valid && !dww_ready;
      stall_now[4] = sg_valid && !sg_ready;
      for (int stream = 0; stream < NumShared; stream++) begin
        stall_run[stream] = stall_now[stream] ? stall_run[stream] + 1 : 0;
        if (phase == PhaseConflict && stall_run[stream] > stall_max[stream]) begin
          stall_max[stream] = stall_run[stream];
        end
      end

      // The window reader has no port, so its requests are watched inside the DUT
      if ((|u_dut.win_rd_valid) && !(|u_dut.req_gnt[1:0])) begin
        win_run++;
      end else begin
        win_run = 0;
      end
      if (phase == PhaseConflict && win_run > win_max) begin
        win_max = win_run;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  function automatic logic streams_idle();
    return !win_cmd_valid && cmd_queue.size() == 0 && vec_expect.size() == 0
        && !pw_valid && !rr_valid && !dw_valid && !dww_valid && !sg_valid && rr_left == 0
        && dw_left == 0 && dww_left == 0 && sg_left == 0 && pw_left == 0 && rr_expect.size() == 0
        && dw_expect.size() == 0 && sg_expect.size() == 0 && pw_script_addr.size() == 0;
  endfunction

  task automatic wait_idle();
    do begin
      @(posedge clk_i);
    end while (!streams_idle());
    @(posedge clk_i);
  endtask

  task automatic wait_wr_empty();
    int unsigned waited = 0;
    while (!wr_empty) begin
      @(posedge clk_i);
      waited++;
      if (waited > 100) begin
        failed++;
        $display("[spad A=%0d] wr_empty stuck low", Bytes);
        break;
      end
    end
  endtask

  // Long commands with the output always ready, measured in vectors per cycle
  task automatic measure_rate(string what, cgn_win_cmd_t cmd, int unsigned repeats,
                              logic with_traffic);
    longint first_cycle;
    longint vectors;
    real    rate;
    wait_idle();
    full_rate = 1'b1;
    if (with_traffic) begin
      pw_left  = 100_000;
      dw_left  = 100_000;
      dww_left = 100_000;
      sg_left  = 100_000;
      rr_left  = 100_000;
      rr_lo    = 0;
      rr_words = 2 * Quarter;
    end else begin
      phase = PhaseRate;
    end
    vectors = vec_count;
    for (int i = 0; i < repeats; i++) begin
      cmd_queue.push_back(cmd);
    end
    while (vec_count == vectors) begin
      @(posedge clk_i);
    end
    first_cycle = cycle;
    vectors     = vec_count;
    while (cmd_queue.size() != 0 || win_cmd_valid || vec_expect.size() != 0) begin
      @(posedge clk_i);
    end
    rate      = real'(vec_count - vectors) / real'(cycle - first_cycle);
    pw_left   = 0;
    dw_left   = 0;
    dww_left  = 0;
    sg_left   = 0;
    rr_left   = 0;
    full_rate = 1'b0;
    $display("[spad A=%0d] rate %s: %0.3f vectors per cycle", Bytes, what, rate);
    if (rate < 0.95) begin
      failed++;
      $display("[spad A=%0d] rate %s below 0.95", Bytes, what);
    end else begin
      passed++;
    end
    phase = PhaseTraffic;
  endtask

  // Every stream and the window reader on one bank in every cycle
  task automatic bank_conflict(int unsigned bank, int unsigned commands);
    string names[NumShared] = '{"pw", "rr", "dw", "dww", "sg"};
    cgn_win_cmd_t cmd;
    longint first_cycle;
    longint vectors;
    real    rate;
    wait_idle();
    bank_words(bank, 0, 2 * Quarter, ro_words);
    bank_words(bank, 2 * Quarter, Quarter, pw_words);
    bank_words(bank, 3 * Quarter, Quarter / 2, dw_words);
    bank_words(bank, 3 * Quarter + Quarter / 2, Quarter / 2, sg_words);
    for (int stream = 0; stream < NumShared; stream++) begin
      stall_max[stream] = 0;
    end
    win_max = 0;

    // One fresh word per vector, so the reader fetches in every cycle
    for (int i = 0; i < commands; i++) begin
      cmd       = '0;
      cmd.base  = spad_addr_t'(ro_words[rnd_below(ro_words.size())] * Bytes);
      cmd.count = 10'd1;
      cmd.limit = spad_addr_t'(Bytes);
      cmd.width = 9'(Bytes);
      cmd_queue.push_back(cmd);
    end
    full_rate = 1'b1;
    stall_pct = 0;
    pw_left   = 1_000_000;
    rr_left   = 1_000_000;
    dw_left   = 1_000_000;
    dww_left  = 1_000_000;
    sg_left   = 1_000_000;
    phase     = PhaseConflict;
    first_cycle = cycle;
    vectors     = vec_count;
    while (cmd_queue.size() != 0 || win_cmd_valid) begin
      @(posedge clk_i);
    end
    rate      = real'(vec_count - vectors) / real'(cycle - first_cycle);
    pw_left   = 0;
    rr_left   = 0;
    dw_left   = 0;
    dww_left  = 0;
    sg_left   = 0;
    wait_idle();
    wait_wr_empty();

    // Every word the writers could have reached reads back
    back_words = {pw_words, dw_words, sg_words};
    phase      = PhaseReadBack;
    rr_left    = back_words.size();
    wait_idle();
    phase     = PhaseTraffic;
    full_rate = 1'b0;
    stall_pct = 30;

    $display("[spad A=%0d] bank %0d of %0d conflict: %0.3f window vectors per cycle", Bytes, bank,
             NumBanks, rate);
    for (int stream = 0; stream < NumShared; stream++) begin
      $display("TARGET spad_wait_%s_a%0d_bank%0d measured=%0d limit=%0d %s", names[stream], Bytes,
               bank, stall_max[stream], WaitLimit, (stall_max[stream] <= WaitLimit) ? "PASS" : "FAIL");
      if (stall_max[stream] > WaitLimit) begin
        fail($sformatf("%s waited %0d cycles on bank %0d", names[stream], stall_max[stream], bank));
      end else if (stall_max[stream] == 0) begin
        fail($sformatf("%s never met a conflict on bank %0d", names[stream], bank));
      end else begin
        passed++;
      end
    end
    $display("TARGET spad_wait_win_a%0d_bank%0d measured=%0d limit=%0d %s", Bytes, bank, win_max,
             WinLimit, (win_max <= WinLimit) ? "PASS" : "FAIL");
    if (win_max > WinLimit) begin
      fail($sformatf("window reader waited %0d cycles on bank %0d", win_max, bank));
    end else if (win_max == 0) begin
      fail($sformatf("window reader never met a conflict on bank %0d", bank));
    end else begin
      passed++;
    end
  endtask

  // Only the low bits of each field go into the command
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cgn_win_cmd_t window(int unsigned base, longint start, int unsigned step,
                                          int unsigned count, int unsigned limit, int unsigned width);
    cgn_win_cmd_t cmd;
    cmd       = '0;
    cmd.base  = spad_addr_t'(base);
    cmd.start = 22'(start);
    cmd.step  = 16'(step);
    cmd.count = 10'(count);
    cmd.limit = spad_addr_t'(limit);
    cmd.width = 9'(width);
    return cmd;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Window fields at their edges, with no other traffic
  task automatic directed_windows();
    int unsigned word;
    longint      start;
    int unsigned step;
    int unsigned limit;
    wait_idle();
    wait_wr_empty();
    phase = PhaseDirected;

    // Empty commands ahead of and between others
    cmd_queue.push_back(window(0, 0, Bytes, 0, Bytes, Bytes));
    cmd_queue.push_back(window(5 * Bytes, -3, 7, 9, 4 * Bytes, Bytes));
    cmd_queue.push_back(window(5 * Bytes, 0, 1, 0, Bytes, Bytes));
    cmd_queue.push_back(window(5 * Bytes, 1, 1, 3, Bytes, Bytes));

    // Regions that end at the top of the scratchpad
    for (int words = 1; words <= 4; words++) begin
      for (int variant = 0; variant < 4; variant++) begin
        case (variant)
          0: begin
            start = -longint'(Bytes) - 3;
            step  = 1;
          end
          1: begin
            start = -1;
            step  = 3;
          end
          2: begin
            start = 5;
            step  = Bytes;
          end
          default: begin
            start = longint'(Bytes) - 1;
            step  = Bytes + 1;
          end
        endcase
        limit = words * Bytes;
        cmd_queue.push_back(window((NumWords - words) * Bytes, start, step,
                                   int'((longint'(limit) - start) / longint'(step)) + 2, limit, Bytes));
      end
    end

    // Negative starts at address 0, whose first words wrap to the top
    for (int variant = 0; variant < 3; variant++) begin
      cmd_queue.push_back(window(0, 5 * longint'(variant) - 2 * longint'(Bytes) - 1, 1 + variant,
                                 5 * Bytes / (1 + variant), 3 * Bytes, Bytes - variant));
    end

    // Longest count at step 0, most negative start, longest step and widest limit
    cmd_queue.push_back(window(Bytes * rnd_below(Quarter), -longint'(Bytes) / 2, 0, 1023, 2 * Bytes,
                               Bytes));
    cmd_queue.push_back(window(0, -(longint'(1) << 21), 4096, 1023, Quarter * Bytes, Bytes));
    cmd_queue.push_back(window(0, 0, 65535, 40, Cfg.SpadBytes - 1, Bytes));
    cmd_queue.push_back(window(7 * Bytes, 3, 65535, 40, Cfg.SpadBytes - 7 * Bytes, Bytes));
    wait_idle();

    // Words read, written and read again by the next command, once across a
    // word edge and once where one command ends and the next begins
    word = 2 * Quarter + 1 + rnd_below(Quarter - 3);
    cmd_queue.push_back(window(word * Bytes, 3, 0, 4, 2 * Bytes, Bytes));
    wait_idle();
    pw_script_addr = '{spad_addr_t'(word), spad_addr_t'(word + 1)};
    pw_script_data = '{rnd_word(), rnd_word()};
    wait_idle();
    wait_wr_empty();
    cmd_queue.push_back(window(word * Bytes, 3, 0, 4, 2 * Bytes, Bytes));
    cmd_queue.push_back(window((word - 1) * Bytes, 0, Bytes, 2, 2 * Bytes, Bytes));
    wait_idle();
    pw_script_addr = '{spad_addr_t'(word)};
    pw_script_data = '{rnd_word()};
    wait_idle();
    wait_wr_empty();
    cmd_queue.push_back(window(word * Bytes, 0, 1, 2, Bytes, Bytes));
    wait_idle();
    phase = PhaseTraffic;
  endtask

  // Reset with every stream and the window reader busy. Writes in flight are
  // lost, so the writers' half is written again before it is read.
  task automatic reset_mid_traffic();
    wait_idle();
    phase    = PhaseTraffic;
    pw_left  = 400;
    dw_left  = 400;
    dww_left = 400;
    sg_left  = 400;
    rr_lo    = 0;
    rr_words = 2 * Quarter;
    rr_left  = 400;
    for (int i = 0; i < 40; i++) begin
      cmd_queue.push_back(make_cmd(rnd_below(Quarter), Quarter));
    end
    repeat (100 + rnd_below(300)) @(posedge clk_i);
    pw_left   = 0;
    dw_left   = 0;
    dww_left  = 0;
    sg_left   = 0;
    rr_left   = 0;
    reset_req = 1'b1;
    while (reset_req || !tb_rst_n) begin
      @(posedge clk_i);
    end
    for (int writer = 0; writer < 3; writer++) begin
      init_next[writer] = 2 * Quarter + writer * (2 * Quarter) / 3;
      init_end[writer]  = 2 * Quarter + (writer + 1) * (2 * Quarter) / 3;
    end
    init_end[2] = NumWords;
    phase       = PhaseInit;
    while (init_next[0] < init_end[0] || init_next[1] < init_end[1]
        || init_next[2] < init_end[2]) begin
      @(posedge clk_i);
    end
    wait_idle();
    wait_wr_empty();
    phase = PhaseTraffic;
  endtask

  initial begin
    cgn_win_cmd_t cmd;
    int unsigned  run_seed;
    done_o = 1'b0;

    // make passes +seed, which moves the stimulus off the fixed default
    if ($value$plusargs("seed=%d", run_seed)) begin
      rng_state = ((Seed ^ (run_seed << 8)) * 32'h9E37_79B9 + 32'd1) | 32'd1;
    end
    @(posedge rst_ni);
    repeat (3) @(posedge clk_i);

    // Fill the whole memory through three writers
    for (int writer = 0; writer < 3; writer++) begin
      init_next[writer] = writer * NumWords / 3;
      init_end[writer]  = (writer + 1) * NumWords / 3;
    end
    init_end[2] = NumWords;
    phase       = PhaseInit;
    while (init_next[0] < init_end[0] || init_next[1] < init_end[1]
        || init_next[2] < init_end[2]) begin
      @(posedge clk_i);
    end
    wait_idle();
    wait_wr_empty();

    // Windows over the read-only half with traffic on every other stream
    phase    = PhaseTraffic;
    pw_left  = 3000;
    dw_left  = 3000;
    dww_left = 3000;
    sg_left  = 3000;
    rr_lo    = 0;
    rr_words = 2 * Quarter;
    rr_left  = 3000;
    for (int i = 0; i < NumRand; i++) begin
      cmd_queue.push_back(make_cmd(rnd_below(Quarter), Quarter));
    end
    // Every stride with narrow packed inputs, both edges
    for (int stride = 1; stride <= 6; stride++) begin
      for (int chans = 1; chans <= 5; chans++) begin
        cmd       = '0;
        cmd.base  = spad_addr_t'(Bytes * rnd_below(Quarter / 2));
        cmd.start = 22'(-3 * chans);
        cmd.step  = 16'(stride * chans);
        cmd.count = 10'((300 + stride - 1) / stride + 2);
        cmd.limit = spad_addr_t'(300 * chans);
        cmd.width = 9'((Bytes / chans) * chans);
        cmd_queue.push_back(cmd);
      end
    end
    wait_idle();

    // Second round with back-to-back commands and full output rate
    stall_pct = 0;
    for (int i = 0; i < NumRand / 2; i++) begin
      cmd_queue.push_back(make_cmd(rnd_below(Quarter), Quarter));
    end
    pw_left  = 1000;
    dw_left  = 1000;
    dww_left = 1000;
    sg_left  = 1000;
    rr_left = 1000;
    wait_idle();
    stall_pct = 30;

    reset_mid_traffic();

    // Everything written above is visible once wr_empty is seen
    for (int round = 0; round < 20; round++) begin
      pw_left  = 1 + rnd_below(6);
      dww_left = 1 + rnd_below(6);
      sg_left  = 1 + rnd_below(6);
      while (pw_left != 0 || dww_left != 0 || sg_left != 0 || pw_valid || dww_valid || sg_valid) begin
        @(posedge clk_i);
      end
      phase = PhaseFlush;
      wait_wr_empty();
      rr_lo    = 2 * Quarter;
      rr_words = 2 * Quarter;
      rr_left  = 40;
      for (int i = 0; i < 10; i++) begin
        cmd_queue.push_back(make_cmd(2 * Quarter + rnd_below(Quarter), Quarter));
      end
      wait_idle();
      phase = PhaseTraffic;
    end

    directed_windows();

    // Sustained rate
    cmd       = '0;
    cmd.base  = '0;
    cmd.start = '0;
    cmd.step  = 16'(2 * Bytes);
    cmd.count = 10'd1000;
    cmd.limit = spad_addr_t'(Quarter * Bytes);
    cmd.width = 9'(Bytes);
    measure_rate("aligned stride 2", cmd, 4, 1'b0);
    measure_rate("aligned stride 2 with traffic", cmd, 4, 1'b1);
    cmd.start = 22'(-2);
    cmd.step  = 16'd1;
    cmd.width = 9'(Bytes - 1);
    measure_rate("packed stride 1", cmd, 4, 1'b0);
    measure_rate("packed stride 1 with traffic", cmd, 4, 1'b1);
    cmd.start = 22'(-5);
    cmd.step  = 16'(Bytes + Bytes / 4 + 3);
    cmd.count = 10'd300;
    measure_rate("unaligned long steps", cmd, 8, 1'b0);
    measure_rate("unaligned long steps with traffic", cmd, 8, 1'b1);
    cmd.step  = 16'd1536;
    cmd.count = 10'd60;
    cmd.start = 22'(7);
    measure_rate("1536-byte steps", cmd, 30, 1'b0);

    // Starvation bound
    bank_conflict(0, 3000);
    bank_conflict(NumBanks - 1 - rnd_below(NumBanks - 1), 3000);

    wait_idle();
    if (resets_done == 1) begin
      passed++;
    end else begin
      fail($sformatf("%0d resets in mid-traffic, want 1", resets_done));
    end
    done_o = 1'b1;
  end

endmodule
