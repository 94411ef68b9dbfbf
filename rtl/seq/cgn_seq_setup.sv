// =============================================================================
// cgn_seq_setup.sv
// Layer record fetch and loop geometry
// =============================================================================

module cgn_seq_setup
  import cgn_pkg::*;
  import cgn_seq_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               start_i,
  input  ctx_id_t                            ctx_i,
  input  slot_id_t                           slot_i,
  input  logic           [LayerCntWidth-1:0] layers_i,
  input  sample_cnt_t                        samples_i,
  input  dram_addr_t                         weight_addr_i,
  output logic                               busy_o,
  output logic                               prog_req_valid_o,
  output slot_id_t                           prog_req_slot_o,
  output logic           [   LayerWidth-1:0] prog_req_layer_o,
  input  logic                               prog_rsp_valid_i,
  input  cgn_layer_t                         prog_rsp_i,
  output logic                               lay_valid_o,
  output cgn_seq_layer_t                     lay_o,
  input  logic                               lay_ready_i,
  output logic                               dw_lay_valid_o,
  input  logic                               dw_lay_ready_i,
  output logic                               prm_valid_o,
  output cgn_seq_param_t                     prm_o,
  input  logic                               prm_ready_i
);

  localparam int unsigned A = Cfg.ArrayDim;
  localparam int unsigned LogA = $clog2(A);
  localparam int unsigned DivWidth = 16;
  localparam int unsigned StagingInt8 = Cfg.SpadBytes - Int8AreaBytes;
  localparam int unsigned ProdWidth = 24;
  localparam int unsigned SpanWidth = 16;
  localparam int unsigned TapWidth = 8;
  localparam int unsigned RegionWidth = SpadAddrWidth + 2;

  typedef enum logic [4:0] {
    SuIdle,
    SuFetch,
    SuWait,
    SuGeom,
    SuDivOut,
    SuDivBlk,
    SuDivLen,
    SuDivTaps,
    SuDivGroups,
    SuMulFirst,
    SuMulSecond,
    SuMulThird,
    SuMulFourth,
    SuMulFifth,
    SuMulSixth,
    SuAlias,
    SuHalf,
    SuDivReach,
    SuReachBlocks,
    SuReachPosts,
    SuPush
  } setup_state_e;

  setup_state_e                     state_q;
  logic         [   LayerWidth-1:0] layer_q;
  logic         [LayerCntWidth-1:0] layers_q;
  slot_id_t                         slot_q;
  ctx_id_t                          ctx_q;
  logic         [LayerSeqWidth-1:0] seq_q;
  dram_addr_t                       weight_addr_q;
  logic         [    StepWidth-1:0] t_in_q;
  logic                             div_run_q;
  logic                             lay_sent_q;
  logic                             dw_sent_q;
  logic                             prm_sent_q;
  logic         [ PostIdxWidth-1:0] post_cum_q;
  logic         [ PostIdxWidth-1:0] prev_post_base_q;

  // Regions of the previous layer
  logic                             prev_dwpw_q;
  logic                             prev_multi_q;
  spad_addr_t                       prev_dw_base_q;
  logic         [  RegionWidth-1:0] prev_half_q;
  logic         [  RegionWidth-1:0] prev_odd_base_q;
  spad_addr_t                       prev_in_base_q;
  logic         [  RegionWidth-1:0] prev_in_size_q;
  spad_addr_t                       prev_out_base_q;
  spad_addr_t                       prev_res_base_q;
  logic                             prev_residual_q;
  logic         [   CountWidth-1:0] prev_blk_len_q;
  logic         [    StepWidth-1:0] prev_n_blk_q;

  // Geometry working registers, the reserved bits of the record are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  cgn_layer_t                       rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             packed_q;
  logic         [RowBytesWidth-1:0] row_bytes_q;
  logic         [RowBytesWidth-1:0] in_row_bytes_q;
  logic         [  RegionWidth-1:0] in_size_q;
  logic         [     GroupWidth:0] n_cg_q;
  logic         [     GroupWidth:0] n_og_q;
  logic         [    StepWidth-1:0] t_out_q;
  logic         [    StepWidth-1:0] n_blk_q;
  logic         [   CountWidth-1:0] blk_len_q;
  logic         [           LogA:0] taps_per_group_q;
  logic         [  TapGroupWidth:0] n_jg_q;
  logic         [  StrideWidth-1:0] step_q;
  spad_addr_t                       limit_q;
  logic         [    SpanWidth-1:0] tap_span_q;
  logic         [    SpanWidth-1:0] blk_span_q;
  logic         [  OffsetWidth-1:0] pad_bytes_q;
  logic         [     TapWidth-1:0] taps_before_last_q;
  offset_t                          tap_stride_q;
  offset_t                          blk_stride_q;
  logic         [     TapWidth-1:0] taps_last_q;
  logic         [WinWidthWidth-1:0] width_full_q;
  logic                             dwpw_q;
  logic         [    StepWidth-1:0] last_t0_q;
  logic         [    StepWidth-1:0] last_count_q;
  spad_addr_t                       limit_block_q;
  spad_addr_t                       limit_tail_q;
  spad_addr_t                       half_bytes_q;
  logic         [WinWidthWidth-1:0] width_last_q;
  dram_addr_t                       tile_base_q;
  dram_addr_t                       param_addr_q;

  // Depthwise input dependences on the previous layer's posts
  logic         [ PostIdxWidth-1:0] layer_posts_q;
  logic         [              7:0] halo_span_q;
  logic         [              7:0] halo_q;
  cgn_halo_e                        halo_mode_q;
  logic         [    StepWidth-1:0] in_blk_q;
  logic         [    StepWidth-1:0] last_even_q;
  logic         [    StepWidth-1:0] last_odd_q;
  logic         [ PostIdxWidth-1:0] in_off_q;
  logic         [ PostIdxWidth-1:0] even_off_q;
  logic         [ PostIdxWidth-1:0] odd_off_q;
  logic         [ PostIdxWidth-1:0] in_need_q;
  logic         [ PostIdxWidth-1:0] half_even_q;
  logic         [ PostIdxWidth-1:0] half_odd_q;

  // Rows of the previous layer's output read by the first block
  logic         [    SpanWidth-1:0] tap_reach_q;
  logic         [    SpanWidth-1:0] reach_q;
  logic         [    StepWidth-1:0] reach_blocks_q;
  logic         [ PostIdxWidth-1:0] first_need_q;
  logic                             chained;
  logic                             in_place;

  // Depthwise halves against the previous layer's readers
  logic                             alias_all_q;
  logic                             even_on_even_q;
  logic                             even_on_odd_q;
  logic                             odd_on_even_q;
  logic                             odd_on_odd_q;
  logic         [ PostIdxWidth-1:0] end_even_q;
  logic         [ PostIdxWidth-1:0] end_odd_q;
  logic         [  RegionWidth-1:0] odd_base_q;
  logic         [  RegionWidth-1:0] even_base;
  logic         [  RegionWidth-1:0] half;
  logic         [  RegionWidth-1:0] both_halves;
  logic         [  RegionWidth-1:0] in_base;
  logic         [  RegionWidth-1:0] prev_even_base;
  logic         [  RegionWidth-1:0] prev_in_base;
  logic         [  RegionWidth-1:0] prev_out_base;
  logic         [  RegionWidth-1:0] prev_res_base;
  logic                             alias_in;
  logic                             alias_out;
  logic                             alias_res;
  logic                             alias_read;

  logic                             div_start;
  logic         [     DivWidth-1:0] div_num;
  logic         [     DivWidth-1:0] div_den;
  logic                             div_busy;
  logic                             div_done;
  // Quotients are at most one time step count wide
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     DivWidth-1:0] div_quot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             div_state;
  logic                             lay_fire;
  logic                             dw_fire;
  logic                             prm_fire;
  logic                             push_done;
  logic                             last_layer;

  assign last_layer = ({1'b0, layer_q} == layers_q - 1'b1);

  function automatic logic overlap(
      input logic [RegionWidth-1:0] a_base, input logic [RegionWidth-1:0] a_size,
      input logic [RegionWidth-1:0] b_base, input logic [RegionWidth-1:0] b_size);
    return (a_size != '0) && (b_size != '0) && (a_base < b_base + b_size)
        && (b_base < a_base + a_size);
  endfunction

  // A layer may start on part of the previous layer's output only when it
  // reads that output in place. Any other input waits for the whole layer,
  // because its rows need not follow the previous layer's blocks.
  assign in_place = (layer_q != '0) && (rec_q.in_base == prev_out_base_q);
  assign chained  = in_place && !dwpw_q;

  // Regions for the alias checks
  assign even_base = RegionWidth'(rec_q.dw_base);
  assign half = RegionWidth'(half_bytes_q);
  assign both_halves = RegionWidth'(half_bytes_q) << 1;
  assign in_base = RegionWidth'(rec_q.in_base);
  assign prev_even_base = RegionWidth'(prev_dw_base_q);
  assign prev_in_base = RegionWidth'(prev_in_base_q);
  assign prev_out_base = RegionWidth'(prev_out_base_q);
  assign prev_res_base = RegionWidth'(prev_res_base_q);

  assign alias_in = overlap(even_base, both_halves, prev_in_base, prev_in_size_q);
  assign alias_out = overlap(even_base, both_halves, prev_out_base, in_size_q);
  assign alias_res = prev_residual_q && overlap(even_base, both_halves, prev_res_base, in_size_q);
  assign alias_read = prev_dwpw_q && overlap(in_base, in_size_q, prev_even_base, prev_half_q << 1);

  // ---------------------------------------------------------------------------
  // Divider operands
  // ---------------------------------------------------------------------------
  always_comb begin
    div_num = '0;
    div_den = DivWidth'(1);
    unique case (state_q)
      SuDivOut: begin
        div_num = DivWidth'(t_in_q) + DivWidth'(rec_q.stride) - 1'b1;
        div_den = DivWidth'(rec_q.stride);
      end
      SuDivBlk: begin
        div_num = DivWidth'(t_out_q) + DivWidth'(Cfg.AccDepth - 1);
        div_den = DivWidth'(Cfg.AccDepth);
      end
      SuDivLen: begin
        div_num = DivWidth'(t_out_q) + DivWidth'(n_blk_q) - 1'b1;
        div_den = DivWidth'(n_blk_q);
      end
      SuDivTaps: begin
        div_num = DivWidth'(A);
        div_den = DivWidth'(rec_q.cin);
      end
      SuDivGroups: begin
        div_num = DivWidth'(rec_q.kernel) + DivWidth'(taps_per_group_q) - 1'b1;
        div_den = DivWidth'(taps_per_group_q);
      end
      SuDivReach: begin
        div_num = DivWidth'(reach_q);
        div_den = (prev_blk_len_q == '0) ? DivWidth'(1) : DivWidth'(prev_blk_len_q);
      end
      default: ;
    endcase
  end

  assign div_state = (state_q == SuDivOut) || (state_q == SuDivBlk) || (state_q == SuDivLen)
      || (state_q == SuDivTaps) || (state_q == SuDivGroups) || (state_q == SuDivReach);
  assign div_start = div_state && !div_run_q;

  cgn_seq_div #(
    .Width(DivWidth)
  ) u_div (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(div_start),
    .num_i  (div_num),
    .den_i  (div_den),
    .busy_o (div_busy),
    .done_o (div_done),
    .quot_o (div_quot)
  );

  // ---------------------------------------------------------------------------
  // Layer walk
  // ---------------------------------------------------------------------------
  assign lay_fire = lay_valid_o && lay_ready_i;
  assign dw_fire = dw_lay_valid_o && dw_lay_ready_i;
  assign prm_fire = prm_valid_o && prm_ready_i;
  assign push_done = (lay_sent_q || lay_fire) && (dw_sent_q || dw_fire || !dwpw_q)
      && (prm_sent_q || prm_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= SuIdle;
      layer_q          <= '0;
      layers_q         <= '0;
      slot_q           <= '0;
      ctx_q            <= '0;
      seq_q            <= '0;
      weight_addr_q    <= '0;
      t_in_q           <= '0;
      div_run_q        <= 1'b0;
      lay_sent_q       <= 1'b0;
      dw_sent_q        <= 1'b0;
      prm_sent_q       <= 1'b0;
      post_cum_q       <= '0;
      prev_post_base_q <= '0;
      prev_dwpw_q      <= 1'b0;
      prev_multi_q     <= 1'b0;
      prev_dw_base_q   <= '0;
      prev_half_q      <= '0;
      prev_odd_base_q  <= '0;
      prev_in_base_q   <= '0;
      prev_in_size_q   <= '0;
      prev_out_base_q  <= '0;
      prev_res_base_q  <= '0;
      prev_residual_q  <= 1'b0;
      prev_blk_len_q   <= '0;
      prev_n_blk_q     <= '0;
    end else begin
      if (div_start) begin
        div_run_q <= 1'b1;
      end else if (div_done) begin
        div_run_q <= 1'b0;
      end

      unique case (state_q)
        SuIdle: begin
          if (start_i) begin
            state_q       <= SuFetch;
            layer_q       <= '0;
            layers_q      <= layers_i;
            slot_q        <= slot_i;
            ctx_q         <= ctx_i;
            weight_addr_q <= weight_addr_i;
            t_in_q        <= StepWidth'(samples_i);
          end
        end
        SuFetch:       state_q <= SuWait;
        SuWait: begin
          if (prog_rsp_valid_i) begin
            state_q <= SuGeom;
          end
        end
        SuGeom:        state_q <= SuDivOut;
        SuDivOut: begin
          if (div_done) begin
            state_q <= SuDivBlk;
          end
        end
        SuDivBlk: begin
          if (div_done) begin
            state_q <= SuDivLen;
          end
        end
        SuDivLen: begin
          if (div_done) begin
            state_q <= SuDivTaps;
          end
        end
        SuDivTaps: begin
          if (div_done) begin
            state_q <= SuDivGroups;
          end
        end
        SuDivGroups: begin
          if (div_done) begin
            state_q <= SuMulFirst;
          end
        end
        SuMulFirst:    state_q <= SuMulSecond;
        SuMulSecond:   state_q <= SuMulThird;
        SuMulThird:    state_q <= SuMulFourth;
        SuMulFourth:   state_q <= SuMulFifth;
        SuMulFifth:    state_q <= SuMulSixth;
        SuMulSixth:    state_q <= SuAlias;
        SuAlias:       state_q <= SuHalf;
        SuHalf:        state_q <= SuDivReach;
        SuDivReach: begin
          if (div_done) begin
            state_q <= SuReachBlocks;
          end
        end
        SuReachBlocks: state_q <= SuReachPosts;
        SuReachPosts:  state_q <= SuPush;
        SuPush: begin
          if (lay_fire) begin
            lay_sent_q <= 1'b1;
          end
          if (dw_fire) begin
            dw_sent_q <= 1'b1;
          end
          if (prm_fire) begin
            prm_sent_q <= 1'b1;
          end
          if (push_done) begin
            lay_sent_q       <= 1'b0;
            dw_sent_q        <= 1'b0;
            prm_sent_q       <= 1'b0;
            prev_post_base_q <= post_cum_q;
            post_cum_q       <= post_cum_q + layer_posts_q;
            prev_dwpw_q      <= dwpw_q;
            prev_multi_q     <= (n_blk_q > StepWidth'(1));
            prev_dw_base_q   <= rec_q.dw_base;
            prev_half_q      <= dwpw_q ? RegionWidth'(half_bytes_q) : '0;
            prev_odd_base_q  <= odd_base_q;
            prev_in_base_q   <= lay_o.dw_in_base;
            prev_in_size_q   <= in_size_q;
            prev_out_base_q  <= rec_q.out_base;
            prev_res_base_q  <= rec_q.res_base;
            prev_residual_q  <= rec_q.residual;
            prev_blk_len_q   <= blk_len_q;
            prev_n_blk_q     <= n_blk_q;
            t_in_q           <= t_out_q;
            layer_q          <= layer_q + 1'b1;
            seq_q            <= seq_q + 1'b1;
            state_q          <= last_layer ? SuIdle : SuFetch;
          end
        end
        default:       state_q <= SuIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Geometry data path
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SuWait: begin
        rec_q <= prog_rsp_i;
      end
      SuGeom: begin
        packed_q <= (rec_q.cin < ChanWidth'(A));
        dwpw_q <= (rec_q.op == OpDwpw);
        n_og_q       <= (GroupWidth + 1)'(((ChanWidth + 1)'(rec_q.cout) + (ChanWidth + 1)'(A - 1)) >> LogA);
        tile_base_q <= weight_addr_q + dram_addr_t'(rec_q.tile_off);
        param_addr_q <= weight_addr_q + dram_addr_t'(rec_q.param_off);
        n_cg_q <= (GroupWidth + 1)'(((ChanWidth + 1)'(rec_q.cin) + (ChanWidth + 1)'(A - 1)) >> LogA);
        in_row_bytes_q <= (rec_q.cin < ChanWidth'(A)) ? RowBytesWidth'(rec_q.cin)
                                                      : RowBytesWidth'(
            (((ChanWidth + 1)'(rec_q.cin) + (ChanWidth + 1)'(A - 1)) >> LogA) << LogA);
        // The depthwise region has whole words per step even for narrow maps
        if (rec_q.cin < ChanWidth'(A) && rec_q.op != OpDwpw) begin
          row_bytes_q <= RowBytesWidth'(rec_q.cin);
        end else begin
          row_bytes_q <= RowBytesWidth'((((ChanWidth + 1)'(rec_q.cin) + (ChanWidth + 1)'(A - 1)) >> LogA) << LogA);
        end
      end
      SuDivOut: begin
        t_out_q <= StepWidth'(div_quot);
      end
      SuDivBlk: begin
        n_blk_q <= StepWidth'(div_quot);
      end
      SuDivLen: begin
        blk_len_q <= CountWidth'(div_quot);
      end
      SuDivTaps: begin
        if (packed_q && rec_q.dilation == 4'd1) begin
          taps_per_group_q <= (LogA + 1)'(div_quot);
        end else begin
          taps_per_group_q <= (LogA + 1)'(1);
        end
      end
      SuDivGroups: begin
        n_jg_q <= (TapGroupWidth + 1)'(div_quot);
      end
      SuMulFirst: begin
        step_q <= StrideWidth'(rec_q.stride) * StrideWidth'(row_bytes_q);
        limit_q <= SpadAddrWidth'(ProdWidth'(t_in_q) * ProdWidth'(row_bytes_q));
        in_size_q <= RegionWidth'(ProdWidth'(t_in_q) * ProdWidth'(in_row_bytes_q));
        tap_span_q <= SpanWidth'(taps_per_group_q) * SpanWidth'(rec_q.dilation);
        blk_span_q <= SpanWidth'(blk_len_q) * SpanWidth'(rec_q.stride);
        pad_bytes_q <= OffsetWidth'(rec_q.pad) * OffsetWidth'(row_bytes_q);
        taps_before_last_q <= TapWidth'(n_jg_q - 1'b1) * TapWidth'(taps_per_group_q);
        width_full_q       <= packed_q ? WinWidthWidth'(ProdWidth'(taps_per_group_q) * ProdWidth'(rec_q.cin))
                                       : WinWidthWidth'(A);
        last_t0_q <= StepWidth'(ProdWidth'(n_blk_q - 1'b1) * ProdWidth'(blk_len_q));
        limit_block_q <= SpadAddrWidth'(ProdWidth'(blk_len_q) * ProdWidth'(row_bytes_q));
        half_bytes_q <= SpadAddrWidth'(ProdWidth'(Cfg.AccDepth) * ProdWidth'(row_bytes_q));
        layer_posts_q <= PostIdxWidth'(ProdWidth'(n_blk_q) * ProdWidth'(n_og_q));
        halo_span_q <= 8'(rec_q.dw_kernel - 1'b1) * 8'(rec_q.dw_dilation);
        tap_reach_q <= SpanWidth'(rec_q.kernel - 1'b1) * SpanWidth'(rec_q.dilation);
      end
      SuMulSecond: begin
        tap_stride_q <= offset_t'(OffsetWidth'(tap_span_q) * OffsetWidth'(row_bytes_q));
        blk_stride_q <= offset_t'(OffsetWidth'(blk_span_q) * OffsetWidth'(row_bytes_q));
        taps_last_q  <= TapWidth'(rec_q.kernel) - taps_before_last_q;
        last_count_q <= t_out_q - last_t0_q;
        odd_base_q   <= RegionWidth'(rec_q.dw_base) + RegionWidth'(half_bytes_q);
        reach_q      <= blk_span_q - SpanWidth'(rec_q.stride) + tap_reach_q - SpanWidth'(rec_q.pad);
        halo_q       <= (halo_span_q > rec_q.dw_pad) ? halo_span_q - rec_q.dw_pad : '0;
      end
      SuMulThird: begin
        if (reach_q >= SpanWidth'(t_in_q)) begin
          reach_q <= SpanWidth'(t_in_q) - 1'b1;
        end
        width_last_q <= packed_q ? WinWidthWidth'(ProdWidth'(taps_last_q) * ProdWidth'(rec_q.cin))
                                 : WinWidthWidth'(A);
        limit_tail_q <= SpadAddrWidth'(ProdWidth'(last_count_q) * ProdWidth'(row_bytes_q));
        if (halo_q == '0) begin
          halo_mode_q <= HaloNone;
        end else if (StepWidth'(halo_q) <= StepWidth'(blk_len_q)) begin
          halo_mode_q <= HaloNext;
        end else begin
          halo_mode_q <= HaloAll;
        end
      end
      SuMulFourth: begin
        unique case (halo_mode_q)
          HaloNone: in_blk_q <= '0;
          HaloNext: in_blk_q <= (n_blk_q > StepWidth'(1)) ? StepWidth'(1) : '0;
          default:  in_blk_q <= n_blk_q - 1'b1;
        endcase
        last_even_q <= n_blk_q[0] ? n_blk_q - 1'b1 : n_blk_q - StepWidth'(2);
        last_odd_q  <= n_blk_q[0] ? n_blk_q - StepWidth'(2) : n_blk_q - 1'b1;
      end
      SuMulFifth: begin
        in_off_q   <= PostIdxWidth'(ProdWidth'(in_blk_q) * ProdWidth'(n_cg_q));
        even_off_q <= PostIdxWidth'(ProdWidth'(last_even_q + 1'b1) * ProdWidth'(n_cg_q));
        odd_off_q  <= PostIdxWidth'(ProdWidth'(last_odd_q + 1'b1) * ProdWidth'(n_cg_q));
      end
      SuMulSixth: begin
        in_need_q  <= in_place ? prev_post_base_q + in_off_q + 1'b1 : post_cum_q;
        end_even_q <= prev_post_base_q + even_off_q;
        end_odd_q  <= prev_post_base_q + odd_off_q;
      end
      // Each half against the previous layer's halves, and both halves
      // against the regions the previous layer's passes, depthwise commands
      // and posts still use
      SuAlias: begin
        even_on_even_q <= prev_dwpw_q && overlap(even_base, half, prev_even_base, prev_half_q);
        even_on_odd_q <= prev_dwpw_q && prev_multi_q && overlap(
            even_base, half, prev_odd_base_q, prev_half_q
        );
        odd_on_even_q <= prev_dwpw_q && overlap(odd_base_q, half, prev_even_base, prev_half_q);
        odd_on_odd_q <= prev_dwpw_q && prev_multi_q && overlap(
            odd_base_q, half, prev_odd_base_q, prev_half_q
        );
        alias_all_q <= alias_in || alias_out || alias_res || alias_read;
      end
      // A half waits for the last previous block that reads it, or for the
      // whole previous layer when the regions alias in any other way
      SuHalf: begin
        if (layer_q == '0 || !dwpw_q) begin
          half_even_q <= in_need_q;
          half_odd_q  <= in_need_q;
        end else begin
          if (alias_all_q || (even_on_even_q && even_on_odd_q)) begin
            half_even_q <= post_cum_q;
          end else if (even_on_even_q) begin
            half_even_q <= end_even_q;
          end else if (even_on_odd_q) begin
            half_even_q <= end_odd_q;
          end else begin
            half_even_q <= in_need_q;
          end
          if (n_blk_q == StepWidth'(1)) begin
            half_odd_q <= in_need_q;
          end else if (alias_all_q || (odd_on_even_q && odd_on_odd_q)) begin
            half_odd_q <= post_cum_q;
          end else if (odd_on_even_q) begin
            half_odd_q <= end_even_q;
          end else if (odd_on_odd_q) begin
            half_odd_q <= end_odd_q;
          end else begin
            half_odd_q <= in_need_q;
          end
        end
      end
      // The first block of a convolution reads the previous layer's output up
      // to row reach, so it waits for the posts of the blocks up to that row
      SuDivReach: begin
        reach_blocks_q <= (StepWidth'(div_quot) < prev_n_blk_q) ? StepWidth'(div_quot) + 1'b1
                                                                 : prev_n_blk_q;
      end
      SuReachPosts: begin
        first_need_q <= chained ? prev_post_base_q
            + PostIdxWidth'(ProdWidth'(reach_blocks_q) * ProdWidth'(n_cg_q)) : post_cum_q;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign busy_o           = (state_q != SuIdle);
  assign prog_req_valid_o = (state_q == SuFetch);
  assign prog_req_slot_o  = slot_q;
  assign prog_req_layer_o = layer_q;

  assign lay_valid_o      = (state_q == SuPush) && !lay_sent_q;
  assign dw_lay_valid_o   = (state_q == SuPush) && dwpw_q && !dw_sent_q;
  assign prm_valid_o      = (state_q == SuPush) && !prm_sent_q;

  always_comb begin
    lay_o             = '0;
    lay_o.ctx         = ctx_q;
    lay_o.layer       = layer_q;
    lay_o.seq         = seq_q;
    lay_o.final_layer = last_layer;
    lay_o.perf_class.strided   = (rec_q.stride > 3'd1);
    lay_o.perf_class.pointwise = (rec_q.op == OpDwpw) || (rec_q.kernel == 4'd1);
    lay_o.dwpw           = dwpw_q;
    lay_o.dw_in_base     = (layer_q == '0) ? SpadAddrWidth'(StagingInt8) : rec_q.in_base;
    lay_o.in_base        = dwpw_q ? rec_q.dw_base : lay_o.dw_in_base;
    lay_o.half_bytes     = dwpw_q ? half_bytes_q : '0;
    lay_o.out_base       = rec_q.out_base;
    lay_o.res_base       = rec_q.res_base;
    lay_o.cout           = rec_q.cout;
    lay_o.act            = rec_q.act;
    lay_o.residual       = rec_q.residual;
    lay_o.t_out          = t_out_q;
    lay_o.blk_len        = blk_len_q;
    lay_o.blk_last       = n_blk_q - 1'b1;
    lay_o.og_last        = GroupWidth'(n_og_q - 1'b1);
    lay_o.cg_last        = GroupWidth'(n_cg_q - 1'b1);
    lay_o.jg_last        = TapGroupWidth'(n_jg_q - 1'b1);
    lay_o.blk_base       = dwpw_q ? '0 : -offset_t'(pad_bytes_q);
    lay_o.blk_stride     = dwpw_q ? '0 : blk_stride_q;
    lay_o.tap_stride     = tap_stride_q;
    lay_o.step           = step_q;
    lay_o.limit          = dwpw_q ? limit_block_q : limit_q;
    lay_o.limit_last     = dwpw_q ? limit_tail_q : limit_q;
    lay_o.width_full     = width_full_q;
    lay_o.width_last     = width_last_q;
    lay_o.tile_base      = tile_base_q;
    lay_o.t_in           = t_in_q;
    lay_o.cin            = rec_q.cin;
    lay_o.dw_kernel      = rec_q.dw_kernel;
    lay_o.dw_dilation    = rec_q.dw_dilation;
    lay_o.dw_pad         = rec_q.dw_pad;
    lay_o.halo           = halo_mode_q;
    lay_o.in_fixed       = (layer_q == '0);
    lay_o.in_held        = !in_place;
    lay_o.in_blk         = in_blk_q;
    lay_o.post_base      = post_cum_q;
    lay_o.first_need     = first_need_q;
    lay_o.in_need        = in_need_q;
    lay_o.half_need_even = half_even_q;
    lay_o.half_need_odd  = half_odd_q;
  end

  assign prm_o.addr = param_addr_q;
  assign prm_o.seq  = seq_q;
  assign prm_o.ctx  = ctx_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (A == (1 << LogA))
    else $fatal(1, "cgn_seq_setup needs a power-of-two ArrayDim");
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SuIdle);

  a_lay_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lay_valid_o && !lay_ready_i |=> lay_valid_o && $stable(
      lay_o
  ));

  a_dwpw_pointwise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SuGeom && rec_q.op == OpDwpw |-> rec_q.stride == 3'd1 && rec_q.kernel == 4'd1
        && rec_q.pad == '0);

  a_prm_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prm_valid_o && !prm_ready_i |=> prm_valid_o && $stable(
      prm_o
  ));

  a_stride_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SuGeom |-> rec_q.stride != '0 && rec_q.kernel != '0 && rec_q.cin != '0);

  a_div_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);
`endif

endmodule
