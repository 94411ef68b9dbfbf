// =============================================================================
// tb_cgn_seq.sv
// Layer sequencer unit testbench
// =============================================================================

module tb_cgn_seq;

  import cgn_pkg::*;

`ifdef TB_PNR_CFG
  localparam cgn_cfg_t Cfg = CgnPnrCfg;
`else
  localparam cgn_cfg_t Cfg = CgnDefaultCfg;
`endif
  localparam int unsigned A = Cfg.ArrayDim;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumChunks = 1500;
  localparam int unsigned Watchdog = 20000;

  // Program regions end at or below the staging area
  localparam int ProgramBytes = int'(Cfg.SpadBytes) - int'(Int8AreaBytes)
      - int'(Cfg.RawAreas) * int'(RawAreaBytes);

  // DWPW chains keep a map of 16 channels within half the program area
  localparam int ChainSamples = (ProgramBytes / 32 < 3000) ? ProgramBytes / 32 : 3000;

  // ---------------------------------------------------------------------------
  // Reference records
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int              beats;
    int              ctx;
  } exp_dma_t;

  typedef struct {
    int base;
    int start;
    int step;
    int count;
    int limit;
    int width;
    bit first;
    int layer;
    int lidx;
    int chunk;
    int dw_need;
    bit conv;
    bit chained;
    int row_lo;
    int row_hi;
  } exp_win_t;

  typedef struct {
    int in_base;
    int out_base;
    int channels;
    int kernel;
    int dilation;
    int pad;
    int t_len;
    int t0;
    int count;
    int group;
    int layer;
    int lidx;
    int chunk;
    int ctx;
    int blk;
  } exp_dw_t;

  typedef struct {
    int count;
    bit first;
    bit last;
    int perf;
    int chunk;
    int ctx;
    int layer;
    int blk;
    bit blk_first;
  } exp_pass_t;

  typedef struct {
    int       count;
    int       t0;
    int       group;
    int       out_base;
    int       res_base;
    int       cout;
    cgn_act_e act;
    bit       residual;
    bit       final_layer;
    bit       layer_end;
    bit       first;
    int       blk;
    int       layer;
    int       chunk;
    int       ctx;
  } exp_post_t;

  typedef struct {
    longint unsigned addr;
    int              layer;
    int              chunk;
    int              ctx;
  } exp_prm_t;

  // Chunks between acceptance and lane start, oldest first
  typedef struct {
    int       number;
    cgn_ctx_t rec;
    int       frames;
    int       first_layer;
    int       last_layer;
    int       first_dwpw;
    longint   accepted;
    bit       consumed;
  } chunk_t;

  typedef struct {
    int kernel;
    int stride;
    int dilation;
    int pad;
    int cin;
    int cout;
  } shape_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;

  logic                             in_valid;
  cgn_ctx_t                         in_chunk;
  logic                             in_ready;
  logic                             in_consumed;
  cgn_slot_info_t                   slot_info        [NumSlots];
  logic                             prog_req_valid;
  slot_id_t                         prog_req_slot;
  logic            [LayerWidth-1:0] prog_req_layer;
  logic                             prog_rsp_valid;
  cgn_layer_t                       prog_rsp;
  logic                             wgt_req_valid;
  cgn_dma_req_t                     wgt_req;
  logic                             wgt_req_ready;
  logic                             prm_req_valid;
  cgn_dma_req_t                     prm_req;
  logic                             prm_req_ready;
  logic                             win_cmd_valid;
  cgn_win_cmd_t                     win_cmd;
  logic                             win_cmd_ready;
  logic                             spad_wr_empty;
  logic                             pass_valid;
  cgn_pass_cmd_t                    pass;
  logic                             pass_ready;
  logic                             mxu_idle;
  logic                             mxu_busy;
  logic                             post_valid;
  cgn_post_cmd_t                    post;
  logic                             post_ready;
  logic                             post_done;
  logic                             param_valid;
  cgn_param_cmd_t                   param;
  logic                             param_ready;
  logic                             param_done;
  logic                             dw_valid;
  cgn_dw_cmd_t                      dw;
  logic                             dw_ready;
  logic                             dw_done;
  logic                             vpu_idle;
  logic                             lane_req_valid;
  ctx_id_t                          lane_req_ctx;
  logic                             lane_req_ready;
  cgn_lane_gnt_t                    lane_gnt;
  logic            [  NumLanes-1:0] lane_start_valid;
  cgn_lane_start_t                  lane_start;
  logic            [  NumLanes-1:0] lane_start_ready;
  logic            [           1:0] perf_class;
  logic                             perf_dw_wait;
  logic                             seq_idle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cgn_seq #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .in_valid_i        (in_valid),
    .in_chunk_i        (in_chunk),
    .in_ready_o        (in_ready),
    .in_consumed_o     (in_consumed),
    .slot_info_i       (slot_info),
    .prog_req_valid_o  (prog_req_valid),
    .prog_req_slot_o   (prog_req_slot),
    .prog_req_layer_o  (prog_req_layer),
    .prog_rsp_valid_i  (prog_rsp_valid),
    .prog_rsp_i        (prog_rsp),
    .wgt_req_valid_o   (wgt_req_valid),
    .wgt_req_o         (wgt_req),
    .wgt_req_ready_i   (wgt_req_ready),
    .prm_req_valid_o   (prm_req_valid),
    .prm_req_o         (prm_req),
    .prm_req_ready_i   (prm_req_ready),
    .win_cmd_valid_o   (win_cmd_valid),
    .win_cmd_o         (win_cmd),
    .win_cmd_ready_i   (win_cmd_ready),
    .spad_wr_empty_i   (spad_wr_empty),
    .pass_valid_o      (pass_valid),
    .pass_o            (pass),
    .pass_ready_i      (pass_ready),
    .mxu_idle_i        (mxu_idle),
    .mxu_busy_i        (mxu_busy),
    .post_valid_o      (post_valid),
    .post_o            (post),
    .post_ready_i      (post_ready),
    .post_done_i       (post_done),
    .param_valid_o     (param_valid),
    .param_o           (param),
    .param_ready_i     (param_ready),
    .param_done_i      (param_done),
    .dw_valid_o        (dw_valid),
    .dw_o              (dw),
    .dw_ready_i        (dw_ready),
    .dw_done_i         (dw_done),
    .vpu_idle_i        (vpu_idle),
    .lane_req_valid_o  (lane_req_valid),
    .lane_req_ctx_o    (lane_req_ctx),
    .lane_req_ready_i  (lane_req_ready),
    .lane_gnt_i        (lane_gnt),
    .lane_start_valid_o(lane_start_valid),
    .lane_start_o      (lane_start),
    .lane_start_ready_i(lane_start_ready),
    .perf_class_o      (perf_class),
    .perf_dw_wait_o    (perf_dw_wait),
    .idle_o            (seq_idle)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  cgn_layer_t programs             [NumSlots] [32];
  exp_dma_t   exp_tile             [       $];
  exp_win_t   exp_win              [       $];
  exp_pass_t  exp_pass             [       $];
  exp_post_t  exp_post             [       $];
  exp_prm_t   exp_prm              [       $];
  exp_dw_t    exp_dw               [       $];
  chunk_t     inflight             [       $];
  longint     accepted_at          [int];
  bit         consumed_flag        [int];
  int         layer_base;

  int         errors;
  int         chunk_errors;
  int         chunks_passed;
  int         chunks_failed;
  int         resets_done;
  longint     cycle;
  longint     last_progress;

  int         ready_pct_wgt;
  int         ready_pct_prm;
  int         ready_pct_win;
  int         ready_pct_pass;
  int         ready_pct_post;
  int         ready_pct_param;
  int         ready_pct_lane;
  int         ready_pct_dw;
  int         ready_pct_empty;

  int         layers_done;
  int         params_done;
  int         prm_reqs_seen;
  int         param_cmds_seen;
  longint     last_post_done_cycle;
  bit         gnt_seen;
  int         gnt_lane;
  bit         gnt_bank;

  longint     post_due             [       $];
  bit         post_end             [       $];
  int         post_key             [       $];
  longint     post_done_at         [int];
  int         blk_posts_done       [int];
  int         lay_t_in             [int];
  int         lay_blen             [int];
  int         lay_nog              [int];
  int         lay_rb               [int];
  int         lay_halo             [int];
  longint     last_empty_cycle;
  longint     hold_empty_until;
  int         chunks_overlapped;
  longint     dws_aliased;
  int         dwpw_narrow;
  int         dwpw_partial;

  // Timed measurements
  int         last_pass_chunk;
  longint     last_pass_at;
  longint     last_pass_end;
  longint     first_pass_at        [int];
  longint     last_pass_of         [int];
  longint     first_prm_at         [int];
  longint     last_blk_start       [int];
  longint     layer_start_at       [int];
  longint     layer_idle           [int];
  longint     layer_end_at         [int];
  longint     dw_first_at          [int];
  int         lay_nblk             [int];
  int         chunk_first_dwpw     [int];
  bit         lay_dwpw             [int];
  int         lay_chunk            [int];
  longint     chunk_gap_max;
  longint     pw_wait_late;

  typedef struct {
    int layer;
    int blk;
    int base;
    int size;
  } reader_t;
  reader_t half_readers[$];

  // Scratchpad use of earlier layers that a depthwise write must not overtake:
  // convolution input rows of a block, residual reads and output writes of a post
  typedef struct {
    int layer;
    int blk;
    int group;
    int base;
    int size;
  } access_t;
  access_t layer_access [$];

  // Output rows written by each post, against which depthwise reads are checked
  access_t out_writes   [$];
  longint  dw_raw_hits;
  longint  dw_due       [$];
  int      dws_done;
  longint  dw_done_cycle[int];
  longint  param_due    [$];
  int      wr_busy;

  function automatic void fail(string msg);
    errors++;
    chunk_errors++;
    if (errors <= 20) begin
      $display("[%0t] ERROR %s", $time, msg);
    end
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic int ceil_div(int n, int d);
    return (n + d - 1) / d;
  endfunction

  function automatic int row_bytes(int c);
    return (c >= A) ? ceil_div(c, A) * A : c;
  endfunction

  // The depthwise region has whole words per step for every channel count
  function automatic int dw_row_bytes(int c);
    return ceil_div(c, A) * A;
  endfunction

  function automatic int dw_steps(int t);
    return (t > int'(Cfg.AccDepth)) ? 2 * int'(Cfg.AccDepth) : t;
  endfunction

  // A region that would pass the staging area is moved down to end there
  function automatic int place(int base, int bytes);
    int top;
    top = (ProgramBytes - bytes) / A * A;
    return (base > top) ? top : base;
  endfunction

  // ---------------------------------------------------------------------------
  // Region bounds
  // ---------------------------------------------------------------------------
  // Regions are sized for the chunk's own lengths, as the sequencer addresses
  // them, and every one must end at or below the staging area.
  int regions_checked;
  int region_top;

  function automatic void check_region(string name, int layer, int base, int bytes);
    regions_checked++;
    if (base + bytes > region_top) region_top = base + bytes;
    if (base < 0 || base + bytes > ProgramBytes) begin
      fail($sformatf("layer %0d %s region %0h to %0h leaves the program area below %0h", layer,
                     name, base, base + bytes, ProgramBytes));
    end
  endfunction

  function automatic void check_regions(int slot, int layers, int samples);
    int t_in;
    t_in = samples;
    for (int l = 0; l < layers; l++) begin
      cgn_layer_t r;
      int t_out, cin, cout;
      r     = programs[slot][l];
      t_out = ceil_div(t_in, int'(r.stride));
      cin   = int'(r.cin);
      cout  = int'(r.cout);
      if (l > 0) check_region("input", l, int'(r.in_base), t_in * row_bytes(cin));
      if (l < layers - 1) begin
        check_region("output", l, int'(r.out_base), t_out * row_bytes(cout));
        if (r.residual) check_region("residual", l, int'(r.res_base), t_out * row_bytes(cout));
      end
      if (r.op == OpDwpw) begin
        check_region("depthwise", l, int'(r.dw_base), dw_steps(t_in) * dw_row_bytes(cin));
      end
      t_in = t_out;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference loop nest
  // ---------------------------------------------------------------------------
  // Layers are numbered across chunks from the last reset, as the sequencer
  // hands out parameter buffers in that order.
  function automatic void build_expect(cgn_ctx_t c, int number);
    int              t_in;
    longint unsigned wa;
    int              layers;
    int              dw_total;
    chunk_t          ch;

    dw_total = 0;
    for (int i = half_readers.size() - 1; i >= 0; i--) begin
      if (half_readers[i].layer < layers_done) half_readers.delete(i);
    end
    for (int i = layer_access.size() - 1; i >= 0; i--) begin
      if (layer_access[i].layer < layers_done) layer_access.delete(i);
    end
    for (int i = out_writes.size() - 1; i >= 0; i--) begin
      if (out_writes[i].layer < layers_done - 1) out_writes.delete(i);
    end
    ch.first_dwpw = -1;

    t_in          = int'(c.samples);
    wa            = longint'(slot_info[c.slot].weight_addr);
    layers        = int'(slot_info[c.slot].layers);
    for (int l = 0; l < layers; l++) begin
      cgn_layer_t r;
      int s, k, d, pad, cin, cout, t_out, nb, blen, n_og, n_rg, n_cg, p, rb, base, gl;
      r  = programs[c.slot][l];
      gl = layer_base + l;
      if (r.op == OpDwpw && ch.first_dwpw < 0) ch.first_dwpw = gl;
      if (r.op == OpDwpw && int'(r.cin) < A) dwpw_narrow++;
      if (r.op == OpDwpw && int'(r.cin) > A && int'(r.cin) % A != 0) dwpw_partial++;
      s     = int'(r.stride);
      k     = int'(r.kernel);
      d     = int'(r.dilation);
      pad   = int'(r.pad);
      cin   = int'(r.cin);
      cout  = int'(r.cout);
      t_out = ceil_div(t_in, s);
      nb    = ceil_div(t_out, int'(Cfg.AccDepth));
      blen  = ceil_div(t_out, nb);
      n_og  = ceil_div(cout, A);
      n_cg  = ceil_div(cin, A);
      p     = (cin < A) ? A / cin : 0;
      rb    = (r.op == OpDwpw) ? dw_row_bytes(cin) : row_bytes(cin);
      if (cin >= A) begin
        n_rg = k * n_cg;
      end else if (d == 1) begin
        n_rg = ceil_div(k, p);
      end else begin
        n_rg = k;
      end
      base = (l == 0) ? int'(Cfg.SpadBytes) - 6144 : int'(r.in_base);
      exp_prm.push_back('{addr: wa + longint'(r.param_off), layer: gl, chunk: number,
                        ctx: int'(c.ctx)});
      lay_t_in[gl] = t_in;
      lay_blen[gl] = blen;
      lay_nog[gl] = n_og;
      lay_nblk[gl] = nb;
      lay_rb[gl] = rb;
      lay_halo[gl] = ((int'(r.dw_kernel) - 1) * int'(r.dw_dilation) > int'(r.dw_pad))
                  ? (int'(r.dw_kernel) - 1) * int'(r.dw_dilation) - int'(r.dw_pad) : 0;
      for (int b = 0; b < nb; b++) begin
        int t0, cnt, half;
        t0   = b * blen;
        cnt  = (t_out - t0 < blen) ? t_out - t0 : blen;
        half = int'(r.dw_base) + (b % 2) * int'(Cfg.AccDepth) * rb;
        if (r.op == OpDwpw) begin
          int groups;
          groups = (cin >= A) ? n_cg : 1;
          for (int g = 0; g < groups; g++) begin
            exp_dw.push_back('{in_base: base, out_base: half, channels: cin,
                             kernel: int'(r.dw_kernel), dilation: int'(r.dw_dilation),
                             pad: int'(r.dw_pad), t_len: t_in, t0: t0, count: cnt, group: g,
                             layer: gl, lidx: l, chunk: number, ctx: int'(c.ctx), blk: b});
          end
          dw_total += groups;
          half_readers.push_back('{layer: gl, blk: b, base: half, size: cnt * rb});
        end else begin
          int lo, hi;
          lo = t0 * s - pad;
          hi = (t0 + cnt - 1) * s + (k - 1) * d - pad;
          lo = (lo < 0) ? 0 : lo;
          hi = (hi > t_in - 1) ? t_in - 1 : hi;
          if (hi >= lo) begin
            layer_access.push_back('{layer: gl, blk: b, group: -1, base: base + lo * rb,
                                   size: (hi - lo + 1) * rb});
          end
        end
        for (int og = 0; og < n_og; og++) begin
          if (r.residual) begin
            layer_access.push_back('{layer: gl, blk: b, group: og,
                                   base: int'(r.res_base) + t0 * row_bytes(cout),
                                   size: cnt * row_bytes(cout)});
          end
          if (l != layers - 1) begin
            layer_access.push_back('{layer: gl, blk: b, group: og,
                                   base: int'(r.out_base) + t0 * row_bytes(cout),
                                   size: cnt * row_bytes(cout)});
            out_writes.push_back('{layer: gl, blk: b, group: og,
                                 base: int'(r.out_base) + t0 * row_bytes(cout),
                                 size: cnt * row_bytes(cout)});
          end
        end
        for (int og = 0; og < n_og; og++) begin
          for (int rg = 0; rg < n_rg; rg++) begin
            exp_win_t w;
            exp_dma_t t;
            t.addr  = wa + longint'(r.tile_off) + longint'((og * n_rg + rg) * A * A);
            t.beats = A * A / 32;
            t.ctx   = int'(c.ctx);
            exp_tile.push_back(t);
            w.base = base;
            w.count = cnt;
            w.first = (b == 0) && (og == 0) && (rg == 0) && (r.op != OpDwpw);
            w.layer = gl;
            w.lidx = l;
            w.chunk = number;
            w.dw_need = (r.op == OpDwpw && og == 0) ? dw_total - n_cg + rg + 1 : 0;
            w.conv = (r.op != OpDwpw) && (l > 0);
            w.chained = (l > 0) && (r.in_base == programs[c.slot][l-1].out_base);
            w.row_lo = (t0 * s - pad < 0) ? 0 : t0 * s - pad;
            w.row_hi  = ((t0 + cnt - 1) * s + (k - 1) * d - pad > t_in - 1) ? t_in - 1
                      : (t0 + cnt - 1) * s + (k - 1) * d - pad;
            if (r.op == OpDwpw) begin
              w.base  = half;
              w.start = (cin >= A) ? rg * A : 0;
              w.step  = rb;
              w.limit = cnt * rb;
              w.width = (cin >= A) ? A : cin;
            end else if (cin >= A) begin
              int j, cg;
              j       = rg / n_cg;
              cg      = rg % n_cg;
              w.start = (t0 * s + j * d - pad) * rb + cg * A;
              w.step  = s * rb;
              w.limit = t_in * rb;
              w.width = A;
            end else if (d == 1) begin
              int last_tap;
              last_tap = ((rg + 1) * p < k) ? (rg + 1) * p : k;
              w.start  = (t0 * s + rg * p - pad) * cin;
              w.step   = s * cin;
              w.limit  = t_in * cin;
              w.width  = (last_tap - rg * p) * cin;
            end else begin
              w.start = (t0 * s + rg * d - pad) * cin;
              w.step  = s * cin;
              w.limit = t_in * cin;
              w.width = cin;
            end
            exp_win.push_back(w);
            exp_pass.push_back('{count: cnt, first: (rg == 0), last: (rg == n_rg - 1),
                               perf: ((s > 1) ? 1 : 0) + ((r.op == OpDwpw || k == 1) ? 2 : 0),
                               chunk: number, ctx: int'(c.ctx), layer: gl, blk: b,
                               blk_first: (og == 0) && (rg == 0)});
            if (rg == n_rg - 1) begin
              exp_post_t q;
              q.count       = cnt;
              q.t0          = t0;
              q.group       = og;
              q.out_base    = int'(r.out_base);
              q.res_base    = int'(r.res_base);
              q.cout        = cout;
              q.act         = r.act;
              q.residual    = r.residual;
              q.final_layer = (l == layers - 1);
              q.layer_end   = (b == nb - 1) && (og == n_og - 1);
              q.layer       = gl;
              q.chunk       = number;
              q.ctx         = int'(c.ctx);
              q.blk         = b;
              q.first       = (b == 0) && (og == 0);
              exp_post.push_back(q);
            end
          end
        end
      end
      t_in = t_out;
    end
    ch.number      = number;
    ch.rec         = c;
    ch.frames      = t_in;
    ch.first_layer = layer_base;
    ch.last_layer  = layer_base + layers - 1;
    ch.accepted    = cycle;
    ch.consumed    = 1'b0;
    if (inflight.size() > 0) chunks_overlapped++;
    inflight.push_back(ch);
    accepted_at[number]   = cycle;
    consumed_flag[number] = 1'b0;
    layer_base += layers;
  endfunction

  // ---------------------------------------------------------------------------
  // Depthwise dependence checks
  // ---------------------------------------------------------------------------
  // The input of group g of block b is output group g of the previous layer up
  // to the step its halo reaches. Every post that wrote it must be done and the
  // write buffer seen empty after it, before the command.
  function automatic void check_dw_input(exp_dw_t e);
    int prev, t, blen, last_step, reach, last_blk;
    if (e.lidx == 0) begin
      if (last_empty_cycle <= accepted_at[e.chunk]) begin
        fail("depthwise of layer 0 before the chunk input landed");
      end
      return;
    end
    prev      = e.layer - 1;
    t         = lay_t_in[e.layer];
    blen      = lay_blen[e.layer];
    last_step = (((e.blk + 1) * blen < t) ? (e.blk + 1) * blen : t) - 1;
    reach     = (last_step + lay_halo[e.layer] < t) ? last_step + lay_halo[e.layer] : t - 1;
    last_blk  = reach / blen;
    for (int b = 0; b <= last_blk; b++) begin
      int key;
      key = prev * 100000 + b * 100 + e.group;
      if (!post_done_at.exists(key) || post_done_at[key] >= last_empty_cycle) begin
        fail($sformatf(
             "depthwise layer %0d block %0d group %0d read block %0d before it landed",
             e.layer,
             e.blk,
             e.group,
             b
             ));
      end
    end
  endfunction

  // The rows a command reads, wherever its input lies, against the output
  // rows of the layer before. Rows of another channel group are skipped, so
  // the check is exact when the two maps are offset by whole rows.
  function automatic void check_dw_read(exp_dw_t e);
    int rb, lo, hi, lo_byte, hi_byte;
    if (e.lidx == 0) return;
    rb      = row_bytes(e.channels);
    lo      = (e.t0 - e.pad < 0) ? 0 : e.t0 - e.pad;
    hi      = e.t0 + e.count - 1 + (e.kernel - 1) * e.dilation - e.pad;
    hi      = (hi > e.t_len - 1) ? e.t_len - 1 : hi;
    lo_byte = e.in_base + lo * rb;
    hi_byte = e.in_base + (hi + 1) * rb;
    foreach (out_writes[i]) begin
      access_t w;
      int key;
      bit same_columns;
      w = out_writes[i];
      if (w.layer != e.layer - 1 || !(w.base < hi_byte && lo_byte < w.base + w.size)) continue;
      same_columns = (lay_nog[w.layer] == 1)
          || (((e.in_base - w.base) % rb) == 0 && w.group == e.group);
      if (!same_columns) continue;
      key = w.layer * 100000 + w.blk * 100 + w.group;
      if (!post_done_at.exists(key) || post_done_at[key] >= last_empty_cycle) begin
        cgn_layer_t prev, cur;
        prev = programs[e.chunk % NumSlots][e.lidx-1];
        cur  = programs[e.chunk % NumSlots][e.lidx];
        dw_raw_hits++;
        fail($sformatf(
             "depthwise layer %0d block %0d group %0d read bytes %0d to %0d before block %0d of layer %0d landed there",
             e.layer, e.blk, e.group, lo_byte, hi_byte, w.blk, w.layer));
        if (dw_raw_hits <= 8) begin
          $display("  layer before: cout %0d out_base %0d, this layer: cin %0d in_base %0d dw_base %0d dw k %0d d %0d pad %0d, %0d steps in %0d-step blocks",
                   prev.cout, prev.out_base, cur.cin, cur.in_base, cur.dw_base, cur.dw_kernel,
                   cur.dw_dilation, cur.dw_pad, e.t_len, lay_blen[e.layer]);
        end
      end
    end
  endfunction

  // Every earlier pointwise block that read bytes this command writes must be done
  function automatic void check_dw_half(exp_dw_t e);
    bit aliased;
    int lo, hi;
    lo = e.out_base;
    hi = e.out_base + e.count * lay_rb[e.layer];
    aliased = 1'b0;
    foreach (half_readers[i]) begin
      reader_t r;
      r = half_readers[i];
      if (r.base < hi && lo < r.base + r.size
          && (r.layer < e.layer || (r.layer == e.layer && r.blk < e.blk))) begin
        int done;
        if (r.layer < e.layer && (r.base != lo || lay_rb[r.layer] != lay_rb[e.layer]))
          aliased = 1'b1;
        done = blk_posts_done.exists(r.layer * 1000 + r.blk) ? blk_posts_done[r.layer*1000+r.blk] :
            0;
        if (done < lay_nog[r.layer]) begin
          fail($sformatf(
               "depthwise layer %0d block %0d overwrote the half of layer %0d block %0d",
               e.layer,
               e.blk,
               r.layer,
               r.blk
               ));
        end
      end
    end
    foreach (layer_access[i]) begin
      access_t a;
      bit      pending;
      a = layer_access[i];
      if (a.layer < e.layer && a.base < hi && lo < a.base + a.size) begin
        aliased = 1'b1;
        if (a.group < 0) begin
          pending = !blk_posts_done.exists(a.layer * 1000 + a.blk) ||
              blk_posts_done[a.layer*1000+a.blk] < lay_nog[a.layer];
        end else begin
          pending = !post_done_at.exists(a.layer * 100000 + a.blk * 100 + a.group);
        end
        if (pending) begin
          fail($sformatf(
               "depthwise layer %0d block %0d wrote over scratchpad still in use by layer %0d block %0d",
               e.layer,
               e.blk,
               a.layer,
               a.blk
               ));
        end
      end
    end
    if (aliased) dws_aliased++;
  endfunction

  always @(posedge clk) begin
    if (spad_wr_empty) begin
      last_empty_cycle <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Random programs
  // ---------------------------------------------------------------------------
  function automatic int pick_chans();
    int sel;
    sel = urange(0, 9);
    if (sel < 3) return urange(1, A - 1);
    if (sel < 5) return A * urange(1, 4);
    if (sel < 6) return urange(A - 2, A + 2);
    return urange(1, 256);
  endfunction

  function automatic int pick_samples();
    int sel;
    sel = urange(0, 9);
    if (sel == 0) return urange(1, 8);
    if (sel == 1) return 5120;
    if (sel == 2) return int'(Cfg.AccDepth) * urange(1, 3) + urange(-1, 1);
    if (sel < 6) return urange(1, 1200);
    return urange(1, 5120);
  endfunction

  // A map of c channels fits, and so does the depthwise region of a DWPW
  // layer that reads it
  function automatic bit map_fits(int t, int c);
    return t * row_bytes(c) <= ProgramBytes && dw_steps(t) * dw_row_bytes(c) <= ProgramBytes;
  endfunction

  function automatic void make_program(int slot, int layers, int samples);
    int dw_region;
    int t, cin;
    dw_region = A * urange(0, 100);
    t         = samples;
    cin       = 1;
    for (int l = 0; l < layers; l++) begin
      cgn_layer_t r;
      int k, s, d, cout, t_out, max_pad;
      r     = '0;
      k     = (urange(0, 4) == 0) ? 1 : urange(1, 15);
      s     = (urange(0, 2) == 0) ? 1 : urange(1, 6);
      d     = (urange(0, 2) == 0) ? 1 : urange(1, 8);
      t_out = ceil_div(t, s);
      if (l == layers - 1) begin
        cout = 5;
      end else begin
        cout = pick_chans();
        while (!map_fits(t_out, cout)) cout = urange(1, A);
      end
      if (urange(0, 2) == 0) begin
        int dk, dd;
        dk            = urange(1, 15);
        dd            = (urange(0, 1) == 0) ? 1 : urange(1, 8);
        k             = 1;
        s             = 1;
        d             = 1;
        t_out         = t;
        r.op          = OpDwpw;
        r.dw_kernel   = 4'(dk);
        r.dw_dilation = 4'(dd);
        r.dw_pad      = 8'(urange(0, (dk - 1) * dd));
        r.dw_base     = 20'(place((urange(0, 1) == 0) ? dw_region : A * urange(0, 100),
                                  dw_steps(t) * dw_row_bytes(cin)));
        if (l != layers - 1 && urange(0, 1) == 0) begin
          cout = cin;
        end
        if (l != layers - 1) begin
          while (!map_fits(t_out, cout)) cout = urange(1, A);
        end
      end else begin
        r.op = OpConv;
      end
      max_pad           = (k - 1) * d;
      r.act             = cgn_act_e'(urange(0, 2));
      r.residual        = (cout >= A) && (urange(0, 1) == 1);
      r.kernel          = 4'(k);
      r.stride          = 3'(s);
      r.dilation        = 4'(d);
      r.pad             = 8'((urange(0, 3) == 0) ? max_pad : urange(0, max_pad));
      r.cin             = 9'(cin);
      r.cout            = 9'(cout);
      r.in_base         = 20'(place(A * urange(0, 100), t * row_bytes(cin)));
      r.out_base        = 20'(place(A * urange(0, 100), t_out * row_bytes(cout)));
      r.res_base        = 20'(place(A * urange(0, 100), t_out * row_bytes(cout)));
      r.param_off       = 32'(32 * urange(0, 100000));
      r.tile_off        = 32'(32 * urange(0, 100000));
      programs[slot][l] = r;
      t                 = t_out;
      cin               = cout;
    end
  endfunction

  function automatic int program_frames(int slot, int layers, int samples);
    int t;
    t = samples;
    for (int l = 0; l < layers; l++) begin
      t = ceil_div(t, int'(programs[slot][l].stride));
    end
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Program memory model
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_rsp_valid <= 1'b0;
      prog_rsp       <= '0;
    end else begin
      prog_rsp_valid <= prog_req_valid;
      prog_rsp       <= programs[prog_req_slot][prog_req_layer];
    end
  end

  // ---------------------------------------------------------------------------
  // Random readies and responses
  // ---------------------------------------------------------------------------
  // The array takes a pass only once its tile and window were accepted, and the post unit
  // takes a post only once its last pass is in the array.
  logic   pass_coin;
  logic   post_coin;
  longint wins_accepted;
  longint passes_accepted;
  longint lasts_accepted;
  longint posts_accepted;

  longint tiles_accepted;

  // In timed runs the array holds a pass for its step count, a post takes its
  // step count after the pass before it, and the depthwise engine four cycles
  // per step.
  bit     timed;
  longint array_free_at;
  int     ref_samples;

  assign pass_ready = pass_coin && (wins_accepted > passes_accepted) && (tiles_accepted > passes_accepted)
      && (array_passes < ArrayPasses) && (!timed || array_free_at <= cycle);
  assign post_ready = post_coin && (lasts_accepted > posts_accepted);

  always @(posedge clk) begin
    if (!rst_n) begin
      wins_accepted   <= 0;
      tiles_accepted  <= 0;
      passes_accepted <= 0;
      lasts_accepted  <= 0;
      posts_accepted  <= 0;
    end else begin
      if (win_cmd_valid && win_cmd_ready) wins_accepted <= wins_accepted + 1;
      if (wgt_req_valid && wgt_req_ready) tiles_accepted <= tiles_accepted + 1;
      if (pass_valid && pass_ready) begin
        passes_accepted <= passes_accepted + 1;
        if (pass.last) lasts_accepted <= lasts_accepted + 1;
      end
      if (post_valid && post_ready) posts_accepted <= posts_accepted + 1;
    end
  end

  // Totals over the whole run for the summary
  longint total_tiles;
  longint total_wins;
  longint total_passes;
  longint total_posts;
  longint posts_since_reset;
  longint dws_since_reset;
  initial begin
    total_tiles       = 0;
    total_wins        = 0;
    total_passes      = 0;
    total_posts       = 0;
    posts_since_reset = 0;
    dws_since_reset   = 0;
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      posts_since_reset = 0;
      dws_since_reset   = 0;
    end else begin
      if (wgt_req_valid && wgt_req_ready) total_tiles++;
      if (win_cmd_valid && win_cmd_ready) total_wins++;
      if (pass_valid && pass_ready) total_passes++;
      if (post_valid && post_ready) total_posts++;
      if (post_valid && post_ready) posts_since_reset++;
      if (dw_valid && dw_ready) dws_since_reset++;
    end
  end

  function automatic logic coin(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (timed) begin
      if (pass_valid && pass_ready) array_free_at <= cycle + longint'(pass.count);
    end
    wgt_req_ready <= coin(ready_pct_wgt);
    prm_req_ready <= coin(ready_pct_prm);
    win_cmd_ready <= coin(ready_pct_win);
    pass_coin <= coin(ready_pct_pass);
    post_coin <= coin(ready_pct_post);
    param_ready <= coin(ready_pct_param);
    lane_req_ready <= coin(ready_pct_lane);
    lane_start_ready <= NumLanes'($urandom) & {NumLanes{coin(ready_pct_lane)}};
    lane_gnt.lane <= LaneWidth'($urandom);
    lane_gnt.bank <= 1'($urandom);
    vec_coin <= timed || coin(70);
    dw_ready <= coin(ready_pct_dw);
    vpu_idle <= coin(50);
  end

  // Post completions in order, after a random delay, with the write buffer
  // held busy for a few cycles after each one.
  always @(posedge clk) begin
    post_done  <= 1'b0;
    param_done <= 1'b0;
    dw_done    <= 1'b0;
    if (!rst_n) begin
      post_due.delete();
      post_end.delete();
      post_key.delete();
      dw_due.delete();
      param_due.delete();
      wr_busy       <= 0;
      spad_wr_empty <= 1'b1;
    end else begin
      if (wr_busy > 0) begin
        wr_busy <= wr_busy - 1;
      end
      spad_wr_empty <= (wr_busy == 0) && coin(ready_pct_empty) && (cycle >= hold_empty_until);

      if (post_due.size() > 0 && post_due[0] <= cycle) begin
        void'(post_due.pop_front());
        post_done            <= 1'b1;
        last_post_done_cycle <= cycle + 1;
        wr_busy              <= timed ? 1 : urange(0, 4);
        spad_wr_empty        <= 1'b0;
        begin
          int key;
          key                     = post_key.pop_front();
          post_done_at[key]       = cycle + 1;
          blk_posts_done[key/100] = blk_posts_done[key/100] + 1;
        end
        if (post_end.pop_front()) begin
          layers_done <= layers_done + 1;
        end
      end

      if (dw_due.size() > 0 && dw_due[0] <= cycle) begin
        void'(dw_due.pop_front());
        dw_done  <= 1'b1;
        dws_done <= dws_done + 1;
        dw_done_cycle[dws_done+1] = cycle + 1;
        wr_busy       <= timed ? 1 : urange(0, 4);
        spad_wr_empty <= 1'b0;
      end

      if (param_due.size() > 0 && param_due[0] <= cycle) begin
        void'(param_due.pop_front());
        param_done  <= 1'b1;
        params_done <= params_done + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Array model
  // ---------------------------------------------------------------------------
  // The array holds two passes, as cgn_mxu does, and its head pass takes a
  // vector in each busy cycle, every cycle in timed runs. It reads idle once
  // the queue is empty and the last vector has left the array. The model runs
  // in the stream monitor, so a pass joins the queue in the cycle it is taken.
  localparam int ArrayPasses = 2;
  localparam int ArrayDrain = 2 * int'(A) + 1;

  typedef struct {
    int count;
    int perf;
  } array_pass_t;

  array_pass_t array_q          [$];
  int          array_passes;
  int          array_left;
  int          array_drain;
  int          array_last_perf;
  logic        array_head_steps;
  logic        vec_coin;
  longint      array_vectors    [4];
  longint      array_misclassed;
  longint      perf_checks;

  assign mxu_busy = array_head_steps && vec_coin;

  initial begin
    array_passes     = 0;
    array_head_steps = 1'b0;
    array_vectors    = '{0, 0, 0, 0};
    array_misclassed = 0;
  end

  // ---------------------------------------------------------------------------
  // Stream monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // Class of the cycle, then the vector that entered in it
      if (mxu_idle) begin
        if (perf_class != 2'd0) begin
          fail("perf class while the array is idle");
        end
      end else begin
        int expected;
        expected = (array_q.size() > 0) ? array_q[0].perf : array_last_perf;
        perf_checks++;
        if (int'(perf_class) != expected) begin
          fail($sformatf("perf class %0d, expected %0d (%0d passes in the array, %0d steps left)",
                         perf_class, expected, array_q.size(), array_left));
        end
      end
      if (mxu_busy) begin
        array_vectors[array_q[0].perf]++;
        if (int'(perf_class) != array_q[0].perf) array_misclassed++;
        array_drain = ArrayDrain;
        array_left--;
        if (array_left == 0) begin
          array_last_perf = array_q[0].perf;
          void'(array_q.pop_front());
          if (array_q.size() > 0) array_left = array_q[0].count;
        end
      end else if (array_drain > 0) begin
        array_drain--;
      end

      if (wgt_req_valid && wgt_req_ready) begin
        last_progress <= cycle;
        if (exp_tile.size() == 0) begin
          fail("unexpected tile request");
        end else begin
          exp_dma_t e;
          e = exp_tile.pop_front();
          if (longint'(wgt_req.addr) != e.addr || int'(wgt_req.beats) != e.beats
              || int'(wgt_req.ctx) != e.ctx) begin
            fail($sformatf(
                 "tile req addr %0h beats %0d ctx %0d, expected %0h %0d %0d",
                 wgt_req.addr,
                 wgt_req.beats,
                 wgt_req.ctx,
                 e.addr,
                 e.beats,
                 e.ctx
                 ));
          end
        end
      end

      if (win_cmd_valid && win_cmd_ready) begin
        last_progress <= cycle;
        if (exp_win.size() == 0) begin
          fail("unexpected window command");
        end else begin
          exp_win_t e;
          e = exp_win.pop_front();
          if (int'(win_cmd.base) != e.base || int'(win_cmd.start) != e.start
              || int'(win_cmd.step) != e.step || int'(win_cmd.count) != e.count
              || int'(win_cmd.limit) != e.limit || int'(win_cmd.width) != e.width) begin
            fail($sformatf(
                 "win base %0d start %0d step %0d count %0d limit %0d width %0d, expected %0d %0d %0d %0d %0d %0d (layer %0d)",
                 win_cmd.base,
                 win_cmd.start,
                 win_cmd.step,
                 win_cmd.count,
                 win_cmd.limit,
                 win_cmd.width,
                 e.base,
                 e.start,
                 e.step,
                 e.count,
                 e.limit,
                 e.width,
                 e.layer
                 ));
          end
          // A chunk's first layer reads only the chunk input. A later
          // convolution reads the rows of the previous layer's output that its
          // block reaches, all of that layer when it reads another region.
          if (e.first && e.lidx == 0) begin
            if (last_empty_cycle <= accepted_at[e.chunk]) begin
              fail("first window started before the chunk input landed");
            end
          end else if (e.conv && e.chained) begin
            for (
                int b = e.row_lo / lay_blen[e.layer-1]; b <= e.row_hi / lay_blen[e.layer-1]; b++
            ) begin
              for (int og = 0; og < lay_nog[e.layer-1]; og++) begin
                int key;
                key = (e.layer - 1) * 100000 + b * 100 + og;
                if (!post_done_at.exists(key) || post_done_at[key] >= last_empty_cycle) begin
                  fail($sformatf(
                       "layer %0d window read block %0d of the layer before before it landed",
                       e.layer,
                       b
                       ));
                end
              end
            end
          end else if (e.conv && e.first) begin
            if (layers_done < e.layer || last_empty_cycle <= last_post_done_cycle) begin
              fail($sformatf("layer %0d window started before the layer before landed", e.layer));
            end
          end
          if (e.dw_need > 0) begin
            if (dws_done < e.dw_need) begin
              fail($sformatf(
                   "pointwise block started with %0d of %0d depthwise commands done",
                   dws_done,
                   e.dw_need
                   ));
            end
            if (last_empty_cycle <= dw_done_cycle[e.dw_need]) begin
              fail("pointwise block started before the depthwise writes landed");
            end
          end
        end
      end

      if (pass_valid && pass_ready) begin
        last_progress <= cycle;
        if (array_q.size() == 0) array_left = int'(pass.count);
        if (exp_pass.size() == 0) begin
          fail("unexpected pass command");
          array_q.push_back('{count: int'(pass.count), perf: 0});
        end else begin
          exp_pass_t e;
          e = exp_pass.pop_front();
          array_q.push_back('{count: int'(pass.count), perf: e.perf});
          if (int'(pass.count) != e.count || pass.first != e.first || pass.last != e.last
              || int'(pass.ctx) != e.ctx) begin
            fail($sformatf(
                 "pass count %0d first %0d last %0d, expected %0d %0d %0d",
                 pass.count,
                 pass.first,
                 pass.last,
                 e.count,
                 e.first,
                 e.last
                 ));
          end
        end
      end

      if (post_valid && post_ready) begin
        last_progress <= cycle;
        if (exp_post.size() == 0) begin
          fail("unexpected post command");
        end else begin
          exp_post_t e;
          e = exp_post.pop_front();
          if (int'(post.count) != e.count || int'(post.t0) != e.t0 || int'(post.group) != (e.group % 16)
              || int'(post.out_base) != e.out_base || int'(post.res_base) != e.res_base
              || int'(post.cout) != e.cout || post.act != e.act || post.residual != e.residual
              || post.final_layer != e.final_layer || post.layer_end != e.layer_end
              || int'(post.pbuf) != (e.layer % 2) || int'(post.ctx) != e.ctx) begin
            fail($sformatf(
                 "post count %0d t0 %0d group %0d end %0d final %0d, expected %0d %0d %0d %0d %0d (layer %0d)",
                 post.count,
                 post.t0,
                 post.group,
                 post.layer_end,
                 post.final_layer,
                 e.count,
                 e.t0,
                 e.group,
                 e.layer_end,
                 e.final_layer,
                 e.layer
                 ));
          end
          if (params_done <= e.layer) begin
            fail($sformatf("post of layer %0d before its parameters arrived", e.layer));
          end
          if (e.first && (post_due.size() != 0 || last_empty_cycle <= last_post_done_cycle
              || last_empty_cycle <= accepted_at[e.chunk])) begin
            fail($sformatf("first post of layer %0d before the posts before it landed", e.layer));
          end
          if (e.final_layer && (!gnt_seen || int'(post.lane) != gnt_lane || post.bank != gnt_bank)) begin
            fail("final post without the granted lane bank");
          end
          if (timed) begin
            longint start;
            start = (post_due.size() > 0 && post_due[$] > array_free_at) ? post_due[$] : array_free_at;
            post_due.push_back(start + longint'(post.count) + 8);
          end else begin
            post_due.push_back(((post_due.size() > 0) ? post_due[$] : cycle) + longint'(urange(1, 30
                               )));
          end
          post_end.push_back(e.layer_end);
          post_key.push_back(e.layer * 100000 + e.blk * 100 + e.group);
        end
      end

      if (prm_req_valid && prm_req_ready) begin
        last_progress <= cycle;
        if (exp_prm.size() == 0) begin
          fail("unexpected parameter request");
        end else begin
          exp_prm_t e;
          e = exp_prm.pop_front();
          if (longint'(prm_req.addr) != e.addr || int'(prm_req.beats) != 264
              || int'(prm_req.ctx) != e.ctx) begin
            fail($sformatf("param req addr %0h, expected %0h", prm_req.addr, e.addr));
          end
          if (layers_done < e.layer - 1) begin
            fail($sformatf("param of layer %0d loaded over a buffer in use", e.layer));
          end
        end
        prm_reqs_seen <= prm_reqs_seen + 1;
      end

      if (param_valid && param_ready) begin
        last_progress <= cycle;
        if (int'(param.pbuf) != (param_cmds_seen % 2)) begin
          fail("param command buffer");
        end
        if (layers_done < param_cmds_seen - 1) begin
          fail("param command over a buffer in use");
        end
        param_cmds_seen <= param_cmds_seen + 1;
      end

      if (lane_req_valid && lane_req_ready) begin
        last_progress <= cycle;
        if (gnt_seen || inflight.size() == 0 || lane_req_ctx != inflight[0].rec.ctx) begin
          fail("lane request repeated or wrong ctx");
        end
        gnt_seen <= 1'b1;
        gnt_lane <= int'(lane_gnt.lane);
        gnt_bank <= lane_gnt.bank;
      end

      if (dw_valid && dw_ready) begin
        last_progress <= cycle;
        if (exp_dw.size() == 0) begin
          fail("unexpected depthwise command");
        end else begin
          exp_dw_t e;
          e = exp_dw.pop_front();
          if (int'(dw.in_base) != e.in_base || int'(dw.out_base) != e.out_base
              || int'(dw.channels) != e.channels || int'(dw.kernel) != e.kernel
              || int'(dw.dilation) != e.dilation || int'(dw.pad) != e.pad
              || int'(dw.t_len) != e.t_len || int'(dw.t0) != e.t0 || int'(dw.count) != e.count
              || int'(dw.group) != e.group % 16 || int'(dw.pbuf) != (e.layer % 2)
              || int'(dw.ctx) != e.ctx) begin
            fail($sformatf(
                 "dw in %0d out %0d ch %0d k %0d d %0d pad %0d len %0d t0 %0d count %0d group %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                 dw.in_base,
                 dw.out_base,
                 dw.channels,
                 dw.kernel,
                 dw.dilation,
                 dw.pad,
                 dw.t_len,
                 dw.t0,
                 dw.count,
                 dw.group,
                 e.in_base,
                 e.out_base,
                 e.channels,
                 e.kernel,
                 e.dilation,
                 e.pad,
                 e.t_len,
                 e.t0,
                 e.count,
                 e.group
                 ));
          end
          if (params_done <= e.layer) begin
            fail($sformatf("depthwise of layer %0d before its parameters arrived", e.layer));
          end
          check_dw_input(e);
          check_dw_read(e);
          check_dw_half(e);
          if (layers_done < e.layer) begin
            dws_early++;
          end
          if (timed) begin
            dw_due.push_back(
                ((dw_due.size() > 0 && dw_due[$] > cycle) ? dw_due[$] : cycle)
                             + 4 * longint'(dw.count) + 16);
          end else begin
            dw_due.push_back(((dw_due.size() > 0) ? dw_due[$] : cycle) + longint'(urange(1, 60)));
          end
        end
      end

      array_passes     <= array_q.size();
      array_head_steps <= (array_q.size() > 0);
      mxu_idle         <= (array_q.size() == 0) && (array_drain == 0);
    end else begin
      array_q.delete();
      array_left       = 0;
      array_drain      = 0;
      array_last_perf  = 0;
      array_passes     <= 0;
      array_head_steps <= 1'b0;
      mxu_idle         <= 1'b1;
    end
  end

  // Depthwise totals and pointwise wait cycles for the summary
  longint dws_total;
  longint dws_early;
  longint dw_wait_cycles;
  initial begin
    dws_total      = 0;
    dws_early      = 0;
    dws_aliased    = 0;
    dw_raw_hits    = 0;
    dwpw_narrow    = 0;
    dwpw_partial   = 0;
    dw_wait_cycles = 0;
    perf_checks    = 0;
  end
  always @(posedge clk) begin
    if (rst_n) begin
      if (dw_valid && dw_ready) dws_total++;
      if (perf_dw_wait) dw_wait_cycles++;
    end
  end

  // Parameter arrival in order, once both halves of a load were accepted
  always @(posedge clk) begin
    if (rst_n) begin
      int both;
      both = (prm_reqs_seen < param_cmds_seen) ? prm_reqs_seen : param_cmds_seen;
      if (both > params_done + param_due.size()) begin
        param_due.push_back(cycle + (timed ? 600 : longint'(urange(1, 40))));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed programs
  // ---------------------------------------------------------------------------
  function automatic cgn_layer_t conv_layer(int cin, int cout, int k, int s, int pad, int in_base,
                                            int out_base);
    cgn_layer_t r;
    r           = '0;
    r.op        = OpConv;
    r.act       = ActRelu;
    r.kernel    = 4'(k);
    r.stride    = 3'(s);
    r.dilation  = 4'd1;
    r.pad       = 8'(pad);
    r.cin       = 9'(cin);
    r.cout      = 9'(cout);
    r.in_base   = 20'(in_base);
    r.out_base  = 20'(out_base);
    r.param_off = 32'(32 * urange(0, 100000));
    r.tile_off  = 32'(32 * urange(0, 100000));
    return r;
  endfunction

  function automatic cgn_layer_t dwpw_layer(int cin, int cout, int dk, int dd, int dpad,
                                            int in_base, int out_base, int dw_base, bit residual);
    cgn_layer_t r;
    r             = conv_layer(cin, cout, 1, 1, 0, in_base, out_base);
    r.op          = OpDwpw;
    r.act         = ActTable;
    r.dw_kernel   = 4'(dk);
    r.dw_dilation = 4'(dd);
    r.dw_pad      = 8'(dpad);
    r.dw_base     = 20'(dw_base);
    r.residual    = residual;
    r.res_base    = 20'(residual ? in_base : 0);
    return r;
  endfunction

  // Regions of the reference network for chunks of the given length. The
  // two depthwise regions sit side by side when both fit. Otherwise each half
  // of the 192-channel region lies inside the same half of the 256-channel
  // one, so a layer never writes the half that the layer before it reads.
  function automatic int ref_layout(int samples, output int base1, output int dw,
                                    output int dw_other);
    int t_dwpw, steps, top;
    t_dwpw = ceil_div(samples, 5);
    steps  = dw_steps(t_dwpw);
    base1  = samples * row_bytes(64);
    if (base1 < t_dwpw * row_bytes(256)) base1 = t_dwpw * row_bytes(256);
    dw       = base1 + t_dwpw * row_bytes(256);
    dw_other = dw + steps * row_bytes(256) + 3 * A;
    if (t_dwpw > int'(Cfg.AccDepth) && dw_other + steps * row_bytes(192) > ProgramBytes) begin
      dw_other = dw + int'(Cfg.AccDepth) * (row_bytes(256) - row_bytes(192));
    end
    top = base1 + samples * row_bytes(64);
    if (dw + steps * row_bytes(256) > top) top = dw + steps * row_bytes(256);
    if (dw_other + steps * row_bytes(192) > top) top = dw_other + steps * row_bytes(192);
    return top;
  endfunction

  function automatic int ref_top(int samples);
    int base1, dw, dw_other;
    return ref_layout(samples, base1, dw, dw_other);
  endfunction

  // The reference network with ping-pong regions and one depthwise region, on
  // the longest chunk whose regions fit. Variant 1 moves the depthwise region
  // between two places and alternates the DWPW widths between 256 and 192
  // channels.
  function automatic int make_reference(int slot, int variant);
    int base1, dw, dw_other;
    void'(ref_layout(ref_samples, base1, dw, dw_other));
    programs[slot][0] = conv_layer(1, 16, 5, 1, 2, 0, 0);
    programs[slot][1] = conv_layer(16, 64, 5, 1, 2, 0, base1);
    programs[slot][2] = conv_layer(64, 256, 15, 5, 7, base1, 0);
    for (int b = 0; b < 8; b++) begin
      int cin, cout;
      cin = (variant == 1 && b % 2 == 1) ? 192 : 256;
      cout = (variant == 1 && b % 2 == 0 && b != 7) ? 192 : 256;
      programs[slot][3+b] = dwpw_layer(
          cin,
          cout,
          15,
          1,
          7,
          (b % 2) ? base1 : 0,
          (b % 2) ? 0 : base1,
          (variant == 1 && b % 2 == 1) ? dw_other : dw,
          cin == cout
      );
    end
    programs[slot][11] = conv_layer(256, 5, 1, 1, 0, 0, 0);
    return 12;
  endfunction

  function automatic bit chain_fits(int samples, int c, int map_limit);
    return samples * row_bytes(c) <= map_limit
        && dw_steps(samples) * dw_row_bytes(c) <= ProgramBytes;
  endfunction

  // Consecutive DWPW layers of varied widths whose depthwise regions move,
  // change row size and alias the halves and maps of the layer before
  function automatic int make_dwpw_chain(int slot, int samples);
    int chans[7] = '{16, 48, A, 100, 128, 200, 256};
    int layers, cin, cout, in_base, out_base, dw, prev_dw, prev_half, region;
    layers            = urange(3, 8);
    region            = A * urange(20, 60);
    cin               = chans[urange(0, 6)];
    while (!chain_fits(samples, cin, ProgramBytes - region)) cin = chans[urange(0, 2)];
    in_base           = 0;
    out_base          = region;
    programs[slot][0] = conv_layer(1, cin, 5, 1, 2, 0, out_base);
    prev_dw           = A * urange(0, 40);
    prev_half         = 0;
    for (int l = 1; l < layers - 1; l++) begin
      int sel;
      in_base  = out_base;
      out_base = (in_base == region) ? 0 : region;
      cout     = chans[urange(0, 6)];
      while (!chain_fits(samples, cout, ProgramBytes / 2)) cout = chans[urange(0, 2)];
      sel = urange(0, 5);
      case (sel)
        0: dw = prev_dw;
        1: dw = prev_dw + A * ((prev_half / A) / 2);
        2: dw = in_base;
        3: dw = out_base + A * urange(0, 8);
        4: dw = A * urange(0, 40);
        default: dw = 2 * region + A * urange(0, 8);
      endcase
      dw = place(dw, dw_steps(samples) * dw_row_bytes(cin));
      programs[slot][l] = dwpw_layer(
          cin,
          cout,
          urange(
              1, 15
          ),
          urange(
              1, 3
          ),
          0,
          in_base,
          out_base,
          dw,
          (cout == cin) && (cout >= A) && (urange(
              0, 1) == 1)
      );
      programs[slot][l].dw_pad = 8'(
          urange(0, (int'(programs[slot][l].dw_kernel) - 1) * int'(programs[slot][l].dw_dilation)));
      prev_dw = dw;
      prev_half = int'(Cfg.AccDepth) * dw_row_bytes(cin);
      cin = cout;
    end
    programs[slot][layers-1] = conv_layer(cin, 5, 1, 1, 0, out_base, 0);
    return layers;
  endfunction

  // The largest network, MaxLayers layers on the longest chunk. Three maps
  // rotate, so every convolution reads the layer before in place, and DWPW
  // layers place their depthwise region on the halves or the input of the
  // layer before, as VERIFY allows. A strided layer near the end brings the
  // frames down to MaxFrames.
  function automatic int make_max_layers(int slot);
    int layers, chans, stem, map_bytes, dw_bytes, dw, prev_in, in_map, out_map, prev_dw;
    bit prev_dwpw;
    int maps[3];
    layers = int'(Cfg.MaxLayers);

    // The widest maps of 48 channels or fewer whose three maps and depthwise region fit
    chans  = 48;
    while (chans > 1 && 3 * 5120 * row_bytes(chans) + dw_steps(5120) * dw_row_bytes(chans)
           > ProgramBytes) begin
      chans /= 2;
    end
    stem      = (chans < 16) ? chans : 16;
    map_bytes = 5120 * row_bytes(chans);
    dw_bytes  = dw_steps(5120) * dw_row_bytes(chans);
    maps      = '{0, map_bytes, 2 * map_bytes};
    dw        = 3 * map_bytes;

    programs[slot][0] = conv_layer(1, stem, 5, 1, 2, 0, maps[1]);
    programs[slot][1] = conv_layer(stem, chans, 5, 1, 2, maps[1], maps[2]);
    prev_in           = 1;
    in_map            = 2;
    prev_dw           = dw;
    prev_dwpw         = 1'b0;
    for (int l = 2; l < layers - 1; l++) begin
      out_map = 3 - in_map - prev_in;
      if (l == layers - 3) begin
        programs[slot][l] = conv_layer(chans, chans, 5, 5, 2, maps[in_map], maps[out_map]);
        prev_dwpw = 1'b0;
      end else if (urange(0, 2) != 0) begin
        int where, base, dk, dd;
        where = urange(0, 3);
        // A depthwise region larger than a map is kept off the maps
        case (where)
          0:       base = dw;
          1:       base = dw + A * urange(1, 3) * int'(Cfg.AccDepth) / 2;
          2:       base = (dw_bytes <= map_bytes) ? maps[prev_in] : dw;
          default: base = (prev_dwpw && prev_dw >= dw) ? prev_dw + A * urange(0, 2) * int'(Cfg.AccDepth) : dw;
        endcase
        base = place(base, dw_bytes);
        dk = urange(1, 15);
        dd = urange(1, 8);
        programs[slot][l] = dwpw_layer(chans, chans, dk, dd, urange(0, (dk - 1) * dd), maps[in_map],
                                       maps[out_map], base, (chans >= A) && (urange(0, 1) == 1));
        prev_dw   = base;
        prev_dwpw = 1'b1;
      end else begin
        int k;
        k = urange(1, 7);
        programs[slot][l] = conv_layer(chans, chans, k, 1, urange(0, k - 1), maps[in_map],
                                       maps[out_map]);
        prev_dwpw = 1'b0;
      end
      prev_in = in_map;
      in_map  = out_map;
    end
    programs[slot][layers-1] = conv_layer(chans, 5, 1, 1, 0, maps[in_map], 0);
    return layers;
  endfunction

  // A DWPW layer whose input starts one block into the output of the layer
  // before. Both maps have whole rows of A bytes, so block 0 of the depthwise
  // reads rows that block 1 of the layer before writes. VERIFY accepts the
  // placement, because it checks overlaps within a layer only.
  function automatic int make_dw_offset(int slot);
    programs[slot][0] = conv_layer(1, A, 5, 1, 2, 0, 0);
    programs[slot][1] = dwpw_layer(A, 5, 1, 1, 0, 300 * A, 0, 900 * A, 1'b0);
    return 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Timed measurements
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && timed) begin
      if (pass_valid && pass_ready && exp_pass.size() > 0) begin
        exp_pass_t e;
        e = exp_pass[0];
        if (last_pass_chunk >= 0 && e.chunk != last_pass_chunk) begin
          if (cycle - last_pass_end > chunk_gap_max) chunk_gap_max = cycle - last_pass_end;
        end
        if (!first_pass_at.exists(e.chunk)) first_pass_at[e.chunk] = cycle;
        last_pass_of[e.chunk] = cycle;
        if (e.blk_first && e.blk == lay_nblk[e.layer] - 1) last_blk_start[e.layer] = cycle;
        layer_end_at[e.layer] = cycle + longint'(e.count);
        if (!layer_start_at.exists(e.layer)) begin
          layer_start_at[e.layer] = cycle;
          layer_idle[e.layer]     = 0;
        end else begin
          layer_idle[e.layer] += cycle - last_pass_end;
        end
        last_pass_chunk = e.chunk;
        last_pass_end   = cycle + longint'(e.count);
      end
      if (prm_req_valid && prm_req_ready && exp_prm.size() > 0) begin
        if (!first_prm_at.exists(exp_prm[0].chunk)) first_prm_at[exp_prm[0].chunk] = cycle;
      end
      if (dw_valid && dw_ready && exp_dw.size() > 0) begin
        if (!dw_first_at.exists(exp_dw[0].layer)) dw_first_at[exp_dw[0].layer] = cycle;
      end
      if (perf_dw_wait && exp_win.size() > 0) begin
        if (exp_win[0].layer > chunk_first_dwpw[exp_win[0].chunk]) pw_wait_late++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk source and lane starts
  // ---------------------------------------------------------------------------
  // kind 0 is a random program, 1 a DWPW chain, 2 and 3 the reference network
  // and its variant, 4 the largest network, 5 the offset depthwise input
  task automatic offer_chunk(int n, bit abort, int kind);
    cgn_ctx_t c;
    int       slot;
    int       layers;
    int       samples;

    slot = n % NumSlots;
    if (kind == 5) begin
      samples = 600;
      layers  = make_dw_offset(slot);
    end else if (kind == 4) begin
      samples = 5120;
      layers  = make_max_layers(slot);
    end else if (kind >= 2) begin
      samples = ref_samples;
      layers  = make_reference(slot, kind - 2);
    end else if (kind == 1) begin
      do begin
        samples = (urange(0, 1) == 0) ? urange(1, (ChainSamples < 1300) ? ChainSamples : 1300)
            : urange(1, ChainSamples);
        layers  = make_dwpw_chain(slot, samples);
      end while (program_frames(
          slot, layers, samples
      ) > int'(Cfg.MaxFrames));
    end else begin
      do begin
        layers  = (urange(0, 3) == 0) ? 1 : urange(2, 5);
        samples = pick_samples();
        make_program(slot, layers, samples);
      end while (program_frames(
          slot, layers, samples
      ) > int'(Cfg.MaxFrames));
    end
    check_regions(slot, layers, samples);
    slot_info[slot].layers      = 6'(layers);
    slot_info[slot].weight_addr = dram_addr_t'({$urandom, $urandom}) & 40'hFF_FFF0_0000;
    slot_info[slot].state       = SlotValid;

    c                           = '0;
    c.ctx                       = ctx_id_t'(n);
    c.tag                       = $urandom;
    c.slot                      = slot_id_t'(slot);
    c.samples                   = sample_cnt_t'(samples);
    c.sample_addr               = dram_addr_t'(n * 4096);

    if (!timed) repeat (urange(0, 20)) @(posedge clk);
    in_chunk <= c;
    in_valid <= 1'b1;
    @(posedge clk);
    while (!in_ready) begin
      if (cycle - last_progress > Watchdog) begin
        $fatal(1, "watchdog: chunk %0d never accepted", n);
      end
      @(posedge clk);
    end
    in_valid <= 1'b0;

    if (timed) begin
      ready_pct_wgt   = 100;
      ready_pct_prm   = 100;
      ready_pct_win   = 100;
      ready_pct_pass  = 100;
      ready_pct_post  = 100;
      ready_pct_param = 100;
      ready_pct_lane  = 100;
      ready_pct_dw    = 100;
      ready_pct_empty = 100;
    end else begin
      ready_pct_wgt   = (urange(0, 2) == 0) ? 100 : urange(5, 90);
      ready_pct_prm   = urange(5, 100);
      ready_pct_win   = (urange(0, 2) == 0) ? 100 : urange(5, 90);
      ready_pct_pass  = (urange(0, 2) == 0) ? 100 : urange(5, 90);
      ready_pct_post  = urange(5, 100);
      ready_pct_param = urange(5, 100);
      ready_pct_lane  = urange(5, 100);
      ready_pct_dw    = urange(5, 100);
      ready_pct_empty = (urange(0, 3) == 0) ? 15 : 90;
    end

    // The input write is sometimes held in the write buffer for a while
    if (!timed && urange(0, 3) == 0) hold_empty_until = cycle + longint'(urange(50, 600));

    // The accepted chunk is the newest in flight
    begin
      int base;
      base = layer_base;
      build_expect(c, n);
      chunk_first_dwpw[n] = inflight[inflight.size()-1].first_dwpw;
      for (int l = 0; l < layers; l++) begin
        lay_dwpw[base+l]  = (programs[slot][l].op == OpDwpw);
        lay_chunk[base+l] = n;
      end
    end
    last_progress = cycle;
    $display("chunk %0d: slot %0d layers %0d samples %0d frames %0d", n, slot, layers, samples,
             inflight[inflight.size()-1].frames);

    // Reset in mid-chunk, then drop every expectation
    if (abort) begin
      repeat (urange(1, 4000)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      if (inflight.size() > 0 && chunk_errors > 0) chunks_failed++;
      clear_expect();
      repeat (urange(1, 4)) @(posedge clk);
      last_progress = cycle;
      rst_n <= 1'b1;
      resets_done++;
      $display("chunk %0d: reset in mid-chunk", n);
    end

    // The source offers the next chunk once this one has read its input
    while (consumed_flag.exists(
        n
    ) && !consumed_flag[n]) begin
      if (cycle - last_progress > Watchdog) begin
        $display("exp queues: tile %0d win %0d pass %0d post %0d dw %0d prm %0d", exp_tile.size(),
                 exp_win.size(), exp_pass.size(), exp_post.size(), exp_dw.size(), exp_prm.size());
        $fatal(1, "watchdog: no progress on chunk %0d", n);
      end
      @(posedge clk);
    end
  endtask

  function automatic void clear_expect();
    exp_tile.delete();
    exp_win.delete();
    exp_pass.delete();
    exp_post.delete();
    exp_prm.delete();
    exp_dw.delete();
    inflight.delete();
    consumed_flag.delete();
    post_done_at.delete();
    blk_posts_done.delete();
    half_readers.delete();
    layer_access.delete();
    out_writes.delete();
    dw_done_cycle.delete();
    layer_base      = 0;
    layers_done     = 0;
    dws_done        = 0;
    params_done     = 0;
    prm_reqs_seen   = 0;
    param_cmds_seen = 0;
    gnt_seen        = 1'b0;
    chunk_errors    = 0;
  endfunction

  function automatic bit owes(int number);
    return (exp_post.size() > 0 && exp_post[0].chunk == number)
        || (exp_win.size() > 0 && exp_win[0].chunk == number)
        || (exp_pass.size() > 0 && exp_pass[0].chunk == number)
        || (exp_dw.size() > 0 && exp_dw[0].chunk == number)
        || (exp_prm.size() > 0 && exp_prm[0].chunk == number);
  endfunction

  // Lane start ends the oldest chunk. A one-layer chunk can see its input
  // consumed in the cycle of its lane start.
  always @(posedge clk) begin
    if (rst_n && in_consumed) begin
      int idx;
      idx = -1;
      foreach (inflight[i]) begin
        if (idx < 0 && !inflight[i].consumed) idx = i;
      end
      if (idx < 0) begin
        fail("in_consumed without a chunk");
      end else begin
        if (layers_done <= inflight[idx].first_layer) begin
          fail("in_consumed before the first layer finished");
        end
        inflight[idx].consumed = 1'b1;
        consumed_flag[inflight[idx].number] = 1'b1;
      end
    end
    if (rst_n && (lane_start_valid & lane_start_ready) != '0) begin
      last_progress <= cycle;
      if (inflight.size() == 0) begin
        fail("lane start without a chunk");
      end else begin
        chunk_t f;
        f = inflight.pop_front();
        if (!gnt_seen || lane_start_valid[gnt_lane] != 1'b1 || lane_start.bank != gnt_bank
            || int'(lane_start.frames) != f.frames || lane_start.chunk != f.rec) begin
          fail("lane start payload");
        end
        if (owes(f.number)) begin
          fail($sformatf("chunk %0d ended with commands missing", f.number));
        end
        if (layers_done <= f.last_layer || !f.consumed) begin
          fail($sformatf(
               "chunk %0d ended with %0d layers done, consumed %0d",
               f.number,
               layers_done,
               f.consumed
               ));
        end
        if (chunk_errors == 0) begin
          chunks_passed++;
        end else begin
          chunks_failed++;
        end
        chunk_errors = 0;
        gnt_seen <= 1'b0;
        consumed_flag.delete(f.number);
      end
    end
  end

  task automatic drain(string what);
    while (inflight.size() > 0) begin
      if (cycle - last_progress > Watchdog) begin
        $fatal(1, "watchdog: %s never ended", what);
      end
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    if (!seq_idle) begin
      fail("not idle after the last chunk");
      chunks_failed++;
    end
  endtask

  // Back-to-back reference chunks with the timed models
  task automatic run_timed(int variant, string name);
    int     chunks;
    longint lead_min;
    longint dw_lead_max;
    longint blk_min;
    longint per_chunk;
    int     dw_pairs;
    int     first;
    longint idle_late;
    bit     multi_block;
    chunks          = 3;
    first           = NumChunks + 10 * variant;
    timed           = 1'b1;
    array_free_at   = 0;
    last_pass_chunk = -1;
    chunk_gap_max   = 0;
    pw_wait_late    = 0;
    first_pass_at.delete();
    last_pass_of.delete();
    first_prm_at.delete();
    last_blk_start.delete();
    layer_start_at.delete();
    layer_idle.delete();
    layer_end_at.delete();
    dw_first_at.delete();
    for (int n = 0; n < chunks; n++) begin
      offer_chunk(first + n, 1'b0, 2 + variant);
    end
    drain("timed run");
    timed = 1'b0;

    // Setup and parameters of the next chunk against the last pass of the one before
    lead_min = 64'h7FFF_FFFF_FFFF;
    for (int n = 1; n < chunks; n++) begin
      longint lead;
      lead = last_pass_of[first+n-1] - first_prm_at[first+n];
      if (lead < lead_min) lead_min = lead;
    end

    // Depthwise start of each DWPW layer after a DWPW layer, against the
    // start and length of that layer's last block, for layers of two or more
    // blocks. At the place-and-route configuration the reference network fits
    // the scratchpad only on chunks that give one block per layer. The
    // sequencer compares whole depthwise halves of AccDepth steps, so the next
    // depthwise then rightly waits for the whole layer.
    multi_block = ceil_div(ref_samples, 5) > int'(Cfg.AccDepth);
    dw_lead_max = 0;
    blk_min     = 64'h7FFF_FFFF_FFFF;
    dw_pairs    = 0;
    foreach (dw_first_at[gl]) begin
      if (lay_dwpw.exists(gl - 1) && lay_dwpw[gl-1] && lay_chunk[gl-1] == lay_chunk[gl]
          && lay_nblk[gl-1] > 1) begin
        longint lead, blk;
        lead = dw_first_at[gl] - last_blk_start[gl-1];
        blk  = layer_end_at[gl-1] - last_blk_start[gl-1];
        if (lead > dw_lead_max) dw_lead_max = lead;
        if (blk < blk_min) blk_min = blk;
        dw_pairs++;
      end
    end
    per_chunk = first_pass_at[first+2] - first_pass_at[first+1];
    idle_late = 0;
    foreach (layer_start_at[gl]) begin
      if (lay_chunk[gl] == first + 1 && lay_dwpw[gl] && gl > chunk_first_dwpw[first+1]) begin
        idle_late += layer_idle[gl] + layer_start_at[gl] - layer_end_at[gl-1];
      end
      if (lay_chunk[gl] == first + 1 && layer_end_at.exists(gl - 1)) begin
        $display(
            "INFO timed layer %0d starts %0d cycles after the last pass of the layer before, array idle %0d cycles within it",
            gl, layer_start_at[gl] - layer_end_at[gl-1], layer_idle[gl]);
      end
    end

    $display(
        "TARGET seq_%s_chunk_gap_cycles measured=%0d (last pass of a chunk to the first of the next)",
        name, chunk_gap_max);
    $display("TARGET seq_%s_next_chunk_param_lead measured=%0d limit=>0 %s", name, lead_min,
             (lead_min > 0) ? "PASS" : "FAIL");
    if (multi_block) begin
      $display("TARGET seq_%s_dw_start_in_last_block measured=%0d limit=<%0d %s (%0d layer pairs)",
               name, dw_lead_max, blk_min,
               (dw_pairs > 0 && dw_lead_max < blk_min) ? "PASS" : "FAIL", dw_pairs);
    end else begin
      $display("INFO %s depthwise start not measured, chunks of %0d samples give one block per layer",
               name, ref_samples);
    end
    $display("TARGET seq_%s_array_idle_after_first_dwpw measured=%0d cycles per chunk", name,
             idle_late);
    $display("TARGET seq_%s_dw_wait_count_after_first_dwpw measured=%0d cycles over %0d chunks",
             name, pw_wait_late, chunks);
    // The real-time budget is stated for the default array size
    if (A == 64) begin
      $display("TARGET seq_%s_model_cycles_per_chunk measured=%0d limit=236300 %s", name,
               per_chunk, (per_chunk <= 236300) ? "PASS" : "FAIL");
    end else begin
      $display("INFO %s model cycles per chunk %0d at array size %0d", name, per_chunk, A);
    end
    if (lead_min <= 0) fail("next chunk's parameters not loaded ahead of the last pass");
    if (multi_block && (dw_pairs == 0 || dw_lead_max >= blk_min)) begin
      fail("depthwise did not start in the last block");
    end
  endtask

  initial begin
    errors            = 0;
    regions_checked   = 0;
    region_top        = 0;
    ref_samples       = 5120;
    while (ref_top(ref_samples) > ProgramBytes) ref_samples -= 5;
    last_empty_cycle  = 0;
    hold_empty_until  = 0;
    chunks_overlapped = 0;
    chunks_passed     = 0;
    chunks_failed     = 0;
    resets_done       = 0;
    cycle             = 0;
    last_progress     = 0;
    wr_busy           = 0;
    layers_done       = 0;
    params_done       = 0;
    layer_base        = 0;
    timed             = 1'b0;
    array_free_at     = 0;
    last_pass_chunk   = -1;
    in_valid          = 1'b0;
    in_chunk          = '0;
    ready_pct_wgt     = 50;
    ready_pct_prm     = 50;
    ready_pct_win     = 50;
    ready_pct_pass    = 50;
    ready_pct_post    = 50;
    ready_pct_param   = 50;
    ready_pct_lane    = 50;
    ready_pct_dw      = 50;
    ready_pct_empty   = 90;
    dws_done          = 0;
    chunk_errors      = 0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_info[s] = '0;
      for (int l = 0; l < 32; l++) begin
        programs[s][l] = '0;
      end
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Depthwise input offset into the map of the layer before
    for (int n = 0; n < 4; n++) begin
      offer_chunk(NumChunks + 3000 + n, 1'b0, 5);
    end
    drain("offset depthwise input run");
    $display("%0d depthwise reads of rows not yet landed", dw_raw_hits);
    if ($test$plusargs("directed_only")) begin
      if (errors > 0 && chunks_failed == 0) chunks_failed = 1;
      $display("%0d passed, %0d failed", chunks_passed, chunks_failed);
      if (chunks_failed > 0) $fatal(1, "tb_cgn_seq: %0d errors", errors);
      $finish;
    end

    // DWPW chains, then random programs, both with chunks overlapping
    for (int n = 0; n < NumChunks; n++) begin
      offer_chunk(n, (n % 64) == 40, (n < NumChunks / 3) ? 1 : 0);
    end
    drain("random run");

    // Largest networks back to back, one of them reset in mid-chunk
    for (int n = 0; n < 4; n++) begin
      offer_chunk(NumChunks + 100 + n, n == 2, 4);
    end
    drain("largest network run");

    // Largest networks without a reset until the post and depthwise counts,
    // which run across chunks, have wrapped
    begin
      int n;
      n = 0;
      while ((posts_since_reset <= 70000 || dws_since_reset <= 70000) && n < 1000) begin
        offer_chunk(NumChunks + 200 + n, 1'b0, 4);
        n++;
      end
      drain("counter wrap run");
      $display("%0d chunks, %0d posts and %0d depthwise commands since the last reset", n,
               posts_since_reset, dws_since_reset);
      if (posts_since_reset <= 65536 || dws_since_reset <= 65536) begin
        fail("post and depthwise counts did not wrap");
        chunks_failed++;
      end
    end
    run_timed(0, "reference");
    run_timed(1, "moving_dw");

    $display(
        "checked %0d tiles, %0d windows, %0d passes, %0d posts, %0d depthwise, %0d depthwise waits",
        total_tiles, total_wins, total_passes, total_posts, dws_total, dw_wait_cycles);
    $display(
        "%0d chunks reset in flight, %0d perf class checks, %0d depthwise before the previous layer ended",
        resets_done, perf_checks, dws_early);
    $display(
        "%0d depthwise commands placed against an aliasing earlier region, %0d narrow and %0d partial-word DWPW layers",
        dws_aliased, dwpw_narrow, dwpw_partial);
    $display("%0d chunks accepted while the chunk before was still running", chunks_overlapped);
    $display("%0d depthwise reads of rows not yet landed over the whole run", dw_raw_hits);
    $display("array vectors: %0d strided, %0d pointwise, %0d both, %0d other, %0d counted in another class",
             array_vectors[1], array_vectors[2], array_vectors[3], array_vectors[0], array_misclassed);
    if (array_vectors[1] == 0 || array_vectors[2] == 0) begin
      fail("no strided or no pointwise vector entered the array");
    end
    $display("%0d regions checked, the highest ending at %0d of %0d program bytes", regions_checked,
             region_top, ProgramBytes);
    // Errors outside a checked chunk still fail the run
    if (errors > 0 && chunks_failed == 0) chunks_failed = 1;
    $display("%0d passed, %0d failed", chunks_passed, chunks_failed);
    if (chunks_failed > 0) begin
      $fatal(1, "tb_cgn_seq: %0d errors", errors);
    end
    $finish;
  end

endmodule
