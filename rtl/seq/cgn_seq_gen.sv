// =============================================================================
// cgn_seq_gen.sv
// Block, output group and row group loop nest
// =============================================================================

module cgn_seq_gen
  import cgn_pkg::*;
  import cgn_seq_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
  parameter int unsigned TileDepth = 2,
  parameter int unsigned CmdDepth  = 4
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           lay_valid_i,
  input  cgn_seq_layer_t lay_i,
  output logic           lay_ready_o,
  output logic           final_start_o,
  output logic           busy_o,
  output logic           tile_valid_o,
  output cgn_dma_req_t   tile_o,
  input  logic           tile_ready_i,
  output logic           win_valid_o,
  output cgn_seq_win_t   win_o,
  input  logic           win_ready_i,
  output logic           pass_valid_o,
  output cgn_seq_pass_t  pass_o,
  input  logic           pass_ready_i,
  output logic           post_valid_o,
  output cgn_seq_post_t  post_o,
  input  logic           post_ready_i
);

  localparam int unsigned A = Cfg.ArrayDim;
  localparam int unsigned TileBytes = A * A;
  localparam int unsigned TileBeats = TileBytes / BeatBytes;

  typedef enum logic {
    GenIdle,
    GenRun
  } gen_state_e;

  gen_state_e                         state_q;
  // The depthwise fields of the layer are read by the depthwise loop only
  /* verilator lint_off UNUSEDSIGNAL */
  cgn_seq_layer_t                     lay_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    StepWidth-1:0] blk_q;
  logic           [   GroupWidth-1:0] og_q;
  logic           [   GroupWidth-1:0] cg_q;
  logic           [TapGroupWidth-1:0] jg_q;
  logic           [    StepWidth-1:0] t0_q;
  logic           [    StepWidth-1:0] left_q;
  offset_t                            blk_base_q;
  offset_t                            tap_off_q;
  offset_t                            rg_off_q;
  dram_addr_t                         tile_addr_q;
  logic                               first_q;
  logic           [   DwCntWidth-1:0] dw_cum_q;

  logic                               last_cg;
  logic                               last_jg;
  logic                               last_og;
  logic                               last_blk;
  logic                               last_rg;
  logic                               room;
  logic                               advance;
  logic                               load;
  logic           [   CountWidth-1:0] count;
  logic                               group_first;
  logic                               block_first;
  logic           [   DwCntWidth-1:0] dw_groups;

  logic                               tile_in_ready;
  logic                               win_in_ready;
  logic                               pass_in_ready;
  logic                               post_in_ready;
  cgn_dma_req_t                       tile_entry;
  cgn_seq_win_t                       win_entry;
  cgn_seq_pass_t                      pass_entry;
  cgn_seq_post_t                      post_entry;

  assign last_cg     = (cg_q == lay_q.cg_last);
  assign last_jg     = (jg_q == lay_q.jg_last);
  assign last_og     = (og_q == lay_q.og_last);
  assign last_blk    = (blk_q == lay_q.blk_last);
  assign last_rg     = last_cg && last_jg;

  assign room        = tile_in_ready && win_in_ready && pass_in_ready && post_in_ready;
  assign advance     = (state_q == GenRun) && room;
  assign load        = (state_q == GenIdle) && lay_valid_i;

  assign count       = (left_q < StepWidth'(lay_q.blk_len)) ? CountWidth'(left_q) : lay_q.blk_len;

  assign group_first = (jg_q == '0) && (og_q == '0);
  assign block_first = group_first && (cg_q == '0);
  assign dw_groups   = DwCntWidth'(lay_q.cg_last) + 1'b1;

  // ---------------------------------------------------------------------------
  // Depthwise commands before this block
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_cum_q <= '0;
    end else if (advance && lay_q.dwpw && last_rg && last_og) begin
      dw_cum_q <= dw_cum_q + dw_groups;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GenIdle;
      blk_q   <= '0;
      og_q    <= '0;
      cg_q    <= '0;
      jg_q    <= '0;
      first_q <= 1'b0;
    end else if (load) begin
      state_q <= GenRun;
      blk_q   <= '0;
      og_q    <= '0;
      cg_q    <= '0;
      jg_q    <= '0;
      first_q <= 1'b1;
    end else if (advance) begin
      first_q <= 1'b0;
      if (!last_cg) begin
        cg_q <= cg_q + 1'b1;
      end else begin
        cg_q <= '0;
        if (!last_jg) begin
          jg_q <= jg_q + 1'b1;
        end else begin
          jg_q <= '0;
          if (!last_og) begin
            og_q <= og_q + 1'b1;
          end else begin
            og_q <= '0;
            if (!last_blk) begin
              blk_q <= blk_q + 1'b1;
            end else begin
              state_q <= GenIdle;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Offsets and addresses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (load) begin
      lay_q       <= lay_i;
      t0_q        <= '0;
      left_q      <= lay_i.t_out;
      blk_base_q  <= lay_i.blk_base;
      tap_off_q   <= '0;
      rg_off_q    <= '0;
      tile_addr_q <= lay_i.tile_base;
    end else if (advance) begin
      tile_addr_q <= tile_addr_q + dram_addr_t'(TileBytes);
      if (!last_cg) begin
        rg_off_q <= rg_off_q + offset_t'(A);
      end else if (!last_jg) begin
        tap_off_q <= tap_off_q + lay_q.tap_stride;
        rg_off_q  <= tap_off_q + lay_q.tap_stride;
      end else begin
        tap_off_q <= '0;
        rg_off_q  <= '0;
        if (last_og) begin
          tile_addr_q <= lay_q.tile_base;
          t0_q        <= t0_q + StepWidth'(lay_q.blk_len);
          left_q      <= left_q - StepWidth'(lay_q.blk_len);
          blk_base_q  <= blk_base_q + lay_q.blk_stride;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue entries
  // ---------------------------------------------------------------------------
  always_comb begin
    tile_entry = '0;
    tile_entry.addr = tile_addr_q;
    tile_entry.beats = BeatsWidth'(TileBeats);
    tile_entry.ctx = lay_q.ctx;

    win_entry = '0;
    win_entry.cmd.base    = (lay_q.dwpw && blk_q[0]) ? lay_q.in_base + lay_q.half_bytes
                                                   : lay_q.in_base;
    win_entry.cmd.start = blk_base_q + rg_off_q;
    win_entry.cmd.step = lay_q.step;
    win_entry.cmd.count = count;
    win_entry.cmd.limit = last_blk ? lay_q.limit_last : lay_q.limit;
    win_entry.cmd.width = last_jg ? lay_q.width_last : lay_q.width_full;
    win_entry.input_gate = first_q && !lay_q.dwpw && lay_q.in_fixed;
    win_entry.post_gate = block_first && !lay_q.dwpw && !lay_q.in_fixed;
    win_entry.dw_gate = lay_q.dwpw && group_first;
    win_entry.gate = win_entry.input_gate || win_entry.post_gate || win_entry.dw_gate;
    win_entry.post_need = (blk_q == '0) ? lay_q.first_need : lay_q.post_base;
    win_entry.dw_need = win_entry.dw_gate ? dw_cum_q + DwCntWidth'(cg_q) + 1'b1 : '0;

    pass_entry = '0;
    pass_entry.cmd.count = count;
    pass_entry.cmd.first = (cg_q == '0) && (jg_q == '0);
    pass_entry.cmd.last = last_rg;
    pass_entry.cmd.ctx = lay_q.ctx;
    pass_entry.perf_class = lay_q.perf_class;

    post_entry = '0;
    post_entry.cmd.count = count;
    post_entry.cmd.t0 = t0_q;
    post_entry.cmd.group = 4'(og_q);
    post_entry.cmd.out_base = lay_q.out_base;
    post_entry.cmd.res_base = lay_q.res_base;
    post_entry.cmd.cout = lay_q.cout;
    post_entry.cmd.act = lay_q.act;
    post_entry.cmd.residual = lay_q.residual;
    post_entry.cmd.final_layer = lay_q.final_layer;
    post_entry.cmd.layer_end = last_og && last_blk;
    post_entry.cmd.pbuf = lay_q.seq[0];
    post_entry.cmd.ctx = lay_q.ctx;

    post_entry.seq = lay_q.seq;
    post_entry.first_layer = lay_q.in_fixed;
    post_entry.gate = (blk_q == '0) && (og_q == '0);
    post_entry.post_need = lay_q.post_base;
  end

  // ---------------------------------------------------------------------------
  // Command queues
  // ---------------------------------------------------------------------------
  cgn_fifo #(
    .T    (cgn_dma_req_t),
    .Depth(TileDepth)
  ) u_tile_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (advance),
    .in_ready_o (tile_in_ready),
    .in_data_i  (tile_entry),
    .out_valid_o(tile_valid_o),
    .out_ready_i(tile_ready_i),
    .out_data_o (tile_o),
    // Occupancy is unused, the queue only needs its full flag
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  cgn_fifo #(
    .T    (cgn_seq_win_t),
    .Depth(CmdDepth)
  ) u_win_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (advance),
    .in_ready_o (win_in_ready),
    .in_data_i  (win_entry),
    .out_valid_o(win_valid_o),
    .out_ready_i(win_ready_i),
    .out_data_o (win_o),
    // Occupancy is unused, the queue only needs its full flag
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  cgn_fifo #(
    .T    (cgn_seq_pass_t),
    .Depth(CmdDepth)
  ) u_pass_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (advance),
    .in_ready_o (pass_in_ready),
    .in_data_i  (pass_entry),
    .out_valid_o(pass_valid_o),
    .out_ready_i(pass_ready_i),
    .out_data_o (pass_o),
    // Occupancy is unused, the queue only needs its full flag
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  cgn_fifo #(
    .T    (cgn_seq_post_t),
    .Depth(CmdDepth)
  ) u_post_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (advance && last_rg),
    .in_ready_o (post_in_ready),
    .in_data_i  (post_entry),
    .out_valid_o(post_valid_o),
    .out_ready_i(post_ready_i),
    .out_data_o (post_o),
    // Occupancy is unused, the queue only needs its full flag
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign lay_ready_o = (state_q == GenIdle);
  assign final_start_o = load && lay_i.final_layer;
  assign busy_o        = (state_q != GenIdle) || tile_valid_o || win_valid_o || pass_valid_o
      || post_valid_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance |-> count != '0);

  a_tile_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_valid_o && !tile_ready_i |=> tile_valid_o && $stable(
      tile_o
  ));

  a_win_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    win_valid_o && !win_ready_i |=> win_valid_o && $stable(
      win_o
  ));

  a_pass_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_o && !pass_ready_i |=> pass_valid_o && $stable(
      pass_o
  ));

  a_post_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_valid_o && !post_ready_i |=> post_valid_o && $stable(
      post_o
  ));

  a_last_block_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance && last_blk |-> left_q <= StepWidth'(lay_q.blk_len));
`endif

endmodule
