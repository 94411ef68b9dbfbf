// =============================================================================
// cgn_mtab_check.sv
// Layer program field, region and weight image checks
// =============================================================================

module cgn_mtab_check
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        start_i,
  input  logic        hdr_valid_i,
  // Bits 4:0 are checked with the header
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [31:0] weight_bytes_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        rec_valid_i,
  input  cgn_layer_t  rec_i,
  input  logic        rec_first_i,
  input  logic        rec_last_i,
  output logic        busy_o,
  output logic        ok_o,
  output sample_cnt_t max_samples_o
);

  localparam int unsigned ArrayDim = Cfg.ArrayDim;
  localparam int unsigned WordShift = $clog2(ArrayDim);
  localparam int unsigned StagingBase = Cfg.SpadBytes - Int8AreaBytes - Cfg.RawAreas * RawAreaBytes;
  localparam int unsigned SizeWidth = 24;
  localparam int unsigned StepWidth = 14;
  localparam int unsigned RowWidth = 10;
  localparam int unsigned RecipShift = 17;
  localparam int unsigned RecipWidth = 18;
  localparam int unsigned ProdMax = (1 << SampleWidth) - 1;
  localparam int unsigned MaxStride = 6;
  localparam int unsigned MaxDilation = 8;
  localparam int unsigned MaxChannels = 256;
  localparam int unsigned HeadClasses = NumClasses;
  localparam int unsigned MaxKernel = 15;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned ImageBeatWidth = 32 - BeatShift;
  localparam int unsigned ParamBeats = 8448 / BeatBytes;
  localparam int unsigned TileBeatShift = 2 * WordShift - BeatShift;
  localparam int unsigned GroupWidth = 10 - WordShift;
  localparam int unsigned TileWidth = 4 + 2 * GroupWidth;

  typedef logic [StepWidth-1:0] step_t;
  typedef logic [SizeWidth-1:0] size_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [ImageBeatWidth:0] image_beat_t;
  typedef logic [TileWidth-1:0] tiles_t;

  // ceil(2^17 / s), exact for the step counts used here
  function automatic logic [RecipWidth-1:0] recip(logic [2:0] stride);
    unique case (stride)
      3'd2:    return RecipWidth'(65536);
      3'd3:    return RecipWidth'(43691);
      3'd4:    return RecipWidth'(32768);
      3'd5:    return RecipWidth'(26215);
      3'd6:    return RecipWidth'(21846);
      default: return RecipWidth'(131072);
    endcase
  endfunction

  function automatic row_t row_bytes(logic [8:0] channels);
    if (channels >= 9'(ArrayDim)) begin
      return row_t'(((channels + 9'(ArrayDim - 1)) >> WordShift) << WordShift);
    end
    return row_t'(channels);
  endfunction

  // Depthwise regions keep whole words per step at every width
  function automatic row_t word_row(row_t bytes);
    return ((bytes + row_t'(ArrayDim - 1)) >> WordShift) << WordShift;
  endfunction

  // One time block uses only the first depthwise half
  function automatic step_t dw_steps(step_t steps_in);
    return (steps_in <= step_t'(Cfg.AccDepth)) ? steps_in : step_t'(2 * Cfg.AccDepth);
  endfunction

  function automatic logic aligned(logic [WordShift-1:0] base_low);
    return (base_low == '0);
  endfunction

  function automatic group_t groups(logic [8:0] channels);
    return group_t'(({1'b0, channels} + 10'(ArrayDim - 1)) >> WordShift);
  endfunction

  // Taps that share a row group, floor(A / cin) for narrow maps, held at the
  // longest kernel because a group count of 1 follows from either value
  function automatic logic [4*ArrayDim-1:0] taps_table();
    logic [4*ArrayDim-1:0] entries = '0;
    for (int c = 0; c < ArrayDim; c++) begin
      entries[4*c+:4] = 4'((c == 0 || ArrayDim / c > MaxKernel) ? MaxKernel : ArrayDim / c);
    end
    return entries;
  endfunction

  // ceil(kernel / taps), indexed by {taps, kernel}
  function automatic logic [4*256-1:0] tap_groups_table();
    logic [4*256-1:0] entries = '0;
    for (int p = 1; p < 16; p++) begin
      for (int k = 0; k < 16; k++) begin
        entries[4*(16*p+k)+:4] = 4'((k + p - 1) / p);
      end
    end
    return entries;
  endfunction

  localparam logic [4*ArrayDim-1:0] TapsTable = taps_table();
  localparam logic [4*256-1:0] TapGroupsTable = tap_groups_table();

  // ---------------------------------------------------------------------------
  // Weight image size from the header
  // ---------------------------------------------------------------------------
  // Offsets and sizes are compared in whole beats. This is exact, because an offset
  // or a size with any of bits 4:0 set is refused by its alignment rule.
  image_beat_t weight_beats_q;

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      weight_beats_q <= image_beat_t'(weight_bytes_i[31:BeatShift]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: fields, chain and alignment
  // ---------------------------------------------------------------------------
  logic        fields_ok;
  logic        is_dwpw;
  logic  [7:0] pad_limit;
  logic  [7:0] dw_pad_limit;
  logic  [8:0] cout_prev_q;
  step_t       steps_q;
  logic  [3:0] taps;

  assign is_dwpw      = (rec_i.op == OpDwpw);
  assign pad_limit    = (8'(rec_i.kernel) - 8'd1) * 8'(rec_i.dilation);
  assign dw_pad_limit = (8'(rec_i.dw_kernel) - 8'd1) * 8'(rec_i.dw_dilation);

  // Dilated and wide maps give each tap its own row groups
  assign taps = (rec_i.cin < 9'(ArrayDim) && rec_i.dilation == 4'd1) ?
      TapsTable[4*rec_i.cin[WordShift-1:0]+:4] : 4'd1;

  always_comb begin
    fields_ok = 1'b1;

    // ranges
    if (rec_i.reserved != '0) fields_ok = 1'b0;
    if (rec_i.op != OpConv && rec_i.op != OpDwpw) fields_ok = 1'b0;
    if (rec_i.act != ActNone && rec_i.act != ActRelu && rec_i.act != ActTable) fields_ok = 1'b0;
    if (rec_i.kernel == '0) fields_ok = 1'b0;
    if (rec_i.stride == '0 || rec_i.stride > 3'(MaxStride)) fields_ok = 1'b0;
    if (rec_i.dilation == '0 || rec_i.dilation > 4'(MaxDilation)) fields_ok = 1'b0;
    if (rec_i.cin == '0 || rec_i.cin > 9'(MaxChannels)) fields_ok = 1'b0;
    if (rec_i.cout == '0 || rec_i.cout > 9'(MaxChannels)) fields_ok = 1'b0;
    if (rec_i.pad > pad_limit) fields_ok = 1'b0;

    // chain of channel counts
    if (rec_first_i && rec_i.cin != 9'd1) fields_ok = 1'b0;
    if (!rec_first_i && rec_i.cin != cout_prev_q) fields_ok = 1'b0;
    if (rec_last_i && rec_i.cout != 9'(HeadClasses)) fields_ok = 1'b0;

    // depthwise then pointwise
    if (is_dwpw) begin
      if (rec_i.dw_kernel == '0) fields_ok = 1'b0;
      if (rec_i.dw_dilation == '0 || rec_i.dw_dilation > 4'(MaxDilation)) fields_ok = 1'b0;
      if (rec_i.dw_pad > dw_pad_limit) fields_ok = 1'b0;
      if (rec_i.kernel != 4'd1 || rec_i.stride != 3'd1) fields_ok = 1'b0;
      if (rec_i.dilation != 4'd1 || rec_i.pad != '0) fields_ok = 1'b0;
    end
    if (rec_i.residual && rec_i.cout < 9'(ArrayDim)) fields_ok = 1'b0;

    // region alignment
    if (!rec_first_i && !aligned(rec_i.in_base[WordShift-1:0])) fields_ok = 1'b0;
    if (!rec_last_i && !aligned(rec_i.out_base[WordShift-1:0])) fields_ok = 1'b0;
    if (!rec_last_i && rec_i.residual && !aligned(rec_i.res_base[WordShift-1:0])) fields_ok = 1'b0;
    if (is_dwpw && !aligned(rec_i.dw_base[WordShift-1:0])) fields_ok = 1'b0;

    // weight image offsets
    if (rec_i.param_off[BeatShift-1:0] != '0) fields_ok = 1'b0;
    if (rec_i.tile_off[BeatShift-1:0] != '0) fields_ok = 1'b0;
  end

  logic         a_valid_q;
  logic         a_ok_q;
  logic         a_need_in_q;
  logic         a_need_out_q;
  logic         a_need_res_q;
  logic         a_need_dw_q;
  logic  [19:0] a_in_base_q;
  logic  [19:0] a_out_base_q;
  logic  [19:0] a_res_base_q;
  logic  [19:0] a_dw_base_q;
  row_t         a_in_row_q;
  row_t         a_out_row_q;
  logic  [ 2:0] a_stride_q;
  step_t        a_steps_in_q;
  step_t        a_rounded_q;
  image_beat_t  a_param_end_q;
  image_beat_t  a_tile_off_q;
  group_t       a_in_groups_q;
  group_t       a_out_groups_q;
  logic  [ 3:0] a_kernel_q;
  logic  [ 3:0] a_taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q   <= 1'b0;
      cout_prev_q <= '0;
    end else begin
      a_valid_q <= rec_valid_i;
      if (rec_valid_i) begin
        cout_prev_q <= rec_i.cout;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i) begin
      a_ok_q         <= fields_ok;
      a_need_in_q    <= !rec_first_i;
      a_need_out_q   <= !rec_last_i;
      a_need_res_q   <= !rec_last_i && rec_i.residual;
      a_need_dw_q    <= is_dwpw;
      a_in_base_q    <= rec_i.in_base;
      a_out_base_q   <= rec_i.out_base;
      a_res_base_q   <= rec_i.res_base;
      a_dw_base_q    <= rec_i.dw_base;
      a_in_row_q     <= row_bytes(rec_i.cin);
      a_out_row_q    <= row_bytes(rec_i.cout);
      a_stride_q     <= rec_i.stride;
      a_steps_in_q   <= steps_q;
      a_rounded_q    <= steps_q + step_t'(rec_i.stride) - step_t'(1);
      a_param_end_q  <= image_beat_t'(rec_i.param_off[31:BeatShift]) + image_beat_t'(ParamBeats);
      a_tile_off_q   <= image_beat_t'(rec_i.tile_off[31:BeatShift]);
      a_in_groups_q  <= groups(rec_i.cin);
      a_out_groups_q <= groups(rec_i.cout);
      a_kernel_q     <= rec_i.kernel;
      a_taps_q       <= taps;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: output length, stride product and parameter block
  // ---------------------------------------------------------------------------
  logic  [StepWidth+RecipWidth-1:0] quotient_full;
  step_t                            steps_out;
  logic  [         SampleWidth+2:0] prod_next;
  logic  [         SampleWidth-1:0] prod_q;
  logic                             param_fits;

  assign quotient_full = a_rounded_q * recip(a_stride_q);
  assign steps_out     = step_t'(quotient_full >> RecipShift);
  assign prod_next     = prod_q * a_stride_q;
  assign param_fits    = (a_param_end_q <= weight_beats_q);

  logic         b_valid_q;
  logic         b_ok_q;
  logic         b_need_in_q;
  logic         b_need_out_q;
  logic         b_need_res_q;
  logic         b_need_dw_q;
  logic  [19:0] b_in_base_q;
  logic  [19:0] b_out_base_q;
  logic  [19:0] b_res_base_q;
  logic  [19:0] b_dw_base_q;
  row_t         b_in_row_q;
  row_t         b_out_row_q;
  step_t        b_steps_in_q;
  step_t        b_steps_out_q;
  image_beat_t  b_tile_off_q;
  tiles_t       b_groups_q;
  logic  [ 3:0] b_tap_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      steps_q   <= step_t'(Cfg.MaxSamples);
      prod_q    <= SampleWidth'(1);
    end else if (start_i) begin
      b_valid_q <= 1'b0;
      steps_q   <= step_t'(Cfg.MaxSamples);
      prod_q    <= SampleWidth'(1);
    end else begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        steps_q <= steps_out;
        prod_q  <= (prod_next > (SampleWidth + 3)'(ProdMax)) ? SampleWidth'(ProdMax)
                                                              : SampleWidth'(prod_next);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_ok_q         <= a_ok_q && param_fits;
      b_need_in_q    <= a_need_in_q;
      b_need_out_q   <= a_need_out_q;
      b_need_res_q   <= a_need_res_q;
      b_need_dw_q    <= a_need_dw_q;
      b_in_base_q    <= a_in_base_q;
      b_out_base_q   <= a_out_base_q;
      b_res_base_q   <= a_res_base_q;
      b_dw_base_q    <= a_dw_base_q;
      b_in_row_q     <= a_in_row_q;
      b_out_row_q    <= a_out_row_q;
      b_steps_in_q   <= a_steps_in_q;
      b_steps_out_q  <= steps_out;
      b_tile_off_q   <= a_tile_off_q;
      b_groups_q     <= tiles_t'(a_in_groups_q) * tiles_t'(a_out_groups_q);
      b_tap_groups_q <= TapGroupsTable[4*{a_taps_q, a_kernel_q}+:4];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: region sizes and tile count
  // ---------------------------------------------------------------------------
  logic         c_valid_q;
  logic         c_ok_q;
  logic         c_need_in_q;
  logic         c_need_out_q;
  logic         c_need_res_q;
  logic         c_need_dw_q;
  logic  [19:0] c_in_base_q;
  logic  [19:0] c_out_base_q;
  logic  [19:0] c_res_base_q;
  logic  [19:0] c_dw_base_q;
  size_t        c_in_size_q;
  size_t        c_out_size_q;
  size_t        c_dw_size_q;
  image_beat_t  c_tile_off_q;
  tiles_t       c_tiles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (start_i) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_ok_q       <= b_ok_q;
      c_need_in_q  <= b_need_in_q;
      c_need_out_q <= b_need_out_q;
      c_need_res_q <= b_need_res_q;
      c_need_dw_q  <= b_need_dw_q;
      c_in_base_q  <= b_in_base_q;
      c_out_base_q <= b_out_base_q;
      c_res_base_q <= b_res_base_q;
      c_dw_base_q  <= b_dw_base_q;
      c_in_size_q  <= size_t'(b_in_row_q * b_steps_in_q);
      c_out_size_q <= size_t'(b_out_row_q * b_steps_out_q);
      c_dw_size_q  <= size_t'(word_row(b_in_row_q) * dw_steps(b_steps_in_q));
      c_tile_off_q <= b_tile_off_q;
      c_tiles_q    <= tiles_t'(b_tap_groups_q) * b_groups_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: regions apart and below the staging area, tiles in the image
  // ---------------------------------------------------------------------------
  // The sums cannot wrap, because a row is at most 512 bytes and a region at most
  // MaxSamples steps long.
  size_t in_end;
  size_t out_end;
  size_t res_end;
  size_t dw_end;

  assign in_end  = size_t'(c_in_base_q) + c_in_size_q;
  assign out_end = size_t'(c_out_base_q) + c_out_size_q;
  assign res_end = size_t'(c_res_base_q) + c_out_size_q;
  assign dw_end  = size_t'(c_dw_base_q) + c_dw_size_q;

  function automatic logic overlap(logic [19:0] base_a, size_t end_a, logic [19:0] base_b,
                                   size_t end_b);
    return (size_t'(base_a) < end_b) && (size_t'(base_b) < end_a);
  endfunction

  image_beat_t tile_end;
  logic        tiles_fit;

  assign tile_end  = c_tile_off_q + (image_beat_t'(c_tiles_q) << TileBeatShift);
  assign tiles_fit = (tile_end <= weight_beats_q);

  logic regions_ok;
  logic ok_q;

  always_comb begin
    regions_ok = 1'b1;

    // staging area
    if (c_need_in_q && in_end > size_t'(StagingBase)) regions_ok = 1'b0;
    if (c_need_out_q && out_end > size_t'(StagingBase)) regions_ok = 1'b0;
    if (c_need_res_q && res_end > size_t'(StagingBase)) regions_ok = 1'b0;
    if (c_need_dw_q && dw_end > size_t'(StagingBase)) regions_ok = 1'b0;

    // overlaps within the layer
    if (c_need_out_q && c_need_in_q && overlap(c_out_base_q, out_end, c_in_base_q, in_end)) begin
      regions_ok = 1'b0;
    end
    if (c_need_out_q && c_need_res_q && overlap(c_out_base_q, out_end, c_res_base_q, res_end)) begin
      regions_ok = 1'b0;
    end
    if (c_need_out_q && c_need_dw_q && overlap(c_out_base_q, out_end, c_dw_base_q, dw_end)) begin
      regions_ok = 1'b0;
    end
    if (c_need_dw_q && c_need_in_q && overlap(c_dw_base_q, dw_end, c_in_base_q, in_end)) begin
      regions_ok = 1'b0;
    end
    if (c_need_dw_q && c_need_res_q && overlap(c_dw_base_q, dw_end, c_res_base_q, res_end)) begin
      regions_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_q <= 1'b1;
    end else if (start_i) begin
      ok_q <= 1'b1;
    end else if (c_valid_q) begin
      ok_q <= ok_q && c_ok_q && regions_ok && tiles_fit;
    end
  end

  // ---------------------------------------------------------------------------
  // Largest chunk
  // ---------------------------------------------------------------------------
  localparam int unsigned CapWidth = SampleWidth + FrameWidth;

  logic        [CapWidth-1:0] frame_cap;
  sample_cnt_t                max_samples_q;

  assign frame_cap = CapWidth'(prod_q) * CapWidth'(Cfg.MaxFrames);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_samples_q <= '0;
    end else begin
      max_samples_q <= (frame_cap < CapWidth'(Cfg.MaxSamples)) ? sample_cnt_t'(frame_cap)
                                                                : sample_cnt_t'(Cfg.MaxSamples);
    end
  end

  assign busy_o        = rec_valid_i || a_valid_q || b_valid_q || c_valid_q;
  assign ok_o          = ok_q;
  assign max_samples_o = max_samples_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((1 << WordShift) == ArrayDim)
    else $fatal(1, "cgn_mtab_check needs a power-of-two array size");
    assert (Cfg.MaxSamples < (1 << SampleWidth))
    else $fatal(1, "cgn_mtab_check sample count too wide");
  end

  // The length chain needs one free cycle between records
  a_record_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |=> !rec_valid_i);
  a_quotient :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_valid_q && a_stride_q inside {[3'd1 : 3'(MaxStride)]} |->
      32'(steps_out) * 32'(a_stride_q) <= 32'(a_rounded_q) &&
      32'(steps_out + 1'b1) * 32'(a_stride_q) > 32'(a_rounded_q));
`endif

endmodule
