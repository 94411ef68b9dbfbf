// =============================================================================
// tb_cgn_vpu_env.sv
// Stimulus, reference and checker for one lane count
// =============================================================================

module tb_cgn_vpu_env
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnDefaultCfg,
  parameter int unsigned NumLayers = 12
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   passed_o,
  output int   failed_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned SumWidth = Dim * 32;
  localparam int unsigned MaxGroups = 256 / Dim;
  localparam int unsigned BlockBeats = ParamBlockBytes / BeatBytes;

  typedef logic [VecWidth-1:0] vec_t;
  typedef logic [SumWidth-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                       post_valid;
  cgn_post_cmd_t                              post;
  logic                                       post_ready;
  logic                                       post_done;
  logic                                       param_valid;
  cgn_param_cmd_t                             param;
  logic                                       param_ready;
  logic                                       param_done;
  logic                                       dw_valid;
  cgn_dw_cmd_t                                dw;
  logic                                       dw_ready;
  logic                                       dw_req_ready;
  logic                                       dw_wr_ready;
  logic                                       dw_rsp_valid;
  vec_t                                       dw_rsp_data;
  logic                                       dw_done;
  logic                                       idle;
  logic                                       sum_valid;
  sum_t                                       sum;
  logic                                       sum_ready;
  logic                                       prm_valid;
  cgn_dma_rdata_t                             prm;
  logic                                       prm_ready;
  logic                                       pw_valid;
  logic                                       pw_ready;
  spad_addr_t                                 pw_addr;
  vec_t                                       pw_data;
  logic                                       rr_valid;
  logic                                       rr_ready;
  spad_addr_t                                 rr_addr;
  logic                                       rr_rsp_valid;
  vec_t                                       rr_rsp_data;
  logic                                       dw_req_valid;
  spad_addr_t                                 dw_req_addr;
  logic                                       dw_wr_valid;
  spad_addr_t                                 dw_wr_addr;
  vec_t                                       dw_wr_wdata;
  logic                                       logit_valid;
  logic           [            LaneWidth-1:0] logit_lane;
  logic                                       logit_bank;
  logic           [           FrameWidth-2:0] logit_frame;
  logic           [NumClasses*LogitWidth-1:0] logit_data;

  cgn_vpu #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .post_valid_i   (post_valid),
    .post_i         (post),
    .post_ready_o   (post_ready),
    .post_done_o    (post_done),
    .param_valid_i  (param_valid),
    .param_i        (param),
    .param_ready_o  (param_ready),
    .param_done_o   (param_done),
    .dw_valid_i     (dw_valid),
    .dw_i           (dw),
    .dw_ready_o     (dw_ready),
    .dw_done_o      (dw_done),
    .idle_o         (idle),
    .sum_valid_i    (sum_valid),
    .sum_i          (sum),
    .sum_ready_o    (sum_ready),
    .prm_rsp_valid_i(prm_valid),
    .prm_rsp_i      (prm),
    .prm_rsp_ready_o(prm_ready),
    .pw_req_valid_o (pw_valid),
    .pw_req_ready_i (pw_ready),
    .pw_req_addr_o  (pw_addr),
    .pw_req_wdata_o (pw_data),
    .rr_req_valid_o (rr_valid),
    .rr_req_ready_i (rr_ready),
    .rr_req_addr_o  (rr_addr),
    .rr_rsp_valid_i (rr_rsp_valid),
    .rr_rsp_rdata_i (rr_rsp_data),
    .dw_req_valid_o (dw_req_valid),
    .dw_req_ready_i (dw_req_ready),
    .dw_req_addr_o  (dw_req_addr),
    .dw_rsp_valid_i (dw_rsp_valid),
    .dw_rsp_rdata_i (dw_rsp_data),
    .dw_wr_valid_o  (dw_wr_valid),
    .dw_wr_ready_i  (dw_wr_ready),
    .dw_wr_addr_o   (dw_wr_addr),
    .dw_wr_wdata_o  (dw_wr_wdata),
    .logit_valid_o  (logit_valid),
    .logit_lane_o   (logit_lane),
    .logit_bank_o   (logit_bank),
    .logit_frame_o  (logit_frame),
    .logit_data_o   (logit_data)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic, written from the numeric rules
  // ---------------------------------------------------------------------------
  `include "tb_cgn_requant_ref.svh"

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  typedef struct {
    int bias;
    int mult;
    int shift;
    int mode;
  } channel_t;

  typedef struct {
    cgn_post_cmd_t cmd;
    int            param_job;
    int            dw_gate;
    int            check_first;
    int            check_count;
  } post_item_t;

  typedef struct {
    logic pbuf;
    int   post_gate;
    int   dw_gate;
  } param_item_t;

  typedef logic [CaseBits*Dim-1:0] case_word_t;
  typedef logic [CaseBits*NumClasses-1:0] case_logit_t;

  param_item_t                     param_jobs     [              $];
  logic        [            255:0] beats          [              $];
  post_item_t                      posts          [              $];
  sum_t                            sums           [              $];
  vec_t                            expect_word    [int]             [ $];
  vec_t                            expect_start   [int]             [ $];
  case_word_t                      expect_case    [int]             [ $];
  case_word_t                      case_start     [int]             [ $];
  case_logit_t                     logit_case     [int];
  int                              expect_count;
  int                              dw_words;
  logic        [NumClasses*16-1:0] expect_logit   [int];
  bit                              logit_seen     [int];
  int                              final_layers;
  int                              posts_before   [    NumLayers+1];
  int                              dws_before     [    NumLayers+1];
  cgn_dw_cmd_t                     dws            [              $];
  int                              dw_job         [              $];
  int                              dw_post_gate   [              $];
  int                              dw_dw_gate     [              $];
  int                              timed_alone;
  int                              timed_busy;
  int                              rate_gate;
  int                              next_post_word;
  int                              next_dw_word;

  // Output bytes of each post, which must be written before its done pulse
  int                              check_addr     [              $];
  logic        [              7:0] check_value    [              $];

  channel_t                        channel        [            256];
  channel_t                        dw_channel     [            256];
  logic        [              7:0] dw_weight      [            256] [16];
  logic        [              7:0] table_bytes    [            256];
  logic        [              7:0] block          [ParamBlockBytes];

  // Range ends of every record field, taken by the directed layers
  int edge_bias [5] = '{-32'sd2147483648, 32'sd2147483647, 0, -1, 1};
  int edge_mult [5] = '{0, 1, 2, 32768, 65535};
  int edge_shift[8] = '{0, 1, 2, 31, 49, 50, 51, 63};
  int edge_acc  [6] = '{-32'sd2147483648, 32'sd2147483647, 0, -1, 1, -32'sd2147483647};

  // ---------------------------------------------------------------------------
  // Requantizer rails and zero shift
  // ---------------------------------------------------------------------------
  // Fixed records and sums of the rail layers. Channel c takes record
  // c % RailRecords and sum (t + c) % RailSums at step t, so every channel
  // meets every sum and the results fall on both sides of both rails.
  localparam int RailMode = 7;
  localparam int RailRecords = 6;
  localparam int RailSums = 16;

  channel_t rail_record[RailRecords] = '{
    '{0, 1, 0, RailMode},
    '{32'sd2147483647, 65535, 0, RailMode},
    '{0, 1050, 13, RailMode},
    '{-32'sd2147483648, 65535, 39, RailMode},
    '{32'sd2147483647, 65535, 39, RailMode},
    '{-3, 7, 0, RailMode}
  };

  int rail_acc[RailSums] = '{
    128, -129, 127, -128, 1000, -1010, 0, 5,
    32767, -32768, 32768, -32769, 40000, -40000,
    32'sd2147483647, -32'sd2147483648
  };

  int rail_planned[2][CaseBits];
  int rail_seen   [2][CaseBits];

  function automatic void count_cases(bit wide, logic [CaseBits-1:0] flags);
    for (int bit_index = 0; bit_index < CaseBits; bit_index++) begin
      rail_seen[wide][bit_index] += int'(flags[bit_index]);
    end
  endfunction

  function automatic channel_t pick_channel(int forced_mode);
    channel_t ch;
    ch.mode = (forced_mode >= 0) ? forced_mode : $urandom_range(5);
    case (ch.mode)
      0: begin
        // exact rounding ties
        ch.bias  = 0;
        ch.mult  = 1;
        ch.shift = $urandom_range(12, 1);
      end
      1: begin
        // shift zero
        ch.bias  = $urandom_range(200) - 100;
        ch.mult  = $urandom_range(3);
        ch.shift = 0;
      end
      2: begin
        // large shifts
        ch.bias  = int'($urandom);
        ch.mult  = $urandom_range(65535);
        ch.shift = $urandom_range(63, 40);
      end
      3: begin
        // full range, mostly saturating
        ch.bias  = int'($urandom);
        ch.mult  = $urandom_range(65535);
        ch.shift = $urandom_range(63);
      end
      6: begin
        // range ends
        ch.bias  = edge_bias[$urandom_range(4)];
        ch.mult  = edge_mult[$urandom_range(4)];
        ch.shift = edge_shift[$urandom_range(7)];
      end
      default: begin
        // mid range, results near the int8 limits
        ch.bias  = $urandom_range(4000) - 2000;
        ch.mult  = $urandom_range(65535, 1);
        ch.shift = $urandom_range(24, 14);
      end
    endcase
    return ch;
  endfunction

  function automatic int pick_acc(channel_t ch);
    int tie;
    case (ch.mode)
      0: begin
        tie = (2 * $urandom_range(300) + 1) << (ch.shift - 1);
        return ($urandom_range(1) != 0) ? tie : -tie;
      end
      1:       return $urandom_range(300) - 150;
      4:       return $urandom_range(20000) - 10000;
      6: begin
        // range ends, or a rounding tie at the channel's shift
        if ((ch.shift != 0) && (ch.shift < 31) && ($urandom_range(3) == 0)) begin
          tie = (2 * $urandom_range(3) + 1) << (ch.shift - 1);
          return ($urandom_range(1) != 0) ? tie : -tie;
        end
        return edge_acc[$urandom_range(5)];
      end
      default: return int'($urandom);
    endcase
  endfunction

  function automatic int pick_cout(bit final_layer);
    int unsigned kind;
    if (final_layer) begin
      return NumClasses;
    end
    kind = $urandom_range(7);
    case (kind)
      0:       return Dim;
      1:       return MaxGroups * Dim;
      2:       return Dim + $urandom_range(Dim - 1, 1);
      3:       return $urandom_range(MaxGroups * Dim, Dim);
      4:       return 1;
      5:       return Dim - 1;
      default: return $urandom_range(Dim - 1, 2);
    endcase
  endfunction

  task automatic build_param_block(logic pbuf, int post_gate, int dw_gate, int forced_mode);
    param_item_t         job;
    logic        [255:0] beat;
    foreach (block[i]) begin
      block[i] = 8'($urandom);
    end
    for (int c = 0; c < 256; c++) begin
      channel[c] = (forced_mode == RailMode) ? rail_record[c%RailRecords]
                                             : pick_channel(forced_mode);
      for (int b = 0; b < 4; b++) begin
        block[8*c+b] = 8'(channel[c].bias >> (8 * b));
      end
      block[8*c+4] = 8'(channel[c].mult);
      block[8*c+5] = 8'(channel[c].mult >> 8);
      block[8*c+6] = 8'(channel[c].shift);
      block[8*c+7] = 8'h00;
    end
    for (int c = 0; c < 256; c++) begin
      dw_channel[c] = (forced_mode == RailMode) ? rail_record[c%RailRecords]
                                                : pick_channel(forced_mode);
      for (int b = 0; b < 4; b++) begin
        block[ParamDwOffset+8*c+b] = 8'(dw_channel[c].bias >> (8 * b));
      end
      block[ParamDwOffset+8*c+4] = 8'(dw_channel[c].mult);
      block[ParamDwOffset+8*c+5] = 8'(dw_channel[c].mult >> 8);
      block[ParamDwOffset+8*c+6] = 8'(dw_channel[c].shift);
      block[ParamDwOffset+8*c+7] = 8'h00;
      for (int j = 0; j < 16; j++) begin
        dw_weight[c][j]              = (j < 15) ? 8'($urandom) : 8'h00;
        block[ParamDwWOffset+16*c+j] = dw_weight[c][j];
      end
    end
    for (int i = 0; i < 256; i++) begin
      table_bytes[i]            = 8'($urandom);
      block[ParamTableOffset+i] = table_bytes[i];
    end
    for (int k = 0; k < BlockBeats; k++) begin
      for (int b = 0; b < BeatBytes; b++) begin
        beat[8*b+:8] = block[BeatBytes*k+b];
      end
      beats.push_back(beat);
    end
    job.pbuf      = pbuf;
    job.post_gate = post_gate;
    job.dw_gate   = dw_gate;
    param_jobs.push_back(job);
  endtask

  // Scratchpad contents seen by reads are a fixed function of the address
  function automatic vec_t read_word(int addr);
    vec_t        word;
    int unsigned mix;
    for (int b = 0; b < Dim; b++) begin
      mix          = (addr * 32'h9E37_79B1) ^ (b * 32'h85EB_CA77);
      mix          = mix ^ (mix >> 15);
      mix          = mix * 32'hC2B2_AE3D;
      mix          = mix ^ (mix >> 13);
      word[8*b+:8] = mix[7:0];
    end
    return word;
  endfunction

  // Post and depthwise writes use separate halves of the address range, and
  // a word written twice is expected in write order.
  localparam int PoolWords = (1 << SpadAddrWidth) / Dim / 2;

  function automatic int alloc_words(int words, bit depthwise);
    int base;
    if (depthwise) begin
      if (next_dw_word + words > 2 * PoolWords) begin
        next_dw_word = PoolWords;
      end
      base = next_dw_word;
      next_dw_word += words;
    end else begin
      if (next_post_word + words > PoolWords) begin
        next_post_word = 0;
      end
      base = next_post_word;
      next_post_word += words;
    end
    return base;
  endfunction

  function automatic int read_region(int words);
    return $urandom_range((1 << SpadAddrWidth) / Dim - words - 1);
  endfunction

  task automatic expect_write(int addr, vec_t word, case_word_t cases = '0);
    expect_word[addr].push_back(word);
    expect_case[addr].push_back(cases);
    expect_count++;
  endtask

  task automatic build_depthwise(int layer, logic pbuf);
    cgn_dw_cmd_t cmd;
    int          channels;
    int          groups;
    int          t_len;
    int          kernel;
    int          dilation;
    int          pad;
    int          blocks;
    int          block_len;
    int          in_word;
    int          out_word;
    longint      dacc;
    longint      q;
    int          s;
    vec_t        word;
    vec_t        x;

    channels = ($urandom_range(2) == 0) ? $urandom_range(Dim - 1, 1) :
      $urandom_range(MaxGroups * Dim, Dim);
    groups = (channels + Dim - 1) / Dim;
    t_len = ($urandom_range(3) == 0) ? $urandom_range(6, 1) : $urandom_range(260, 7);
    kernel = $urandom_range(15, 1);
    dilation = $urandom_range(8, 1);
    pad = $urandom_range((kernel - 1) * dilation);
    blocks = $urandom_range(3, 1);
    block_len = (t_len + blocks - 1) / blocks;
    blocks = (t_len + block_len - 1) / block_len;
    in_word = read_region(t_len * groups + 1);

    for (int b = 0; b < blocks; b++) begin
      int t0 = b * block_len;
      int count = (t_len - t0 < block_len) ? t_len - t0 : block_len;
      for (int g = 0; g < groups; g++) begin
        out_word     = alloc_words(count * groups + 1, 1'b1);
        cmd          = '0;
        cmd.in_base  = spad_addr_t'(in_word * Dim);
        cmd.out_base = spad_addr_t'(out_word * Dim);
        cmd.channels = 9'(channels);
        cmd.kernel   = 4'(kernel);
        cmd.dilation = 4'(dilation);
        cmd.pad      = 8'(pad);
        cmd.t_len    = SampleWidth'(t_len);
        cmd.t0       = SampleWidth'(t0);
        cmd.count    = 10'(count);
        cmd.group    = 4'(g);
        cmd.pbuf     = pbuf;
        cmd.ctx      = 4'($urandom);
        dws.push_back(cmd);
        dw_job.push_back(layer);
        dw_post_gate.push_back(0);
        dw_dw_gate.push_back(0);
        for (int i = 0; i < count; i++) begin
          for (int l = 0; l < Dim; l++) begin
            int c = g * Dim + l;
            dacc = 0;
            for (int j = 0; j < kernel; j++) begin
              s = t0 + i + j * dilation - pad;
              if ((s >= 0) && (s < t_len)) begin
                if (channels < Dim) begin
                  // packed map, a step may straddle two words
                  x = read_word(in_word + (s * channels + l) / Dim);
                  x = x >> (8 * ((s * channels + l) % Dim));
                  dacc += longint'($signed(dw_weight[c][j])) * longint'($signed(x[7:0]));
                end else begin
                  x = read_word(in_word + s * groups + g);
                  dacc += longint'($signed(dw_weight[c][j])) * longint'($signed(x[8*l+:8]));
                end
              end
            end
            q = rhaz(
              (dacc + longint'(dw_channel[c].bias)) * longint'(dw_channel[c].mult),
              dw_channel[c].shift
            );
            word[8*l+:8] = (c < channels) ? 8'(clamp(q, -128, 127)) : 8'h00;
          end
          expect_write(out_word + i * groups + g, word);
          dw_words++;
        end
      end
    end
  endtask

  // The same depthwise command twice, first alone and then while the layer's
  // posts keep post-processing busy
  localparam int TimedSteps = 512;

  task automatic build_timed_depthwise(int layer, logic pbuf);
    cgn_dw_cmd_t cmd;
    int          in_word;
    int          out_word;
    longint      dacc;
    longint      q;
    int          s;
    vec_t        word;
    vec_t        x;

    in_word = read_region(1024 + 1);
    for (int n = 0; n < 2; n++) begin
      out_word     = alloc_words(TimedSteps + 1, 1'b1);
      cmd          = '0;
      cmd.in_base  = spad_addr_t'(in_word * Dim);
      cmd.out_base = spad_addr_t'(out_word * Dim);
      cmd.channels = 9'(Dim);
      cmd.kernel   = 4'd15;
      cmd.dilation = 4'd1;
      cmd.pad      = 8'd7;
      cmd.t_len    = SampleWidth'(1024);
      cmd.t0       = SampleWidth'(256);
      cmd.count    = 10'(TimedSteps);
      cmd.group    = 4'd0;
      cmd.pbuf     = pbuf;
      if (n == 0) begin
        timed_alone = dws.size();
        dw_post_gate.push_back(posts_before[layer-1]);
        dw_dw_gate.push_back(dws.size());
      end else begin
        timed_busy = dws.size();
        dw_post_gate.push_back(0);
        dw_dw_gate.push_back(timed_alone + 1);
      end
      dws.push_back(cmd);
      dw_job.push_back(layer);
      for (int i = 0; i < TimedSteps; i++) begin
        for (int l = 0; l < Dim; l++) begin
          dacc = 0;
          for (int j = 0; j < 15; j++) begin
            s = 256 + i + j - 7;
            x = read_word(in_word + s);
            dacc += longint'($signed(dw_weight[l][j])) * longint'($signed(x[8*l+:8]));
          end
          q = rhaz(
            (dacc + longint'(dw_channel[l].bias)) * longint'(dw_channel[l].mult),
            dw_channel[l].shift
          );
          word[8*l+:8] = 8'(clamp(q, -128, 127));
        end
        expect_write(out_word + i, word);
        dw_words++;
      end
    end
  endtask

  // Layers with a fixed shape, blocks of the given length and range-end
  // records, ahead of the random ones. A rail layer takes the rail records
  // and sums with no activation or residual, so that each output is the
  // requantized result itself.
  typedef struct {
    bit final_layer;
    int cout;
    int steps;
    int block_len;
    bit residual;
    bit rails;
  } directed_t;

  task automatic build_layer(int layer, int forced_cout = 0, int forced_steps = 0,
                             bit directed = 1'b0, directed_t shape = '{0, 0, 0, 0, 0, 0});
    bit         final_layer;
    int         cout;
    int         groups;
    int         steps;
    int         blocks;
    int         block_len;
    int         out_word;
    int         res_word;
    int         lane_bank;
    cgn_act_e   act;
    bit         residual;
    bit         packed_out;
    bit         rails;
    logic       pbuf;
    int         acc         [256];
    int         value       [  ]  [];
    case_word_t cases       [  ];
    post_item_t item;
    sum_t       vec;
    vec_t       word;
    longint     q;
    longint     y;
    int         byte_addr;

    final_layer = (forced_cout == 0) && (final_layers < 2 * Cfg.NumLanes) &&
      ($urandom_range(3) == 0);
    if (directed) begin
      final_layer = shape.final_layer;
    end
    cout = (forced_cout != 0) ? forced_cout : directed ? shape.cout : pick_cout(final_layer);
    groups = (cout + Dim - 1) / Dim;
    packed_out = !final_layer && (cout < Dim);
    steps = (forced_steps != 0) ?
      forced_steps : directed ? shape.steps :
      ($urandom_range(4) == 0) ? $urandom_range(4, 1) : $urandom_range(100, 5);
    blocks = $urandom_range(3, 1);
    block_len = directed ? shape.block_len : (steps + blocks - 1) / blocks;
    blocks = (steps + block_len - 1) / block_len;
    rails = directed && shape.rails;
    act = rails ? ActNone : cgn_act_e'($urandom_range(2));
    residual = (cout >= Dim) && (directed ? shape.residual : ($urandom_range(1) != 0));
    pbuf = layer[0];
    lane_bank = final_layers;

    // A buffer is reloaded only after every post of the layer before last
    build_param_block(pbuf, (layer >= 2) ? posts_before[layer-2] : 0,
                      (layer >= 2) ? dws_before[layer-2] : 0,
                      rails ? RailMode : directed ? 6 : -1);

    if (packed_out) begin
      out_word = alloc_words((steps * cout + Dim - 1) / Dim + 1, 1'b0);
    end else begin
      out_word = alloc_words(steps * groups + 1, 1'b0);
    end
    res_word = read_region(steps * groups + 1);

    value    = new[steps];
    foreach (value[t]) begin
      value[t] = new[groups * Dim];
    end
    cases = new[steps * groups];
    foreach (cases[i]) begin
      cases[i] = '0;
    end

    for (int b = 0; b < blocks; b++) begin
      int t0 = b * block_len;
      int count = (steps - t0 < block_len) ? steps - t0 : block_len;
      for (int g = 0; g < groups; g++) begin
        item.cmd             = '0;
        item.cmd.count       = 10'(count);
        item.cmd.t0          = SampleWidth'(t0);
        item.cmd.group       = 4'(g);
        item.cmd.out_base    = spad_addr_t'(out_word * Dim);
        item.cmd.res_base    = spad_addr_t'(res_word * Dim);
        item.cmd.cout        = 9'(cout);
        item.cmd.act         = act;
        // The flag must be ignored without a full-width map and on the head
        item.cmd.residual    = residual || (!rails && ($urandom_range(3) == 0));
        item.cmd.final_layer = final_layer;
        item.cmd.layer_end   = (b == blocks - 1) && (g == groups - 1);
        item.cmd.pbuf        = pbuf;
        item.cmd.lane        = LaneWidth'(lane_bank >> 1);
        item.cmd.bank        = lane_bank[0];
        item.cmd.ctx         = 4'($urandom);
        item.param_job       = layer;
        item.dw_gate         = (forced_cout != 0) ? rate_gate : 0;
        item.check_first     = check_addr.size();
        for (int i = 0; i < count; i++) begin
          int t = t0 + i;
          for (int l = 0; l < Dim; l++) begin
            int c = g * Dim + l;
            acc[l] = rails ? rail_acc[(t+c)%RailSums] : pick_acc(channel[c]);
            vec[32*l+:32] = acc[l];
            q = rhaz(
              (longint'(acc[l]) + longint'(channel[c].bias)) * longint'(channel[c].mult),
              channel[c].shift
            );
            if (rails && (c < cout)) begin
              logic [CaseBits-1:0] flags;
              flags = rail_case(q, channel[c].shift, final_layer);
              cases[t*groups+g][CaseBits*l+:CaseBits] = flags;
              for (int bit_index = 0; bit_index < CaseBits; bit_index++) begin
                rail_planned[final_layer][bit_index] += int'(flags[bit_index]);
              end
            end
            if (final_layer) begin
              y = clamp(q, -32768, 32767);
            end else begin
              y = clamp(q, -128, 127);
              if (act == ActRelu) begin
                y = (y < 0) ? 0 : y;
              end else if (act == ActTable) begin
                y = longint'($signed(table_bytes[int'(y)+128]));
              end
              if (item.cmd.residual && (cout >= Dim)) begin
                y = clamp(y + longint'($signed(read_word(res_word + t * groups + g) [8*l+:8])),
                          -128, 127);
              end
            end
            value[t][c] = int'(y);
          end
          sums.push_back(vec);
          for (int l = 0; l < Dim; l++) begin
            int c = g * Dim + l;
            if (!final_layer && (c < cout)) begin
              check_addr.push_back(packed_out ? out_word * Dim + t * cout + c
                                              : (out_word + t * groups + g) * Dim + l);
              check_value.push_back(8'(value[t][c]));
            end
          end
        end
        item.check_count = check_addr.size() - item.check_first;
        posts.push_back(item);
      end
    end
    if (forced_cout != 0) begin
      build_timed_depthwise(layer, pbuf);
    end else if ($urandom_range(2) == 0) begin
      build_depthwise(layer, pbuf);
    end
    posts_before[layer] = posts.size();
    dws_before[layer]   = dws.size();

    // Expected image of the layer output
    if (final_layer) begin
      for (int t = 0; t < steps; t++) begin
        logic [NumClasses*16-1:0] logits;
        for (int c = 0; c < NumClasses; c++) begin
          logits[16*c+:16] = 16'(value[t][c]);
        end
        expect_logit[(lane_bank<<10)+t] = logits;
        logit_case[(lane_bank<<10)+t]   = cases[t*groups][CaseBits*NumClasses-1:0];
      end
      final_layers++;
    end else if (packed_out) begin
      // A block that ends inside a word writes that word partly filled first
      for (int b = 0; b < blocks - 1; b++) begin
        int end_byte = (b + 1) * block_len * cout;
        if (end_byte % Dim != 0) begin
          word = '0;
          for (int i = 0; i < Dim; i++) begin
            byte_addr = (end_byte / Dim) * Dim + i;
            if (byte_addr < end_byte) begin
              word[8*i+:8] = 8'(value[byte_addr/cout][byte_addr%cout]);
            end
          end
          expect_write(out_word + end_byte / Dim, word);
        end
      end
      for (int w = 0; w < (steps * cout + Dim - 1) / Dim; w++) begin
        word = '0;
        for (int b = 0; b < Dim; b++) begin
          byte_addr = w * Dim + b;
          if (byte_addr < steps * cout) begin
            word[8*b+:8] = 8'(value[byte_addr/cout][byte_addr%cout]);
          end
        end
        expect_write(out_word + w, word);
      end
    end else begin
      for (int t = 0; t < steps; t++) begin
        for (int g = 0; g < groups; g++) begin
          for (int l = 0; l < Dim; l++) begin
            word[8*l+:8] = (g * Dim + l < cout) ? 8'(value[t][g*Dim+l]) : 8'h00;
          end
          expect_write(out_word + t * groups + g, word, cases[t*groups+g]);
        end
      end
    end
  endtask

  // Testbench processes update their own counters at once
  /* verilator lint_off BLKSEQ */

  // ---------------------------------------------------------------------------
  // Drivers with random stalls
  // ---------------------------------------------------------------------------
  int unsigned stall_post;
  int unsigned stall_param;
  int unsigned stall_beat;
  int unsigned stall_sum;
  int unsigned stall_pw;
  int unsigned stall_rr;
  int unsigned stall_dw;
  int unsigned stall_dw_port;
  int          next_dw;
  int          dw_index;
  int          dw_running;
  longint      dw_take;
  int          cycles_alone;
  int          cycles_busy;
  int          busy_sums;
  bit          rate_phase;
  int          dws_done;
  spad_addr_t  dw_pending    [$];
  longint      dw_due        [$];
  int          next_post;
  int          next_param;
  int          next_beat;
  int          next_sum;
  int          params_done;
  int          posts_done;
  longint      cycle;
  bit          built;
  spad_addr_t  rr_pending    [$];
  longint      rr_due        [$];

  function automatic int unsigned pick_stall();
    int unsigned kind = $urandom_range(4);
    case (kind)
      0:       return 0;
      1:       return 20;
      2:       return 50;
      3:       return 80;
      default: return 95;
    endcase
  endfunction

  // One-step blocks of every map kind, so that back-to-back commands switch
  // records, residual words and partial words at every step, then the rail
  // layers of both output widths
  directed_t directed_shapes[7] = '{
    '{0, MaxGroups * Dim, 3, 1, 1, 0},
    '{0, 1, 9, 1, 0, 0},
    '{0, Dim - 1, 6, 1, 0, 0},
    '{1, NumClasses, 3, 1, 0, 0},
    '{0, Dim + 1, 4, 2, 1, 0},
    '{0, Dim, RailSums, 4, 0, 1},
    '{1, NumClasses, RailSums, RailSums, 0, 1}
  };

  initial begin
    built          = 1'b0;
    rail_planned   = '{default: 0};
    next_post_word = 0;
    next_dw_word   = PoolWords;
    final_layers   = 0;
    expect_count   = 0;
    dw_words       = 0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (layer < $size(directed_shapes)) begin
        build_layer(layer, 0, 0, 1'b1, directed_shapes[layer]);
      end else begin
        build_layer(layer);
      end
    end
    rate_gate = dws.size() + 1;
    build_layer(NumLayers, MaxGroups * Dim, 3 * TimedSteps / MaxGroups + 512);
    expect_start = expect_word;
    case_start   = expect_case;
    built = 1'b1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (built && (cycle != 0)) begin
        $display("[A=%0d] reset at cycle %0d after %0d of %0d posts, %0d of %0d depthwise commands and %0d of %0d parameter loads",
                 Dim, cycle, posts_done, posts.size(), dws_done, dws.size(), params_done, param_jobs.size());
      end
      post_valid   <= 1'b0;
      param_valid  <= 1'b0;
      prm_valid    <= 1'b0;
      sum_valid    <= 1'b0;
      pw_ready     <= 1'b0;
      rr_ready     <= 1'b0;
      rr_rsp_valid <= 1'b0;
      post         <= '0;
      param        <= '0;
      prm          <= '0;
      sum          <= '0;
      rr_rsp_data  <= '0;
      dw_valid     <= 1'b0;
      dw           <= '0;
      rr_pending.delete();
      rr_due.delete();
      dw_pending.delete();
      dw_due.delete();
      dw_req_ready <= 1'b0;
      dw_wr_ready  <= 1'b0;
      dw_rsp_valid <= 1'b0;
      dw_rsp_data  <= '0;
      next_dw = 0;
      dw_index <= 0;
      dw_running    = -1;
      dw_take       = 0;
      cycles_alone  = 0;
      cycles_busy   = 0;
      busy_sums     = 0;
      rate_phase    = 1'b0;
      dws_done      = 0;
      stall_dw      = 0;
      stall_dw_port = 0;
      next_post     = 0;
      next_param    = 0;
      next_beat     = 0;
      next_sum      = 0;
      params_done   = 0;
      posts_done    = 0;
      cycle         = 0;
      stall_post    = 0;
      stall_param   = 0;
      stall_beat    = 0;
      stall_sum     = 0;
      stall_pw      = 0;
      stall_rr      = 0;
    end else if (built) begin
      cycle++;
      if (cycle % 700 == 1) begin
        stall_post    = pick_stall();
        stall_param   = pick_stall();
        stall_beat    = pick_stall();
        stall_sum     = pick_stall();
        stall_pw      = pick_stall();
        stall_rr      = pick_stall();
        stall_dw      = pick_stall();
        stall_dw_port = pick_stall();
      end
      // The timed pair runs on free ports, and the second one while sums flow
      rate_phase = (next_dw > timed_alone);
      if (rate_phase) begin
        stall_post    = 0;
        stall_param   = 0;
        stall_beat    = 0;
        stall_sum     = 0;
        stall_pw      = 0;
        stall_rr      = 0;
        stall_dw      = 0;
        stall_dw_port = 0;
      end
      if (dw_valid && dw_ready) begin
        dw_running = dw_index;
        dw_take    = cycle;
      end
      if ((dw_running == timed_busy) && sum_valid && sum_ready) begin
        busy_sums++;
      end
      if (dw_done) begin
        if (dw_running == timed_alone) begin
          cycles_alone = int'(cycle - dw_take);
        end else if (dw_running == timed_busy) begin
          cycles_busy = int'(cycle - dw_take);
        end
        dw_running = -1;
        dws_done++;
      end
      if (param_done) begin
        params_done++;
      end
      if (post_done) begin
        posts_done++;
      end

      if (!param_valid || param_ready) begin
        if ((next_param < param_jobs.size()) && (posts_done >= param_jobs[next_param].post_gate)
            && (dws_done >= param_jobs[next_param].dw_gate)
            && ($urandom_range(
            99
          ) >= stall_param)) begin
          param_valid <= 1'b1;
          param.pbuf  <= param_jobs[next_param].pbuf;
          param.ctx   <= 4'($urandom);
          next_param++;
        end else begin
          param_valid <= 1'b0;
        end
      end

      if (!prm_valid || prm_ready) begin
        if ((next_beat < beats.size()) && ($urandom_range(99) >= stall_beat)) begin
          prm_valid <= 1'b1;
          prm.data  <= beats[next_beat];
          prm.last  <= ((next_beat % BlockBeats) == BlockBeats - 1);
          prm.err   <= 1'b0;
          prm.ctx   <= 4'($urandom);
          next_beat++;
        end else begin
          prm_valid <= 1'b0;
        end
      end

      if (!post_valid || post_ready) begin
        if ((next_post < posts.size()) && (params_done > posts[next_post].param_job)
            && (dws_done >= posts[next_post].dw_gate)
            && ($urandom_range(
            99
          ) >= stall_post)) begin
          post_valid <= 1'b1;
          post       <= posts[next_post].cmd;
          next_post++;
        end else begin
          post_valid <= 1'b0;
        end
      end

      if (!sum_valid || sum_ready) begin
        if ((next_sum < sums.size()) && ($urandom_range(99) >= stall_sum)) begin
          sum_valid <= 1'b1;
          sum       <= sums[next_sum];
          next_sum++;
        end else begin
          sum_valid <= 1'b0;
        end
      end

      // Scratchpad reads return in order after a random latency
      if (rr_valid && rr_ready) begin
        rr_pending.push_back(rr_addr);
        rr_due.push_back(cycle + longint'($urandom_range(12, 1)));
      end
      rr_rsp_valid <= 1'b0;
      if ((rr_due.size() != 0) && (rr_due[0] <= cycle)) begin
        void'(rr_due.pop_front());
        rr_rsp_valid <= 1'b1;
        rr_rsp_data  <= read_word(int'(rr_pending.pop_front()));
      end

      if (!dw_valid || dw_ready) begin
        if ((next_dw < dws.size()) && (params_done > dw_job[next_dw])
            && (posts_done >= dw_post_gate[next_dw]) && (dws_done >= dw_dw_gate[next_dw])
            && ($urandom_range(
            99
          ) >= stall_dw)) begin
          dw_valid <= 1'b1;
          dw       <= dws[next_dw];
          dw_index <= next_dw;
          next_dw++;
        end else begin
          dw_valid <= 1'b0;
        end
      end

      // Depthwise reads return in order, writes are checked by the checker
      if (dw_req_valid && dw_req_ready) begin
        dw_pending.push_back(dw_req_addr);
        dw_due.push_back(cycle + (rate_phase ? 1 : longint'($urandom_range(10, 1))));
      end
      dw_rsp_valid <= 1'b0;
      if ((dw_due.size() != 0) && (dw_due[0] <= cycle)) begin
        void'(dw_due.pop_front());
        dw_rsp_valid <= 1'b1;
        dw_rsp_data  <= read_word(int'(dw_pending.pop_front()));
      end
      dw_req_ready <= ($urandom_range(99) >= stall_dw_port);
      dw_wr_ready  <= ($urandom_range(99) >= stall_dw_port);
      rr_ready     <= ($urandom_range(99) >= stall_rr);
      pw_ready     <= ($urandom_range(99) >= stall_pw);
    end
  end

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  int mismatches_reported;
  int check_key;
  int result_passed;
  int result_failed;

  // Scratchpad image of the post writes, and the posts whose done pulse was seen
  logic [7:0] written_byte[int];
  int         posts_checked;
  int         early_reported;

  // Every output byte of a post must be in the scratchpad at its done pulse,
  // because the sequencer counts the post's output as landed from then on
  function automatic void check_done(post_item_t item);
    int stale;
    stale = 0;
    for (int i = item.check_first; i < item.check_first + item.check_count; i++) begin
      if (!written_byte.exists(check_addr[i]) || (written_byte[check_addr[i]] !== check_value[i])) begin
        stale++;
      end
    end
    if (stale != 0) begin
      result_failed++;
      if (early_reported++ < 5) begin
        $display("[A=%0d] post %0d (t0 %0d count %0d cout %0d) done with %0d of %0d output bytes unwritten",
                 Dim, posts_checked, item.cmd.t0, item.cmd.count, item.cmd.cout, stale,
                 item.check_count);
      end
    end else if (item.check_count != 0) begin
      result_passed++;
    end
  endfunction

  function automatic void check_write(int addr, vec_t data, string source);
    vec_t       want;
    case_word_t cases;
    if (!expect_word.exists(addr) || (expect_word[addr].size() == 0)) begin
      result_failed++;
      $display("[A=%0d] %s write to unexpected word %0d", Dim, source, addr);
      return;
    end
    want  = expect_word[addr].pop_front();
    cases = expect_case[addr].pop_front();
    if (data !== want) begin
      result_failed++;
      if (mismatches_reported++ < 5) begin
        $display("[A=%0d] %s word %0d: got %h expected %h", Dim, source, addr, data, want);
      end
    end else begin
      result_passed++;
      for (int l = 0; l < Dim; l++) begin
        count_cases(1'b0, cases[CaseBits*l+:CaseBits]);
      end
    end
  endfunction

  int missing_failed;

  assign passed_o = result_passed;
  assign failed_o = result_failed + missing_failed;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_passed       = 0;
      result_failed       = 0;
      mismatches_reported = 0;
      posts_checked       = 0;
      early_reported      = 0;
      written_byte.delete();
      rail_seen           = '{default: 0};
      // A reset starts the commands again, so every write and logit is due again
      if (built) begin
        expect_word = expect_start;
        expect_case = case_start;
        logit_seen.delete();
      end
    end else begin
      if (post_done) begin
        check_done(posts[posts_checked]);
        posts_checked++;
      end
      if (pw_valid && pw_ready) begin
        check_write(int'(pw_addr), pw_data, "post");
        for (int b = 0; b < Dim; b++) begin
          written_byte[int'(pw_addr)*Dim+b] = pw_data[8*b+:8];
        end
      end
      if (dw_wr_valid && dw_wr_ready) begin
        check_write(int'(dw_wr_addr), dw_wr_wdata, "depthwise");
      end
      if (logit_valid) begin
        check_key = (int'({logit_lane, logit_bank}) << 10) + int'(logit_frame);
        if (!expect_logit.exists(check_key) || logit_seen.exists(check_key)) begin
          result_failed++;
          $display("[A=%0d] unexpected logit write lane %0d bank %0d frame %0d", Dim, logit_lane,
                   logit_bank, logit_frame);
        end else if (logit_data !== expect_logit[check_key]) begin
          result_failed++;
          if (mismatches_reported++ < 5) begin
            $display("[A=%0d] logits frame %0d: got %h expected %h", Dim, logit_frame, logit_data,
                     expect_logit[check_key]);
          end
        end else begin
          result_passed++;
          for (int c = 0; c < NumClasses; c++) begin
            count_cases(1'b1, logit_case[check_key][CaseBits*c+:CaseBits]);
          end
        end
        logit_seen[check_key] = 1'b1;
      end
    end
  end

  // Done once every command has completed and the unit reports idle
  int missing;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      missing_failed = 0;
    end else if (built && !done_o && (posts_done == posts.size()) && (dws_done == dws.size())
                 && idle) begin
      missing = 0;
      done_o <= 1'b1;
      foreach (expect_word[addr]) begin
        missing += expect_word[addr].size();
      end
      foreach (expect_logit[key]) begin
        if (!logit_seen.exists(key)) begin
          missing++;
        end
      end
      if (missing != 0) begin
        $display("[A=%0d] %0d expected words or logit frames never written", Dim, missing);
        missing_failed = missing;
      end

      // Depthwise rate with post-processing busy must match the rate alone
      $display(
        "TARGET A=%0d depthwise k=15, %0d steps: %0d cycles alone, %0d with %0d sums taken by post-processing (target at most %0d)",
        Dim, TimedSteps, cycles_alone, cycles_busy, busy_sums, cycles_alone);
      if ((cycles_alone == 0) || (cycles_busy > cycles_alone)) begin
        $display("[A=%0d] depthwise rate dropped while post-processing was busy", Dim);
        missing_failed++;
      end
      if (busy_sums < cycles_busy * 3 / 4) begin
        $display("[A=%0d] post-processing was not kept busy during the timed command", Dim);
        missing_failed++;
      end

      // Every rail and zero-shift case of the rail layers, each checked against the reference
      $display(
        "[A=%0d] rail cases checked: INT8 high %0d of %0d, low %0d of %0d, zero shift %0d of %0d, saturating %0d of %0d; INT16 high %0d of %0d, low %0d of %0d, zero shift %0d of %0d, saturating %0d of %0d",
        Dim, rail_seen[0][CaseHigh], rail_planned[0][CaseHigh], rail_seen[0][CaseLow],
        rail_planned[0][CaseLow], rail_seen[0][CaseZeroShift], rail_planned[0][CaseZeroShift],
        rail_seen[0][CaseZeroShiftSat], rail_planned[0][CaseZeroShiftSat], rail_seen[1][CaseHigh],
        rail_planned[1][CaseHigh], rail_seen[1][CaseLow], rail_planned[1][CaseLow],
        rail_seen[1][CaseZeroShift], rail_planned[1][CaseZeroShift], rail_seen[1][CaseZeroShiftSat],
        rail_planned[1][CaseZeroShiftSat]);
      for (int wide = 0; wide < 2; wide++) begin
        for (int bit_index = 0; bit_index < CaseBits; bit_index++) begin
          if ((rail_planned[wide][bit_index] == 0)
              || (rail_seen[wide][bit_index] != rail_planned[wide][bit_index])) begin
            $display("[A=%0d] rail case %0d of the %0d-bit output reached %0d of %0d times", Dim,
                     bit_index, (wide != 0) ? 16 : 8, rail_seen[wide][bit_index],
                     rail_planned[wide][bit_index]);
            missing_failed++;
          end
        end
      end
      $display(
        "[A=%0d] %0d layers, %0d posts, %0d depthwise, %0d sums, %0d words (%0d depthwise), %0d logit frames in %0d cycles",
        Dim, NumLayers, posts.size(), dws.size(), sums.size(), expect_count, dw_words,
        expect_logit.size(), cycle);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
