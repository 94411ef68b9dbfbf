// =============================================================================
// tb_cgn_dw_env.sv
// Depthwise engine stimulus, reference and rate checks
// =============================================================================

module tb_cgn_dw_env
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg          = CgnDefaultCfg,
  parameter int unsigned RandomLayers = 40
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   passed_o,
  output int   failed_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned GroupBits = 4;

  // Per-command overhead stated in the interface specification, with the
  // two-cycle read latency of the rate phase, on top of the halo reads
  localparam int unsigned FixedOverhead = 30;

  // Cost of a command that follows another at once, on top of its halo
  // reads, of which at least ChainHalo count
  localparam int unsigned ChainGap = 13;
  localparam int unsigned ChainHalo = 2;

  typedef logic [VecWidth-1:0] vec_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        dw_valid;
  cgn_dw_cmd_t                 dw;
  logic                        dw_ready;
  logic                        dw_done;
  logic                        busy;
  logic                        prm_fill;
  logic                        prm_ready;
  logic                        prm_rd_en;
  logic                        prm_rd_pbuf;
  logic        [GroupBits-1:0] prm_rd_group;
  logic        [   Dim*32-1:0] prm_bias;
  logic        [   Dim*16-1:0] prm_mult;
  logic        [    Dim*6-1:0] prm_shift;
  logic        [  Dim*128-1:0] prm_weight;
  logic                        req_valid;
  logic                        req_ready;
  spad_addr_t                  req_addr;
  logic                        rsp_valid;
  vec_t                        rsp_rdata;
  logic                        wr_valid;
  logic                        wr_ready;
  spad_addr_t                  wr_addr;
  vec_t                        wr_wdata;

  cgn_vpu_dw #(
    .Cfg      (Cfg),
    .GroupBits(GroupBits)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dw_valid_i    (dw_valid),
    .dw_i          (dw),
    .dw_ready_o    (dw_ready),
    .dw_done_o     (dw_done),
    .busy_o        (busy),
    .prm_fill_o    (prm_fill),
    .prm_ready_i   (prm_ready),
    .prm_rd_en_o   (prm_rd_en),
    .prm_rd_pbuf_o (prm_rd_pbuf),
    .prm_rd_group_o(prm_rd_group),
    .prm_bias_i    (prm_bias),
    .prm_mult_i    (prm_mult),
    .prm_shift_i   (prm_shift),
    .prm_weight_i  (prm_weight),
    .req_valid_o   (req_valid),
    .req_ready_i   (req_ready),
    .req_addr_o    (req_addr),
    .rsp_valid_i   (rsp_valid),
    .rsp_rdata_i   (rsp_rdata),
    .wr_valid_o    (wr_valid),
    .wr_ready_i    (wr_ready),
    .wr_addr_o     (wr_addr),
    .wr_wdata_o    (wr_wdata)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  `include "tb_cgn_requant_ref.svh"

  function automatic logic [7:0] mix(int unsigned a, int unsigned b, int unsigned c);
    int unsigned h;
    h = (a * 32'h9E37_79B1) ^ (b * 32'h85EB_CA77) ^ (c * 32'hC2B2_AE3D);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h[7:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Layers: one input map and one parameter set each
  // ---------------------------------------------------------------------------
  typedef struct {
    int channels;
    int t_len;
    int kernel;
    int dilation;
    int pad;
    int in_base;
    int seed;
    bit pbuf;
    int weight[256][15];
    int bias[256];
    int mult[256];
    int shift[256];
    bit rails;
  } layer_t;

  typedef struct {
    cgn_dw_cmd_t cmd;
    int          layer;
    bit          timed;
    bit          chained;
    bit          chain_first;
    bit          chain_last;
    int          expected_cycles;
    int          rate_cycles;
    int          halo;
    int          out_word;
    int          groups;
  } job_t;

  typedef logic [CaseBits*Dim-1:0] case_word_t;

  layer_t     layers        [$];
  job_t       jobs          [$];
  vec_t       expect_word   [int][$];
  case_word_t expect_case   [int][$];
  int         expect_count;
  int         next_out_word;
  int         rail_planned  [CaseBits];
  int         rail_seen     [CaseBits];

  localparam int SpadWords = (1 << SpadAddrWidth) / Dim;

  function automatic int row_bytes(int channels);
    return ((channels + Dim - 1) / Dim) * Dim;
  endfunction

  function automatic int map_bytes(int channels, int t_len);
    return (channels < Dim) ? channels * t_len : row_bytes(channels) * t_len;
  endfunction

  // Input value of a layer; bytes outside the map are arbitrary
  function automatic logic [7:0] in_value(int layer, int t, int i);
    return mix(layers[layer].seed, t, i);
  endfunction

  function automatic vec_t read_word(int layer, int addr);
    vec_t word;
    int   offset;
    int   t;
    int   i;
    int   channels;
    channels = layers[layer].channels;
    for (int b = 0; b < Dim; b++) begin
      offset = addr * Dim + b - layers[layer].in_base;
      if ((offset >= 0) && (offset < map_bytes(channels, layers[layer].t_len))) begin
        if (channels < Dim) begin
          t = offset / channels;
          i = offset % channels;
        end else begin
          t = offset / row_bytes(channels);
          i = offset % row_bytes(channels);
        end
        word[8*b+:8] = (i < channels) ? in_value(layer, t, i) : 8'h00;
      end else begin
        word[8*b+:8] = mix(32'hDEAD, addr, b);
      end
    end
    return word;
  endfunction

  function automatic int pick_channels();
    int kind = $urandom_range(9);
    case (kind)
      0:       return 1;
      1:       return 7;
      2:       return 16;
      3:       return 63;
      4:       return 64;
      5:       return 100;
      6:       return 200;
      7:       return 256;
      8:       return Dim - 1;
      default: return $urandom_range(256, 1);
    endcase
  endfunction

  task automatic new_layer(int channels, int t_len, int kernel, int dilation, int pad);
    layer_t layer;
    int     kind;
    layer.channels = channels;
    layer.t_len    = t_len;
    layer.kernel   = kernel;
    layer.dilation = dilation;
    layer.pad      = pad;
    layer.seed     = int'($urandom);
    layer.pbuf     = 1'($urandom);
    layer.rails    = 1'b0;
    layer.in_base  = $urandom_range(SpadWords / 2 - map_bytes(channels, t_len) / Dim - 2) * Dim;
    for (int c = 0; c < 256; c++) begin
      kind = $urandom_range(3);
      for (int j = 0; j < 15; j++) begin
        layer.weight[c][j] = int'($signed(8'($urandom)));
      end
      case (kind)
        0: begin
          // ties at every shift
          layer.bias[c]  = 0;
          layer.mult[c]  = 1;
          layer.shift[c] = $urandom_range(12, 1);
        end
        1: begin
          // full range, mostly saturating
          layer.bias[c]  = int'($urandom);
          layer.mult[c]  = $urandom_range(65535);
          layer.shift[c] = $urandom_range(63);
        end
        default: begin
          // results spread over the int8 range
          layer.bias[c]  = $urandom_range(4000) - 2000;
          layer.mult[c]  = $urandom_range(65535, 1);
          layer.shift[c] = $urandom_range(26, 16);
        end
      endcase
    end
    layers.push_back(layer);
  endtask

  // Fixed records, weights and inputs that take the results past both rails,
  // with and without a shift. Channel c takes record c % RailRecords.
  localparam int RailRecords = 6;

  int rail_bias [RailRecords] = '{0, 0, 32'sd2147483647, -32'sd2147483648, 0, 0};
  int rail_mult [RailRecords] = '{1, 1, 65535, 65535, 1, 1};
  int rail_shift[RailRecords] = '{0, 9, 39, 39, 0, 7};

  task automatic new_rail_layer(int channels, int t_len, int kernel, int dilation, int pad);
    layer_t layer;
    int     record;
    layer.channels = channels;
    layer.t_len    = t_len;
    layer.kernel   = kernel;
    layer.dilation = dilation;
    layer.pad      = pad;
    layer.seed     = 32'h0051_7A11;
    layer.pbuf     = 1'b0;
    layer.in_base  = 0;
    layer.rails    = 1'b1;
    for (int c = 0; c < 256; c++) begin
      record = c % RailRecords;
      // Record 4 passes one input through unscaled, the others weigh every
      // tap at a rail of INT8
      for (int j = 0; j < 15; j++) begin
        if (record == 4) begin
          layer.weight[c][j] = (j == 0) ? 1 : 0;
        end else begin
          layer.weight[c][j] = (c % 2 == 0) ? 127 : -128;
        end
      end
      layer.bias[c]  = rail_bias[record];
      layer.mult[c]  = rail_mult[record];
      layer.shift[c] = rail_shift[record];
    end
    layers.push_back(layer);
  endtask

  // Input steps read before the first quad of a command can start
  function automatic int halo_steps(layer_t l, int t0, int count);
    int span = (l.kernel - 1) * l.dilation;
    int base = t0 - l.pad;
    int first = (base < 0) ? 0 : base;
    int fill_end = t0 + count - l.pad + span;
    int reach = base + span + 4;
    if (fill_end > l.t_len) begin
      fill_end = l.t_len;
    end
    if (reach > fill_end) begin
      reach = fill_end;
    end
    return (reach > first) ? reach - first : 0;
  endfunction

  // Output words of one command, from the depthwise formula
  task automatic add_command(int layer, int t0, int count, int group, bit timed,
                             bit chained = 1'b0, bit chain_first = 1'b0);
    job_t       job;
    layer_t     l;
    int         out_word;
    int         groups;
    longint     dacc;
    longint     q;
    int         s;
    int         c;
    vec_t       word;
    case_word_t cases;

    l      = layers[layer];
    groups = (l.channels + Dim - 1) / Dim;
    if (next_out_word + count * groups + 1 > SpadWords) begin
      next_out_word = SpadWords / 2;
    end
    out_word = next_out_word;
    next_out_word += count * groups + 1;

    job.cmd             = '0;
    job.cmd.in_base     = spad_addr_t'(l.in_base);
    job.cmd.out_base    = spad_addr_t'(out_word * Dim);
    job.cmd.channels    = 9'(l.channels);
    job.cmd.kernel      = 4'(l.kernel);
    job.cmd.dilation    = 4'(l.dilation);
    job.cmd.pad         = 8'(l.pad);
    job.cmd.t_len       = SampleWidth'(l.t_len);
    job.cmd.t0          = SampleWidth'(t0);
    job.cmd.count       = 10'(count);
    job.cmd.group       = 4'(group);
    job.cmd.pbuf        = l.pbuf;
    job.cmd.ctx         = 4'($urandom);
    job.layer           = layer;
    job.timed           = timed;
    job.chained         = chained;
    job.chain_first     = chain_first;
    job.chain_last      = 1'b0;
    job.rate_cycles     = ((count + 3) / 4) * ((l.kernel > 4) ? l.kernel : 4);
    job.halo            = halo_steps(l, t0, count);
    job.expected_cycles = job.rate_cycles + FixedOverhead + job.halo;
    job.out_word        = out_word;
    job.groups          = groups;
    jobs.push_back(job);

    for (int i = 0; i < count; i++) begin
      cases = '0;
      for (int lane = 0; lane < Dim; lane++) begin
        c    = group * Dim + lane;
        dacc = 0;
        if (c < l.channels) begin
          for (int j = 0; j < l.kernel; j++) begin
            s = t0 + i + j * l.dilation - l.pad;
            if ((s >= 0) && (s < l.t_len)) begin
              dacc += longint'(l.weight[c][j]) * longint'($signed(in_value(layer, s, c)));
            end
          end
          q = rhaz((dacc + longint'(l.bias[c])) * longint'(l.mult[c]), l.shift[c]);
          word[8*lane+:8] = 8'(clamp(q, -128, 127));
          if (l.rails) begin
            cases[CaseBits*lane+:CaseBits] = rail_case(q, l.shift[c], 0);
          end
        end else begin
          word[8*lane+:8] = 8'h00;
        end
      end
      for (int bit_index = 0; bit_index < CaseBits * Dim; bit_index++) begin
        rail_planned[bit_index%CaseBits] += int'(cases[bit_index]);
      end
      expect_word[out_word+i*groups+group].push_back(word);
      expect_case[out_word+i*groups+group].push_back(cases);
      expect_count++;
    end
  endtask

  // Every group of every time block of a layer
  task automatic add_layer_blocks(int layer, int block_len);
    int groups = (layers[layer].channels + Dim - 1) / Dim;
    int t_len = layers[layer].t_len;
    for (int t0 = 0; t0 < t_len; t0 += block_len) begin
      for (int g = 0; g < groups; g++) begin
        add_command(layer, t0, (t_len - t0 < block_len) ? t_len - t0 : block_len, g, 1'b0);
      end
    end
  endtask

  int rate_start;
  int frame_start;

  task automatic build();
    int k;
    int d;
    int t_len;

    // rail records on fixed inputs, two groups, the second one partly filled
    new_rail_layer(Dim + Dim / 2, 16, 3, 1, 1);
    add_layer_blocks(layers.size() - 1, 4);

    // every kernel and dilation, halos at both edges
    for (k = 1; k <= 15; k++) begin
      for (d = 1; d <= 8; d++) begin
        t_len = $urandom_range(48, 1);
        new_layer(($urandom_range(1) != 0) ? Dim : $urandom_range(Dim - 1, 1), t_len, k, d,
                  $urandom_range((k - 1) * d));
        add_layer_blocks(layers.size() - 1, (t_len > 16) ? $urandom_range(t_len, 1) : t_len);
      end
    end
    // pad at both ends of its range, so that every tap of a step falls on one
    // side of it, on maps shorter and longer than the reach, with blocks of
    // one and of four steps
    for (int n = 0; n < 3; n++) begin
      int kernels[3] = '{2, 5, 15};
      for (d = 1; d <= 8; d += 7) begin
        for (int side = 0; side < 2; side++) begin
          int span;
          int lengths[3];
          k = kernels[n];
          span = (k - 1) * d;
          lengths = '{1, 5, span + 6};
          for (int m = 0; m < 3; m++) begin
            new_layer((m % 2 == 0) ? Dim : Dim / 4 + 1, lengths[m], k, d, side * span);
            add_layer_blocks(layers.size() - 1, 1);
            new_layer((m % 2 == 0) ? 2 * Dim + 3 : Dim - 1, lengths[m], k, d, side * span);
            add_layer_blocks(layers.size() - 1, 4);
          end
        end
      end
    end

    // empty commands must complete without reading
    for (int n = 0; n < 3; n++) begin
      new_layer(pick_channels(), 40, 15, 8, 0);
      add_command(layers.size() - 1, $urandom_range(39), 0, 0, 1'b0);
    end

    // random layers
    for (int n = 0; n < RandomLayers; n++) begin
      int channels = pick_channels();
      k     = $urandom_range(15, 1);
      d     = $urandom_range(8, 1);
      t_len = ($urandom_range(3) == 0) ? $urandom_range(8, 1) : $urandom_range(700, 9);
      new_layer(channels, t_len, k, d, $urandom_range((k - 1) * d));
      add_layer_blocks(layers.size() - 1, $urandom_range(512, 1));
    end

    // rate phase, long blocks on an idle engine and a free port
    rate_start = jobs.size();
    for (k = 1; k <= 15; k++) begin
      new_layer(Dim, 1200, k, 8, ((k - 1) * 8) / 2);
      add_command(layers.size() - 1, 300, 512, 0, 1'b1);
      new_layer(Dim, 1200, k, 1, (k - 1) / 2);
      add_command(layers.size() - 1, 300, 512, 0, 1'b1);
      new_layer(Dim / 4, 1200, k, 8, ((k - 1) * 8) / 2);
      add_command(layers.size() - 1, 300, 512, 0, 1'b1);
      new_layer(1, 600, k, 1 + k % 8, (k - 1) * (1 + k % 8));
      add_command(layers.size() - 1, 0, 512, 0, 1'b1);
    end

    // one 512-step block of 256 channels at kernel 15, every group timed
    frame_start = jobs.size();
    new_layer(256, 1024, 15, 1, 7);
    for (int g = 0; g < 256 / Dim; g++) begin
      add_command(layers.size() - 1, 256, 512, g, 1'b1);
    end

    // the same block again with the groups back to back
    for (int g = 0; g < 256 / Dim; g++) begin
      add_command(layers.size() - 1, 256, 512, g, 1'b0, 1'b1, g == 0);
    end
    jobs[jobs.size()-1].chain_last = 1'b1;

    // time blocks back to back, halos at both edges of the map
    for (int n = 0; n < 8; n++) begin
      int kernels[8] = '{1, 2, 3, 4, 5, 7, 9, 15};
      int channels = (n % 2 == 0) ? Dim : Dim / 4;
      k     = kernels[n];
      d     = 1 + (n * 3) % 8;
      t_len = 700 + 37 * n;
      new_layer(channels, t_len, k, d, ((k - 1) * d) / 2);
      for (int t0 = 0; t0 < t_len; t0 += 128) begin
        add_command(layers.size() - 1, t0, (t_len - t0 < 128) ? t_len - t0 : 128, 0, 1'b0, 1'b1,
                    t0 == 0);
      end
      jobs[jobs.size()-1].chain_last = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  /* verilator lint_off BLKSEQ */
  int          next_job;
  int          dw_job;
  int          running;
  int          front;
  int          inflight         [$];
  longint      inflight_take    [$];
  longint      chain_take;
  int          chain_cycles;
  int          chain_expected;
  int          chain_commands;
  int          jobs_done;
  longint      cycle;
  longint      take_cycle;
  longint      written_at    [int];
  bit          built;
  int unsigned stall_cmd;
  int unsigned stall_port;
  int unsigned stall_write;
  int          latency_max;
  spad_addr_t  pending          [$];
  longint      due              [$];
  int          result_passed;
  int          result_failed;
  int          rate_failed;
  int          reported;
  int          frame_cycles_256;

  function automatic int unsigned pick_stall();
    int unsigned kind = $urandom_range(4);
    case (kind)
      0:       return 0;
      1:       return 20;
      2:       return 50;
      default: return 85;
    endcase
  endfunction

  function automatic bit rate_phase();
    return next_job > rate_start;
  endfunction

  initial begin
    built         = 1'b0;
    expect_count  = 0;
    rail_planned  = '{default: 0};
    next_out_word = SpadWords / 2;
    build();
    built = 1'b1;
  end

  // Parameter port: a command's parameters are staged in FillCycles cycles,
  // as in the parameter buffers, or later outside the rate phase. Outputs
  // follow a read by one cycle and hold.
  localparam int FillCycles = Dim / 8;

  logic prm_staged_q;
  int   fill_wait;

  assign prm_ready = prm_staged_q && !prm_fill;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_staged_q <= 1'b0;
      fill_wait = 0;
    end else if (prm_fill) begin
      prm_staged_q <= 1'b0;
      fill_wait = FillCycles + (rate_phase() ? 0 : $urandom_range(6));
    end else if (fill_wait > 0) begin
      fill_wait--;
      if (fill_wait == 0) begin
        prm_staged_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (prm_rd_en) begin
      for (int lane = 0; lane < Dim; lane++) begin
        automatic int c = int'(prm_rd_group) * Dim + lane;
        automatic layer_t l = layers[jobs[front].layer];
        if (prm_rd_pbuf !== l.pbuf) begin
          result_failed++;
          $display("[A=%0d] parameter buffer select wrong", Dim);
        end
        prm_bias[32*lane+:32] <= (c < 256) ? 32'(l.bias[c]) : 32'h0;
        prm_mult[16*lane+:16] <= (c < 256) ? 16'(l.mult[c]) : 16'h0;
        prm_shift[6*lane+:6]  <= (c < 256) ? 6'(l.shift[c]) : 6'h0;
        for (int j = 0; j < 16; j++) begin
          prm_weight[128*lane+8*j+:8] <= ((c < 256) && (j < 15)) ? 8'(l.weight[c][j]) : 8'h00;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_valid  <= 1'b0;
      dw        <= '0;
      dw_job    <= 0;
      req_ready <= 1'b0;
      wr_ready  <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
      next_job         = 0;
      running          = -1;
      front            = 0;
      inflight.delete();
      inflight_take.delete();
      written_at.delete();
      chain_take       = 0;
      chain_cycles     = 0;
      chain_expected   = 0;
      chain_commands   = 0;
      jobs_done        = 0;
      cycle            = 0;
      stall_cmd        = 0;
      stall_port       = 0;
      stall_write      = 0;
      latency_max      = 10;
      result_passed    = 0;
      result_failed    = 0;
      rate_failed      = 0;
      reported         = 0;
      frame_cycles_256 = 0;
      rail_seen        = '{default: 0};
    end else if (built) begin
      cycle++;
      if (!rate_phase() && (cycle % 500 == 1)) begin
        stall_cmd   = pick_stall();
        stall_port  = pick_stall();
        stall_write = pick_stall();
        latency_max = $urandom_range(12, 1);
      end

      // Completion and the cycle count of a timed command
      if (dw_done) begin
        if (inflight.size() == 0) begin
          running = -1;
        end else begin
          running    = inflight.pop_front();
          take_cycle = inflight_take.pop_front();
        end
        // The sequencer counts a command's output as landed from its done pulse
        if (running >= 0) begin
          automatic int unwritten = 0;
          for (int i = 0; i < int'(jobs[running].cmd.count); i++) begin
            automatic int addr = jobs[running].out_word + i * jobs[running].groups
                                 + int'(jobs[running].cmd.group);
            if (!written_at.exists(addr) || (written_at[addr] < take_cycle)) begin
              unwritten++;
            end
          end
          if (unwritten != 0) begin
            result_failed++;
            if (reported++ < 8) begin
              $display("[A=%0d] job %0d done with %0d of %0d words unwritten", Dim, running,
                       unwritten, jobs[running].cmd.count);
            end
          end
        end
        if (running < 0) begin
          result_failed++;
          $display("[A=%0d] done without a command", Dim);
        end else if (jobs[running].chained) begin
          // first take to last done of the chain
          if (jobs[running].chain_first) begin
            chain_take     = take_cycle;
            chain_expected = jobs[running].expected_cycles;
            chain_commands = 1;
          end else begin
            chain_expected += jobs[running].rate_cycles + int'(ChainGap)
                + ((jobs[running].halo > int'(ChainHalo)) ? jobs[running].halo : int'(ChainHalo));
            chain_commands++;
          end
          if (jobs[running].chain_last) begin
            automatic layer_t l = layers[jobs[running].layer];
            chain_cycles = int'(cycle - chain_take);
            $display(
              "TARGET A=%0d C=%0d k=%0d d=%0d, %0d commands back to back: %0d cycles (target %0d) %s",
              Dim, l.channels, l.kernel, l.dilation, chain_commands, chain_cycles, chain_expected,
              (chain_cycles > chain_expected) ? "FAIL" : "ok");
            if (chain_cycles > chain_expected) begin
              rate_failed++;
            end
          end
        end else if (jobs[running].timed) begin
          automatic int measured = int'(cycle - take_cycle);
          automatic int fixed = measured - jobs[running].rate_cycles - jobs[running].halo;
          automatic layer_t l = layers[jobs[running].layer];
          automatic bit late = measured > jobs[running].expected_cycles;
          $display(
            "TARGET A=%0d C=%0d k=%0d d=%0d t0=%0d steps=%0d: %0d cycles, %0.3f per step (target %0.3f), fixed overhead %0d + %0d halo steps (target %0d + %0d) %s",
            Dim, l.channels, l.kernel, l.dilation, jobs[running].cmd.t0, jobs[running].cmd.count,
            measured,
            real'(measured - FixedOverhead - jobs[running].halo) / real'(jobs[running].cmd.count),
            real'(jobs[running].rate_cycles) / real'(jobs[running].cmd.count), fixed,
            jobs[running].halo, FixedOverhead, jobs[running].halo, late ? "FAIL" : "ok");
          if (late) begin
            rate_failed++;
          end
          if (running >= frame_start) begin
            frame_cycles_256 += measured;
          end
        end
        jobs_done++;
        running = -1;
      end

      if (dw_valid && dw_ready) begin
        front = dw_job;
        inflight.push_back(dw_job);
        inflight_take.push_back(cycle);
      end
      if (!dw_valid || dw_ready) begin
        // Timed commands start on an idle engine, chained ones follow at once
        if ((next_job < jobs.size()) && (jobs[next_job].chained || ($urandom_range(
            99
          ) >= stall_cmd)) &&
            (!(jobs[next_job].timed || jobs[next_job].chain_first) || ((inflight.size() == 0)
             && !(dw_valid && dw_ready) && !busy))) begin
          dw_valid <= 1'b1;
          dw       <= jobs[next_job].cmd;
          dw_job   <= next_job;
          next_job++;
        end else begin
          dw_valid <= 1'b0;
        end
      end

      // Reads return in order, writes are checked against the reference
      if (req_valid && req_ready) begin
        pending.push_back(req_addr);
        due.push_back(cycle + (rate_phase() ? 1 : longint'($urandom_range(latency_max, 1))));
      end
      rsp_valid <= 1'b0;
      if ((due.size() != 0) && (due[0] <= cycle)) begin
        void'(due.pop_front());
        rsp_valid <= 1'b1;
        rsp_rdata <= read_word(jobs[front].layer, int'(pending.pop_front()));
      end
      if (wr_valid && wr_ready) begin
        automatic int addr = int'(wr_addr);
        written_at[addr] = cycle;
        if (!expect_word.exists(addr) || (expect_word[addr].size() == 0)) begin
          result_failed++;
          if (reported++ < 8) begin
            $display("[A=%0d] write to unexpected word %0d", Dim, addr);
          end
        end else begin
          automatic vec_t want = expect_word[addr].pop_front();
          automatic case_word_t cases = expect_case[addr].pop_front();
          if (wr_wdata !== want) begin
            result_failed++;
            if (reported++ < 8) begin
              $display("[A=%0d] job %0d word %0d: got %h expected %h", Dim, front, addr,
                       wr_wdata, want);
            end
          end else begin
            result_passed++;
            for (int bit_index = 0; bit_index < CaseBits * Dim; bit_index++) begin
              rail_seen[bit_index%CaseBits] += int'(cases[bit_index]);
            end
          end
        end
      end
      req_ready <= rate_phase() || ($urandom_range(99) >= stall_port);
      wr_ready  <= rate_phase() || ($urandom_range(99) >= stall_write);
    end
  end

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  int missing;

  assign passed_o = result_passed;
  assign failed_o = result_failed + rate_failed + missing;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      missing = 0;
    end else if (built && !done_o && (jobs_done == jobs.size()) && !busy) begin
      done_o <= 1'b1;
      foreach (expect_word[addr]) begin
        missing += expect_word[addr].size();
      end
      if (missing != 0) begin
        $display("[A=%0d] %0d expected words never written", Dim, missing);
      end
      if (rate_failed != 0) begin
        $display("[A=%0d] %0d timed commands above the stated cycle count", Dim, rate_failed);
      end

      // Every rail and zero-shift case of the rail layer, each checked against the reference
      $display(
        "[A=%0d] rail cases checked: INT8 high %0d of %0d, low %0d of %0d, zero shift %0d of %0d, saturating %0d of %0d",
        Dim, rail_seen[CaseHigh], rail_planned[CaseHigh], rail_seen[CaseLow],
        rail_planned[CaseLow], rail_seen[CaseZeroShift], rail_planned[CaseZeroShift],
        rail_seen[CaseZeroShiftSat], rail_planned[CaseZeroShiftSat]);
      for (int bit_index = 0; bit_index < CaseBits; bit_index++) begin
        if ((rail_planned[bit_index] == 0)
            || (rail_seen[bit_index] != rail_planned[bit_index])) begin
          $display("[A=%0d] rail case %0d reached %0d of %0d times", Dim, bit_index,
                   rail_seen[bit_index], rail_planned[bit_index]);
          missing++;
        end
      end
      $display(
        "TARGET A=%0d 256 channels, kernel 15: %0.2f cycles per frame (target %0d plus overhead)",
        Dim, real'(frame_cycles_256) / 512.0, 15);
      $display("[A=%0d] %0d layers, %0d commands, %0d words in %0d cycles", Dim, layers.size(),
               jobs.size(), expect_count, cycle);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
