// =============================================================================
// tiles_formal.sv
// Weight tile and parameter block requests of cgn_seq within the weight image
// =============================================================================
// Every chunk takes a weight image (weight_addr, weight_bytes) that passes the
// header rules of VERIFY, and every layer record the program returns passes the
// rules of one record. The proof shows that each weight tile request on the
// wgt_req port lies within the tiles of its layer, [tile_off, tile_off +
// G_out x G_row x A x A) from weight_addr, and each parameter block request on
// the prm_req port is its layer's block, [param_off, param_off + 8,448), both
// within the image (Interface Specification, sections 7.3 and 7.4).
//
// Ghost state follows the image and the record of each layer from the program
// response through cgn_seq_setup, the layer handshake, the loop nest of
// cgn_seq_gen and its tile queue, and the parameter loader of cgn_seq.

module tiles_formal
  import cgn_pkg::*;
#(
  // 0 for the place-and-route configuration (ArrayDim 16), 1 for the default (ArrayDim 64)
  parameter bit       DefaultCfg = 1'b0,
  // Groups of properties asserted, and groups assumed as proven by another task
  parameter bit [4:0] Proves     = '1,
  parameter bit [4:0] Assumes    = '0,
  // 1 or 2 in the cover tasks, which fix the chunk, the image and the record
  parameter int       CoverCase  = 0
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            in_valid_i,
  input cgn_ctx_t                        in_chunk_i,
  input cgn_slot_info_t [           3:0] slot_info_i,
  input logic                            prog_rsp_valid_i,
  input cgn_layer_t                      prog_rsp_i,
  input logic                            wgt_req_ready_i,
  input logic                            prm_req_ready_i,
  input logic                            win_cmd_ready_i,
  input logic                            spad_wr_empty_i,
  input logic                            pass_ready_i,
  input logic                            mxu_idle_i,
  input logic                            mxu_busy_i,
  input logic                            post_ready_i,
  input logic                            post_done_i,
  input logic                            param_ready_i,
  input logic                            param_done_i,
  input logic                            dw_ready_i,
  input logic                            dw_done_i,
  input logic                            vpu_idle_i,
  input logic                            lane_req_ready_i,
  input cgn_lane_gnt_t                   lane_gnt_i,
  input logic           [           1:0] lane_start_ready_i
);

  localparam cgn_cfg_t Cfg = DefaultCfg ? CgnDefaultCfg : CgnPnrCfg;
  localparam int unsigned A = Cfg.ArrayDim;
  localparam int unsigned LogA = $clog2(A);
  localparam int unsigned TileBytes = A * A;
  localparam int unsigned TileBeats = TileBytes / BeatBytes;
  localparam int unsigned ParamBeats = ParamBlockBytes / BeatBytes;

  // Addresses one bit wider than a DRAM address, so an image may end at 2^40
  typedef logic [DramAddrWidth:0] end_t;
  localparam end_t AddrTop = end_t'(1) << DramAddrWidth;

  // Groups of properties, each proven by induction from the ones before it
  localparam int unsigned GroupRequests = 0;
  localparam int unsigned GroupSetup = 1;
  localparam int unsigned GroupLoop = 2;
  localparam int unsigned GroupQueue = 3;
  localparam int unsigned GroupParams = 4;

  // States of cgn_seq_setup, in the order of its enumeration
  localparam logic [4:0] SuIdle = 5'd0;
  localparam logic [4:0] SuWait = 5'd2;
  localparam logic [4:0] SuGeom = 5'd3;
  localparam logic [4:0] SuDivOut = 5'd4;
  localparam logic [4:0] SuDivTaps = 5'd7;
  localparam logic [4:0] SuDivGroups = 5'd8;
  localparam logic [4:0] SuMulFirst = 5'd9;
  localparam logic [4:0] SuPush = 5'd20;

  typedef struct packed {
    dram_addr_t  addr;
    logic [31:0] bytes;
  } image_t;

  // A request range and the image it must stay within
  typedef struct packed {
    end_t lo;
    end_t hi;
    end_t img_lo;
    end_t img_hi;
  } range_t;

  // ---------------------------------------------------------------------------
  // Geometry of section 7.4
  // ---------------------------------------------------------------------------
  function automatic logic [5:0] ceil_a(logic [8:0] c);
    return 6'((10'(c) + 10'(A - 1)) >> LogA);
  endfunction

  // P = floor(A / cin) taps share a row group of a narrow map of dilation 1
  function automatic logic [7:0] taps_per_group(cgn_layer_t r);
    if (r.cin < 9'(A) && r.dilation == 4'd1) begin
      return 8'(9'(A) / r.cin);
    end
    return 8'd1;
  endfunction

  // Row groups per input channel group, k or ceil(k / P)
  function automatic logic [4:0] tap_groups(cgn_layer_t r);
    logic [7:0] p;
    p = taps_per_group(r);
    return 5'((8'(r.kernel) + p - 8'd1) / p);
  endfunction

  // G_row as in the table of section 7.4: k x ceil(cin / A) for cin >= A,
  // else ceil(k / P) for dilation 1 and k otherwise
  function automatic logic [7:0] g_row(cgn_layer_t r);
    if (r.cin >= 9'(A)) begin
      return 8'(r.kernel) * 8'(ceil_a(r.cin));
    end
    return 8'(tap_groups(r));
  endfunction

  // G_out x G_row x A x A
  function automatic logic [33:0] tile_span(cgn_layer_t r);
    return 34'(12'(ceil_a(r.cout)) * 12'(g_row(r))) << (2 * LogA);
  endfunction

  // ---------------------------------------------------------------------------
  // Rules of VERIFY, Interface Specification section 7.3
  // ---------------------------------------------------------------------------
  // weight_bytes a multiple of 32, weight_addr 32-byte aligned (bits 63:40 are
  // not carried past the slot table), and weight_addr + weight_bytes <= 2^40
  function automatic logic image_ok(image_t img);
    return img.bytes[4:0] == '0 && img.addr[4:0] == '0 && end_t'(img.addr) + end_t'(img.bytes) <= AddrTop;
  endfunction

  // The rules of one record: every field in the range of section 7.2 with the
  // depthwise fields checked in DWPW layers only, reserved bits zero, the
  // pointwise part of DWPW, param_off and tile_off multiples of 32, and the
  // parameter block and tiles within the weight image. The rules that tie a
  // record to the others (cin of layer 0 and the cin chain, cout of the final
  // layer), the residual rule and the region rules are left out: they do not
  // reach the weight addresses, and leaving them out only admits more records.
  function automatic logic record_ok(cgn_layer_t r, logic [31:0] weight_bytes);
    logic ok;
    ok = (r.op == OpConv || r.op == OpDwpw) && (r.act == ActNone || r.act == ActRelu || r.act == ActTable)
        && r.kernel >= 4'd1 && r.kernel <= 4'd15 && r.stride >= 3'd1 && r.stride <= 3'd6
        && r.dilation >= 4'd1 && r.dilation <= 4'd8
        && 12'(r.pad) <= 12'(r.kernel - 4'd1) * 12'(r.dilation)
        && r.cin >= 9'd1 && r.cin <= 9'd256 && r.cout >= 9'd1 && r.cout <= 9'd256
        && r.reserved == '0;
    if (r.op == OpDwpw) begin
      ok = ok && r.dw_kernel >= 4'd1 && r.dw_kernel <= 4'd15 && r.dw_dilation >= 4'd1 && r.dw_dilation <= 4'd8
          && r.kernel == 4'd1 && r.stride == 3'd1 && r.dilation == 4'd1 && r.pad == '0
          && 12'(r.dw_pad) <= 12'(r.dw_kernel - 4'd1) * 12'(r.dw_dilation);
    end
    ok = ok && r.param_off[4:0] == '0 && r.tile_off[4:0] == '0
        && 34'(r.param_off) + 34'(ParamBlockBytes) <= 34'(weight_bytes)
        && 34'(r.tile_off) + tile_span(r) <= 34'(weight_bytes);
    return ok;
  endfunction

  // The part of the record rules that the weight addresses depend on, carried
  // by the ghost records as invariants
  function automatic logic geometry_ok(cgn_layer_t r, logic [31:0] weight_bytes);
    return r.kernel >= 4'd1 && r.dilation >= 4'd1 && r.cin >= 9'd1 && r.cin <= 9'd256 && r.cout >= 9'd1
        && r.cout <= 9'd256 && r.param_off[4:0] == '0 && r.tile_off[4:0] == '0
        && 34'(r.param_off) + 34'(ParamBlockBytes) <= 34'(weight_bytes)
        && 34'(r.tile_off) + tile_span(r) <= 34'(weight_bytes);
  endfunction

  function automatic range_t tiles_of(cgn_layer_t r, image_t img);
    range_t rg;
    rg.img_lo = end_t'(img.addr);
    rg.img_hi = end_t'(img.addr) + end_t'(img.bytes);
    rg.lo     = end_t'(img.addr) + end_t'(r.tile_off);
    rg.hi     = rg.lo + end_t'(tile_span(r));
    return rg;
  endfunction

  function automatic range_t params_of(cgn_layer_t r, image_t img);
    range_t rg;
    rg.img_lo = end_t'(img.addr);
    rg.img_hi = end_t'(img.addr) + end_t'(img.bytes);
    rg.lo     = end_t'(img.addr) + end_t'(r.param_off);
    rg.hi     = rg.lo + end_t'(ParamBlockBytes);
    return rg;
  endfunction

  // A range of whole beats within its image
  function automatic logic range_ok(range_t rg);
    return rg.lo[4:0] == '0 && rg.img_lo <= rg.lo && rg.lo <= rg.hi && rg.hi <= rg.img_hi && rg.img_hi <= AddrTop;
  endfunction

  function automatic logic request_in(cgn_dma_req_t req, range_t rg);
    end_t req_end;
    req_end = end_t'(req.addr) + (end_t'(req.beats) << 5);
    return rg.lo <= end_t'(req.addr) && req_end <= rg.hi && rg.img_lo <= end_t'(req.addr) && req_end <= rg.img_hi;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, free afterwards
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = (CoverCase != 0 || rst_ni) && !first_q;

  // ---------------------------------------------------------------------------
  // Inputs, free or fixed for the cover tasks
  // ---------------------------------------------------------------------------
  // The cover tasks run from reset through the whole layer setup, about 130
  // cycles, so they drive every input of the design with a constant, which the
  // solver folds where it would not fold assumptions: a chunk of one sample on
  // slot 0 with a one-layer program and an image of 16 KiB that ends at 2^40,
  // answered at once, with every other interface ready and quiet. The record
  // is a convolution of kernel 2 with cin and cout of 2 x A, so 8 tiles of two
  // output, tap and channel groups each. In the first cover task (CoverCase 1)
  // the tiles end the image, in the second (CoverCase 2) the parameter block
  // does. The record and the image pass the rules assumed below.
  localparam logic [31:0] CoverBytes = 32'h4000;

  function automatic cgn_layer_t cover_record(logic params_top);
    cgn_layer_t r;
    r           = '0;
    r.op        = OpConv;
    r.kernel    = 4'd2;
    r.stride    = 3'd1;
    r.dilation  = 4'd1;
    r.cin       = 9'(2 * A);
    r.cout      = 9'(2 * A);
    r.tile_off  = params_top ? 32'd0 : CoverBytes - 32'(8 * TileBytes);
    r.param_off = params_top ? CoverBytes - 32'(ParamBlockBytes) : 32'(8 * TileBytes);
    return r;
  endfunction

  function automatic cgn_slot_info_t cover_slot();
    cgn_slot_info_t info;
    info              = '0;
    info.state        = SlotValid;
    info.verified     = 1'b1;
    info.layers       = '0 + 1'b1;
    info.weight_addr  = dram_addr_t'(AddrTop - end_t'(CoverBytes));
    info.weight_bytes = CoverBytes;
    return info;
  endfunction

  logic                 in_valid;
  cgn_ctx_t             in_chunk;
  cgn_slot_info_t [3:0] slot_info_v;
  logic                 prog_rsp_valid;
  cgn_layer_t           prog_rsp;
  logic                 wgt_req_ready;
  logic                 prm_req_ready;
  logic                 prog_pend_q;
  logic                 fixed;

  assign fixed = (CoverCase != 0);

  if (CoverCase == 0) begin : g_free
    assign in_valid       = in_valid_i;
    assign in_chunk       = in_chunk_i;
    assign slot_info_v    = slot_info_i;
    assign prog_rsp_valid = prog_rsp_valid_i;
    assign prog_rsp       = prog_rsp_i;
    assign wgt_req_ready  = wgt_req_ready_i;
    assign prm_req_ready  = prm_req_ready_i;
  end else begin : g_fixed
    assign in_valid       = 1'b1;
    assign in_chunk       = cgn_ctx_t'('{slot: '0, samples: sample_cnt_t'(1), default: '0});
    assign slot_info_v    = {4{cover_slot()}};
    assign prog_rsp_valid = prog_pend_q;
    assign prog_rsp       = cover_record(CoverCase == 2);
    assign wgt_req_ready  = 1'b1;
    assign prm_req_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  cgn_slot_info_t slot_info[Cfg.NumSlots];
  logic           in_ready;
  logic           prog_req_valid;
  logic           wgt_req_valid;
  cgn_dma_req_t   wgt_req;
  logic           prm_req_valid;
  cgn_dma_req_t   prm_req;

  for (genvar s = 0; s < Cfg.NumSlots; s++) begin : g_slot
    assign slot_info[s] = slot_info_v[s];
  end

  cgn_seq #(
    .Cfg(Cfg)
  ) u_seq (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .in_valid_i        (in_valid),
    .in_chunk_i        (in_chunk),
    .in_ready_o        (in_ready),
    .in_consumed_o     (),
    .slot_info_i       (slot_info),
    .prog_req_valid_o  (prog_req_valid),
    .prog_req_slot_o   (),
    .prog_req_layer_o  (),
    .prog_rsp_valid_i  (prog_rsp_valid),
    .prog_rsp_i        (prog_rsp),
    .wgt_req_valid_o   (wgt_req_valid),
    .wgt_req_o         (wgt_req),
    .wgt_req_ready_i   (wgt_req_ready),
    .prm_req_valid_o   (prm_req_valid),
    .prm_req_o         (prm_req),
    .prm_req_ready_i   (prm_req_ready),
    .win_cmd_valid_o   (),
    .win_cmd_o         (),
    .win_cmd_ready_i   (fixed || win_cmd_ready_i),
    .spad_wr_empty_i   (fixed || spad_wr_empty_i),
    .pass_valid_o      (),
    .pass_o            (),
    .pass_ready_i      (fixed || pass_ready_i),
    .mxu_idle_i        (fixed || mxu_idle_i),
    .mxu_busy_i        (!fixed && mxu_busy_i),
    .post_valid_o      (),
    .post_o            (),
    .post_ready_i      (fixed || post_ready_i),
    .post_done_i       (!fixed && post_done_i),
    .param_valid_o     (),
    .param_o           (),
    .param_ready_i     (fixed || param_ready_i),
    .param_done_i      (!fixed && param_done_i),
    .dw_valid_o        (),
    .dw_o              (),
    .dw_ready_i        (fixed || dw_ready_i),
    .dw_done_i         (!fixed && dw_done_i),
    .vpu_idle_i        (fixed || vpu_idle_i),
    .lane_req_valid_o  (),
    .lane_req_ctx_o    (),
    .lane_req_ready_i  (!fixed && lane_req_ready_i),
    .lane_gnt_i        (fixed ? '0 : lane_gnt_i),
    .lane_start_valid_o(),
    .lane_start_o      (),
    .lane_start_ready_i(fixed ? '0 : lane_start_ready_i),
    .perf_class_o      (),
    .perf_dw_wait_o    (),
    .idle_o            ()
  );

  // ---------------------------------------------------------------------------
  // Environment: the image of each chunk and the records of its program
  // ---------------------------------------------------------------------------
  logic       chunk_fire;
  image_t     chunk_img;
  image_t     img_q;
  cgn_layer_t rec_q;

  assign chunk_fire = in_valid && in_ready;
  assign chunk_img  = '{addr: slot_info_v[in_chunk.slot].weight_addr,
                        bytes: slot_info_v[in_chunk.slot].weight_bytes};

  // The slot of a dispatched chunk is VALID, so its image passed VERIFY, and
  // the program answers only the request it has, with a record that passed
  always_comb begin
    assume (!chunk_fire || image_ok(chunk_img));
    assume (!prog_rsp_valid || prog_pend_q);
    assume (!prog_rsp_valid || record_ok(prog_rsp, img_q.bytes));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      prog_pend_q <= 1'b0;
    end else begin
      if (chunk_fire) begin
        img_q <= chunk_img;
      end
      if (prog_req_valid) begin
        prog_pend_q <= 1'b1;
      end else if (prog_rsp_valid) begin
        prog_pend_q <= 1'b0;
        rec_q       <= prog_rsp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ghost state of the layer in the loop nest, its tiles in the tile queue and
  // the parameter block in the loader
  // ---------------------------------------------------------------------------
  localparam int unsigned TileDepth = 2;

  logic       gen_load;
  logic       tile_push;
  logic       tile_pop;
  logic       prm_take;
  cgn_layer_t gen_rec_q;
  image_t     gen_img_q;
  range_t     tile_q     [TileDepth];
  logic       tile_rd_q;
  logic       tile_wr_q;
  logic [1:0] tile_cnt_q;
  range_t     prm_q;

  assign gen_load  = u_seq.u_gen.load;
  assign tile_push = u_seq.u_gen.advance;
  assign tile_pop  = wgt_req_valid && wgt_req_ready;
  assign prm_take  = u_seq.setup_prm_valid && !u_seq.prm_busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tile_rd_q  <= 1'b0;
      tile_wr_q  <= 1'b0;
      tile_cnt_q <= '0;
    end else begin
      if (gen_load) begin
        gen_rec_q <= rec_q;
        gen_img_q <= img_q;
      end
      if (tile_push) begin
        tile_q[tile_wr_q] <= tiles_of(gen_rec_q, gen_img_q);
        tile_wr_q         <= !tile_wr_q;
      end
      if (tile_pop) begin
        tile_rd_q <= !tile_rd_q;
      end
      tile_cnt_q <= tile_cnt_q + 2'(tile_push) - 2'(tile_pop);
      if (prm_take) begin
        prm_q <= params_of(rec_q, img_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [4:0] su_state;
  logic       su_div_state;
  logic       su_busy;
  logic       gen_run;
  logic [1:0] fifo_cnt;

  assign su_state     = u_seq.u_setup.state_q;
  assign su_div_state = u_seq.u_setup.div_state;
  assign su_busy      = (su_state != SuIdle);
  assign gen_run      = u_seq.u_gen.state_q;
  assign fifo_cnt     = u_seq.u_gen.u_tile_fifo.count_q;

  // Tiles of the layer still to be issued after the current one of the loop
  // nest. The loop nest keeps the tile address at the end of the layer's tiles
  // less one tile for each of them, so each step of the nest keeps an identity
  // of small products. Each factor has at most 6 bits, so the count does not
  // wrap at 16 bits. A ghost count of the tiles issued before the current one
  // in this block keeps the tile address at tile_base plus those tiles, so the
  // bounds at the tile queue are sums.
  logic [15:0] tiles_after;
  logic [15:0] tiles_before_q;
  logic        block_end;

  assign block_end = u_seq.u_gen.last_cg && u_seq.u_gen.last_jg && u_seq.u_gen.last_og;

  always_ff @(posedge clk_i) begin
    if (gen_load || (tile_push && block_end)) begin
      tiles_before_q <= '0;
    end else if (tile_push) begin
      tiles_before_q <= tiles_before_q + 16'd1;
    end
  end

  assign tiles_after = (16'(u_seq.u_gen.lay_q.og_last - u_seq.u_gen.og_q) * (16'(u_seq.u_gen.lay_q.jg_last) + 16'd1)
                        + 16'(u_seq.u_gen.lay_q.jg_last - u_seq.u_gen.jg_q)) * (16'(u_seq.u_gen.lay_q.cg_last) + 16'd1)
                       + 16'(u_seq.u_gen.lay_q.cg_last - u_seq.u_gen.cg_q);

  // Bits of the dividend shifted in so far, and the dividend above them. The
  // divisions of the taps per group (A by cin) and of the tap groups (kernel +
  // P - 1 by P) have dividends below 128 and divisors up to 256, so the
  // invariant is stated on 9 bits.
  logic [ 4:0] div_steps;
  logic [ 8:0] div_hi;
  logic [ 8:0] div_den;
  logic        div_watch;

  assign div_steps = 5'd16 - 5'(u_seq.u_setup.u_div.left_q);
  assign div_hi    = 9'(u_seq.u_setup.div_num[6:0] >> (5'd16 - div_steps));
  assign div_den   = 9'(u_seq.u_setup.div_den);
  assign div_watch = (su_state == SuDivTaps || su_state == SuDivGroups);

  // Each property is asserted or assumed by group, as the task selects
`define CHECK(group, prop) \
  if (Proves[group]) begin assert (prop); end else if (Assumes[group]) begin assume (prop); end

  always_comb begin
    if (rst_n) begin
      // -----------------------------------------------------------------------
      // Requests: every weight tile within its layer's tiles, every parameter
      // request its layer's block, both within the image
      // -----------------------------------------------------------------------
      `CHECK(GroupRequests, !wgt_req_valid || (request_in(wgt_req, tile_q[tile_rd_q])
                                               && wgt_req.beats == 16'(TileBeats)))
      `CHECK(GroupRequests, !prm_req_valid || (request_in(prm_req, prm_q) && end_t'(prm_req.addr) == prm_q.lo
                                               && prm_req.beats == 16'(ParamBeats)))

      // -----------------------------------------------------------------------
      // Layer setup: the record and image of the layer, and the geometry of
      // section 7.4 once computed
      // -----------------------------------------------------------------------
      `CHECK(GroupSetup, su_state <= SuPush)
      `CHECK(GroupSetup, prog_pend_q == (su_state == SuWait))
      `CHECK(GroupSetup, !su_busy || (u_seq.u_setup.weight_addr_q == img_q.addr && image_ok(img_q)))
      `CHECK(GroupSetup, su_state < SuGeom || (u_seq.u_setup.rec_q == rec_q && geometry_ok(rec_q, img_q.bytes)))
      `CHECK(GroupSetup, su_state < SuDivOut || (u_seq.u_setup.packed_q == (rec_q.cin < 9'(A))
                                                 && u_seq.u_setup.n_og_q == ceil_a(rec_q.cout)
                                                 && u_seq.u_setup.n_cg_q == ceil_a(rec_q.cin)))
      `CHECK(GroupSetup, su_state < SuDivOut || (end_t'(u_seq.u_setup.tile_base_q) == tiles_of(rec_q, img_q).lo
                                                 && end_t'(u_seq.u_setup.param_addr_q) == params_of(rec_q, img_q).lo))
      `CHECK(GroupSetup, su_state < SuDivGroups || 8'(u_seq.u_setup.taps_per_group_q) == taps_per_group(rec_q))
      `CHECK(GroupSetup, su_state < SuMulFirst || 5'(u_seq.u_setup.n_jg_q) == tap_groups(rec_q))

      // Divider: idle outside its states, busy for 16 steps, then done
      `CHECK(GroupSetup, !(u_seq.u_setup.u_div.busy_q && u_seq.u_setup.u_div.done_q))
      `CHECK(GroupSetup, u_seq.u_setup.u_div.busy_q ? (u_seq.u_setup.u_div.left_q >= 5'd1
                                                       && u_seq.u_setup.u_div.left_q <= 5'd16)
                                                    : u_seq.u_setup.u_div.left_q == '0)
      `CHECK(GroupSetup, su_div_state ? (u_seq.u_setup.div_run_q == (u_seq.u_setup.u_div.busy_q
                                                                     || u_seq.u_setup.u_div.done_q))
                                      : !(u_seq.u_setup.div_run_q || u_seq.u_setup.u_div.busy_q
                                          || u_seq.u_setup.u_div.done_q))

      // Restoring division of the taps per group and of the tap groups: after
      // i steps the quotient register holds the low 16 - i dividend bits above
      // the quotient of the high i bits, and the remainder is theirs
      `CHECK(GroupSetup, !div_watch || (u_seq.u_setup.div_num < 16'd128 && u_seq.u_setup.div_den >= 16'd1
                                        && u_seq.u_setup.div_den <= 16'd256))
      `CHECK(GroupSetup, !div_watch || !u_seq.u_setup.u_div.busy_q
                         || (u_seq.u_setup.u_div.den_q == u_seq.u_setup.div_den
                             && u_seq.u_setup.u_div.rem_q == 16'(div_hi % div_den)
                             && u_seq.u_setup.u_div.quot_q == (16'(32'(u_seq.u_setup.div_num) << div_steps)
                                                               | 16'(div_hi / div_den))))
      `CHECK(GroupSetup, !div_watch || !u_seq.u_setup.u_div.done_q
                         || u_seq.u_setup.u_div.quot_q == 16'(9'(u_seq.u_setup.div_num) / div_den))

      // -----------------------------------------------------------------------
      // Loop nest: the layer's geometry, and the tile address at tile_base plus
      // the tiles before it and at the end of the tiles less those after it
      // -----------------------------------------------------------------------
      `CHECK(GroupLoop, !gen_run || (image_ok(gen_img_q) && geometry_ok(gen_rec_q, gen_img_q.bytes)))
      `CHECK(GroupLoop, !gen_run || (end_t'(u_seq.u_gen.lay_q.tile_base) == tiles_of(gen_rec_q, gen_img_q).lo
                                     && 6'(u_seq.u_gen.lay_q.og_last) + 6'd1 == ceil_a(gen_rec_q.cout)
                                     && 6'(u_seq.u_gen.lay_q.cg_last) + 6'd1 == ceil_a(gen_rec_q.cin)
                                     && 5'(u_seq.u_gen.lay_q.jg_last) + 5'd1 == tap_groups(gen_rec_q)))
      `CHECK(GroupLoop, !gen_run || (u_seq.u_gen.og_q <= u_seq.u_gen.lay_q.og_last
                                     && u_seq.u_gen.cg_q <= u_seq.u_gen.lay_q.cg_last
                                     && u_seq.u_gen.jg_q <= u_seq.u_gen.lay_q.jg_last))
      `CHECK(GroupLoop, !gen_run || end_t'(u_seq.u_gen.tile_addr_q) == tiles_of(gen_rec_q, gen_img_q).lo
                                    + (end_t'(tiles_before_q) << (2 * LogA)))
      `CHECK(GroupLoop, !gen_run || end_t'(u_seq.u_gen.tile_addr_q) + ((end_t'(tiles_after) + end_t'(1)) << (2 * LogA))
                                    == tiles_of(gen_rec_q, gen_img_q).hi)

      // -----------------------------------------------------------------------
      // Tile queue: the ghost queue has the FIFO's entries, each within the
      // tiles of its layer
      // -----------------------------------------------------------------------
      `CHECK(GroupQueue, tile_cnt_q <= 2'(TileDepth) && tile_cnt_q == fifo_cnt)
      `CHECK(GroupQueue, tile_rd_q == u_seq.u_gen.u_tile_fifo.read_ptr_q
                         && tile_wr_q == u_seq.u_gen.u_tile_fifo.write_ptr_q
                         && tile_wr_q == (tile_rd_q ^ tile_cnt_q[0]))
      for (int p = 0; p < TileDepth; p++) begin
        `CHECK(GroupQueue, !(tile_cnt_q == 2'd2 || (tile_cnt_q == 2'd1 && tile_rd_q == 1'(p)))
                           || (range_ok(tile_q[p]) && request_in(u_seq.u_gen.u_tile_fifo.storage_q[p], tile_q[p])
                               && u_seq.u_gen.u_tile_fifo.storage_q[p].beats == 16'(TileBeats)))
      end

      // -----------------------------------------------------------------------
      // Parameter loader: the block of the layer it holds
      // -----------------------------------------------------------------------
      `CHECK(GroupParams, !u_seq.prm_busy_q || (range_ok(prm_q) && prm_q.hi == prm_q.lo + end_t'(ParamBlockBytes)
                                                && end_t'(u_seq.prm_q.addr) == prm_q.lo))
    end
  end

`undef CHECK

  // ---------------------------------------------------------------------------
  // Reachability: tiles and parameter blocks that end the image at 2^40
  // ---------------------------------------------------------------------------
  logic gen_last_tile;

  assign gen_last_tile = u_seq.u_gen.og_q == u_seq.u_gen.lay_q.og_last && u_seq.u_gen.jg_q == u_seq.u_gen.lay_q.jg_last
      && u_seq.u_gen.cg_q == u_seq.u_gen.lay_q.cg_last;

  always_comb begin
    if (rst_n && CoverCase != 2) begin
      // a tile request that ends its layer's tiles and the image, at 2^40
      cover (wgt_req_valid && end_t'(wgt_req.addr) + end_t'(TileBytes) == tile_q[tile_rd_q].hi
             && tile_q[tile_rd_q].hi == tile_q[tile_rd_q].img_hi && tile_q[tile_rd_q].img_hi == AddrTop);
      // the last tile of a layer of several output, tap and channel groups queued at the end of the image
      cover (tile_push && gen_last_tile && u_seq.u_gen.lay_q.og_last != '0 && u_seq.u_gen.lay_q.jg_last != '0
             && u_seq.u_gen.lay_q.cg_last != '0
             && end_t'(u_seq.u_gen.tile_addr_q) + end_t'(TileBytes) == tiles_of(gen_rec_q, gen_img_q).img_hi);
    end
    if (rst_n && CoverCase != 1) begin
      // a parameter block request that ends the image at 2^40
      cover (prm_req_valid && end_t'(prm_req.addr) + end_t'(ParamBlockBytes) == prm_q.img_hi
             && prm_q.img_hi == AddrTop);
    end
  end

endmodule
