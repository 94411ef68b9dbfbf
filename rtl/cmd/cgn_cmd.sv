// =============================================================================
// cgn_cmd.sv
// Command unit with dispatch and reorder buffer
// =============================================================================

module cgn_cmd
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              enable_i,
  input  dram_addr_t                        sq_base_i,
  input  logic           [            15:0] sq_size_i,
  input  logic           [            15:0] sq_tail_i,
  input  logic                              sq_reset_i,
  input  dram_addr_t                        cq_base_i,
  input  logic           [            15:0] cq_size_i,
  input  logic           [            15:0] cq_head_i,
  input  logic                              cq_reset_i,
  input  logic           [   BeamWidth-1:0] beam_i,
  input  logic           [            15:0] mad_floor_i,
  output logic           [            15:0] sq_head_o,
  output logic           [            15:0] cq_tail_o,
  output logic                              halted_o,
  output logic           [            15:0] err_index_o,
  output logic                              busy_o,
  output logic                              cpl_event_valid_o,
  output cgn_cpl_t                          cpl_event_o,
  output logic                              fatal_o,
  input  cgn_slot_info_t                    slot_info_i      [Cfg.NumSlots],
  input  logic           [Cfg.NumSlots-1:0] slot_ok_i,
  output logic                              acq_valid_o,
  output slot_id_t                          acq_slot_o,
  output logic                              rel_valid_o,
  output slot_id_t                          rel_slot_o,
  output logic                              desc_req_valid_o,
  output cgn_dma_req_t                      desc_req_o,
  input  logic                              desc_req_ready_i,
  input  logic                              desc_rsp_valid_i,
  input  cgn_dma_rdata_t                    desc_rsp_i,
  output logic                              desc_rsp_ready_o,
  output logic                              cpl_req_valid_o,
  output cgn_dma_req_t                      cpl_req_o,
  input  logic                              cpl_req_ready_i,
  output logic                              cpl_wdat_valid_o,
  output cgn_dma_wdata_t                    cpl_wdat_o,
  input  logic                              cpl_wdat_ready_i,
  input  logic                              cpl_wrsp_valid_i,
  input  cgn_dma_wrsp_t                     cpl_wrsp_i,
  output logic                              cpl_wrsp_ready_o,
  input  logic                              bus_err_valid_i,
  input  ctx_id_t                           bus_err_ctx_i,
  // STATUS.IDLE combines the DMA state itself, so it is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                              dma_idle_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                              chunk_valid_o,
  output cgn_ctx_t                          chunk_o,
  input  logic                              chunk_ready_i,
  input  logic                              norm_valid_i,
  input  cgn_norm_rpt_t                     norm_i,
  input  logic                              raw_free_valid_i,
  input  logic           [RawAreaWidth-1:0] raw_free_area_i,
  input  logic                              lane_req_valid_i,
  // The grant does not depend on which chunk asks, so the context is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctx_id_t                           lane_req_ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                              lane_req_ready_o,
  output cgn_lane_gnt_t                     lane_gnt_o,
  input  logic           [Cfg.NumLanes-1:0] bank_free_valid_i,
  input  logic           [Cfg.NumLanes-1:0] bank_free_bank_i,
  input  logic           [Cfg.NumLanes-1:0] lane_done_valid_i,
  input  cgn_lane_done_t                    lane_done_i      [Cfg.NumLanes],
  output logic           [Cfg.RobDepth-1:0] ctx_err_o
);

  localparam int unsigned RobDepth = Cfg.RobDepth;
  localparam int unsigned RobIdxWidth = $clog2(RobDepth);
  localparam int unsigned PtrWidth = RobIdxWidth + 1;
  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned RawAreas = Cfg.RawAreas;
  localparam int unsigned RawIdxWidth = (RawAreas > 1) ? $clog2(RawAreas) : 1;

  typedef logic [RobIdxWidth-1:0] rob_idx_t;
  typedef logic [PtrWidth-1:0] rob_ptr_t;

  // ---------------------------------------------------------------------------
  // Reorder buffer pointers
  // ---------------------------------------------------------------------------
  rob_ptr_t rob_head_q;
  rob_ptr_t rob_disp_q;
  rob_ptr_t rob_count;
  logic     halted;
  logic     dispatch;
  logic     cpl_pop;

  assign rob_count = rob_disp_q - rob_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_head_q <= '0;
      rob_disp_q <= '0;
    end else begin
      if (dispatch) begin
        rob_disp_q <= rob_disp_q + 1'b1;
      end
      if (cpl_pop) begin
        rob_head_q <= rob_head_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------
  logic               head_valid;
  logic               head_err;
  logic               head_param_bad;
  logic               head_slot_bad;
  logic        [31:0] head_tag;
  logic        [ 7:0] head_slot_byte;
  sample_cnt_t        head_samples;
  dram_addr_t         head_sample_addr;
  dram_addr_t         head_result_addr;
  logic        [ 7:0] head_flags;
  logic               fetch_busy;
  logic        [15:0] sq_head_q;

  cgn_cmd_fetch #(
    .Cfg(Cfg)
  ) u_fetch (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .enable_i          (enable_i),
    .halted_i          (halted),
    .sq_base_i         (sq_base_i),
    .sq_size_i         (sq_size_i),
    .sq_tail_i         (sq_tail_i),
    .sq_reset_i        (sq_reset_i),
    .sq_head_i         (sq_head_q),
    .ctx_free_i        ((CtxWidth + 1)'(RobDepth) - (CtxWidth + 1)'(rob_count)),
    .desc_req_valid_o  (desc_req_valid_o),
    .desc_req_o        (desc_req_o),
    .desc_req_ready_i  (desc_req_ready_i),
    .desc_rsp_valid_i  (desc_rsp_valid_i),
    .desc_rsp_i        (desc_rsp_i),
    .desc_rsp_ready_o  (desc_rsp_ready_o),
    .head_valid_o      (head_valid),
    .head_pop_i        (dispatch),
    .head_err_o        (head_err),
    .head_param_bad_o  (head_param_bad),
    .head_slot_bad_o   (head_slot_bad),
    .head_tag_o        (head_tag),
    .head_slot_o       (head_slot_byte),
    .head_samples_o    (head_samples),
    .head_sample_addr_o(head_sample_addr),
    .head_result_addr_o(head_result_addr),
    .head_flags_o      (head_flags),
    .busy_o            (fetch_busy)
  );

  // ---------------------------------------------------------------------------
  // Raw area free list
  // ---------------------------------------------------------------------------
  logic [    RawAreas-1:0] raw_free_q;
  logic                    raw_avail;
  logic [RawAreaWidth-1:0] raw_pick;

  always_comb begin
    raw_avail = 1'b0;
    raw_pick  = '0;
    for (int a = RawAreas - 1; a >= 0; a--) begin
      if (raw_free_q[a]) begin
        raw_avail = 1'b1;
        raw_pick  = RawAreaWidth'(a);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch checks
  // ---------------------------------------------------------------------------
  slot_id_t           head_slot;
  sample_cnt_t        head_max_samples;
  logic        [15:0] head_input_scale;
  cgn_status_e        verdict;
  logic               chunk_room;
  logic               accept_ok;

  assign head_slot = head_slot_byte[SlotWidth-1:0];
  assign head_max_samples = slot_info_i[head_slot].max_samples;
  assign head_input_scale = slot_info_i[head_slot].input_scale;

  always_comb begin
    if (head_err) begin
      verdict = StatusDesc;
    end else if (head_param_bad) begin
      verdict = StatusParam;
    end else if (head_slot_bad || !slot_ok_i[head_slot]) begin
      verdict = StatusSlot;
    end else if (head_samples > head_max_samples) begin
      verdict = StatusParam;
    end else begin
      verdict = StatusOk;
    end
  end

  assign dispatch  = head_valid && enable_i && !halted &&
                     (verdict != StatusOk || (chunk_room && raw_avail));
  assign accept_ok = dispatch && (verdict == StatusOk);

  assign acq_valid_o = accept_ok;
  assign acq_slot_o = head_slot;

  // ---------------------------------------------------------------------------
  // Submission ring head
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q <= '0;
    end else if (sq_reset_i) begin
      sq_head_q <= '0;
    end else if (dispatch) begin
      sq_head_q <= (sq_head_q == sq_size_i - 16'd1) ? '0 : sq_head_q + 16'd1;
    end
  end

  assign sq_head_o = sq_head_q;

  // ---------------------------------------------------------------------------
  // Chunk hand-off to normalization
  // ---------------------------------------------------------------------------
  cgn_ctx_t chunk;
  rob_idx_t disp_idx;

  assign disp_idx = rob_disp_q[RobIdxWidth-1:0];

  always_comb begin
    chunk.ctx         = ctx_id_t'(disp_idx);
    chunk.tag         = head_tag;
    chunk.slot        = head_slot;
    chunk.samples     = head_samples;
    chunk.sample_addr = head_sample_addr;
    chunk.result_addr = head_result_addr;
    chunk.flags       = head_flags;
    chunk.beam        = beam_i;
    chunk.mad_floor   = mad_floor_i;
    chunk.input_scale = head_input_scale;
    chunk.raw_area    = raw_pick;
  end

  logic [1:0] chunk_count;

  cgn_fifo #(
    .T    (cgn_ctx_t),
    .Depth(2)
  ) u_chunk_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (accept_ok),
    .in_ready_o (chunk_room),
    .in_data_i  (chunk),
    .out_valid_o(chunk_valid_o),
    .out_ready_i(chunk_ready_i),
    .out_data_o (chunk_o),
    .count_o    (chunk_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_free_q <= '1;
    end else begin
      for (int a = 0; a < RawAreas; a++) begin
        if (accept_ok && raw_pick == RawAreaWidth'(a)) begin
          raw_free_q[a] <= 1'b0;
        end else if (raw_free_valid_i && raw_free_area_i == RawAreaWidth'(a)) begin
          raw_free_q[a] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer entries
  // ---------------------------------------------------------------------------
  logic        [          31:0] rob_tag_q     [RobDepth];
  logic        [           7:0] rob_slot_q    [RobDepth];
  cgn_status_e                  rob_status_q  [RobDepth];
  logic                         rob_done_q    [RobDepth];
  logic                         rob_norm_q    [RobDepth];
  logic        [          15:0] rob_median_q  [RobDepth];
  logic        [          15:0] rob_mad_q     [RobDepth];
  logic        [          15:0] rob_sat_q     [RobDepth];
  logic                         rob_floor_q   [RobDepth];
  logic                         rob_lane_bus_q[RobDepth];
  logic        [FrameWidth-1:0] rob_bases_q   [RobDepth];
  logic        [FrameWidth-1:0] rob_frames_q  [RobDepth];
  logic        [  RobDepth-1:0] ctx_err_q;

  rob_idx_t                     norm_idx;

  assign norm_idx = norm_i.ctx[RobIdxWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < RobDepth; e++) begin
        rob_done_q[e]     <= 1'b0;
        rob_norm_q[e]     <= 1'b0;
        rob_status_q[e]   <= StatusOk;
        rob_lane_bus_q[e] <= 1'b0;
      end
      ctx_err_q <= '0;
    end else begin
      for (int e = 0; e < RobDepth; e++) begin
        if (dispatch && disp_idx == rob_idx_t'(e)) begin
          rob_done_q[e]     <= (verdict != StatusOk);
          rob_norm_q[e]     <= 1'b0;
          rob_status_q[e]   <= verdict;
          rob_lane_bus_q[e] <= 1'b0;
          ctx_err_q[e]      <= 1'b0;
        end else begin
          if (norm_valid_i && norm_idx == rob_idx_t'(e)) begin
            rob_norm_q[e] <= 1'b1;
          end
          for (int lane = 0; lane < NumLanes; lane++) begin
            if (lane_done_valid_i[lane] && lane_done_i[lane].ctx[RobIdxWidth-1:0] == rob_idx_t'(e)) begin
              rob_done_q[e]     <= 1'b1;
              rob_lane_bus_q[e] <= (lane_done_i[lane].status != StatusOk);
            end
          end
          if (bus_err_valid_i && bus_err_ctx_i[RobIdxWidth-1:0] == rob_idx_t'(e)) begin
            ctx_err_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < RobDepth; e++) begin
      if (dispatch && disp_idx == rob_idx_t'(e)) begin
        rob_tag_q[e]  <= head_tag;
        rob_slot_q[e] <= head_slot_byte;
      end
      if (norm_valid_i && norm_idx == rob_idx_t'(e)) begin
        rob_median_q[e] <= norm_i.median;
        rob_mad_q[e]    <= norm_i.mad;
        rob_sat_q[e]    <= norm_i.saturations;
        rob_floor_q[e]  <= norm_i.floor_hit;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_done_valid_i[lane] && lane_done_i[lane].ctx[RobIdxWidth-1:0] == rob_idx_t'(e)) begin
          rob_bases_q[e]  <= lane_done_i[lane].bases;
          rob_frames_q[e] <= lane_done_i[lane].frames;
        end
      end
    end
  end

  assign ctx_err_o = ctx_err_q;

  // ---------------------------------------------------------------------------
  // Completion entry of the oldest chunk
  // ---------------------------------------------------------------------------
  rob_idx_t    head_idx;
  cgn_cpl_t    entry;
  cgn_status_e entry_status;
  logic        entry_ready;
  logic        entry_held;

  assign head_idx    = rob_head_q[RobIdxWidth-1:0];
  assign entry_ready = (rob_count != '0) && rob_done_q[head_idx];
  assign entry_held  = (rob_status_q[head_idx] == StatusOk);

  always_comb begin
    entry_status = rob_status_q[head_idx];
    if (entry_status == StatusOk && (rob_lane_bus_q[head_idx] || ctx_err_q[head_idx])) begin
      entry_status = StatusBus;
    end

    entry        = '0;
    entry.status = 8'(entry_status);
    if (entry_status != StatusDesc) begin
      entry.tag  = rob_tag_q[head_idx];
      entry.slot = rob_slot_q[head_idx];
    end
    if (entry_status == StatusOk || (entry_status == StatusBus && rob_norm_q[head_idx])) begin
      entry.median                 = rob_median_q[head_idx];
      entry.mad                    = rob_mad_q[head_idx];
      entry.saturations            = rob_sat_q[head_idx];
      entry.flags[CplFlagFloorHit] = rob_floor_q[head_idx];
    end
    if (entry_status == StatusOk) begin
      entry.bases  = 16'(rob_bases_q[head_idx]);
      entry.frames = 16'(rob_frames_q[head_idx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Completion writer
  // ---------------------------------------------------------------------------
  logic cpl_busy;

  cgn_cmd_cpl u_cpl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .enable_i        (enable_i),
    .cq_base_i       (cq_base_i),
    .cq_size_i       (cq_size_i),
    .cq_head_i       (cq_head_i),
    .cq_reset_i      (cq_reset_i),
    .entry_ready_i   (entry_ready),
    .entry_i         (entry),
    .entry_held_i    (entry_held),
    .entry_slot_i    (rob_slot_q[head_idx][SlotWidth-1:0]),
    .entry_ctx_i     (ctx_id_t'(head_idx)),
    .entry_pop_o     (cpl_pop),
    .rel_valid_o     (rel_valid_o),
    .rel_slot_o      (rel_slot_o),
    .cpl_req_valid_o (cpl_req_valid_o),
    .cpl_req_o       (cpl_req_o),
    .cpl_req_ready_i (cpl_req_ready_i),
    .cpl_wdat_valid_o(cpl_wdat_valid_o),
    .cpl_wdat_o      (cpl_wdat_o),
    .cpl_wdat_ready_i(cpl_wdat_ready_i),
    .cpl_wrsp_valid_i(cpl_wrsp_valid_i),
    .cpl_wrsp_i      (cpl_wrsp_i),
    .cpl_wrsp_ready_o(cpl_wrsp_ready_o),
    .cq_tail_o       (cq_tail_o),
    .halted_o        (halted),
    .err_index_o     (err_index_o),
    .fatal_o         (fatal_o),
    .event_valid_o   (cpl_event_valid_o),
    .event_o         (cpl_event_o),
    .busy_o          (cpl_busy)
  );

  assign halted_o = halted;

  // ---------------------------------------------------------------------------
  // Lane scheduler
  // ---------------------------------------------------------------------------
  logic sched_busy;

  cgn_cmd_sched #(
    .Cfg(Cfg)
  ) u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lane_req_valid_i (lane_req_valid_i),
    .lane_req_ready_o (lane_req_ready_o),
    .lane_gnt_o       (lane_gnt_o),
    .bank_free_valid_i(bank_free_valid_i),
    .bank_free_bank_i (bank_free_bank_i),
    .busy_o           (sched_busy)
  );

  assign busy_o = (rob_count != '0) || (chunk_count != '0) || fetch_busy || cpl_busy || sched_busy || rel_valid_o;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((1 << RobIdxWidth) == RobDepth && RobDepth <= (1 << CtxWidth))
    else $fatal(1, "cgn_cmd needs a power-of-two reorder buffer up to %0d", 1 << CtxWidth);
    assert (NumSlots <= (1 << SlotWidth) && RawAreas <= (1 << RawAreaWidth))
    else $fatal(1, "cgn_cmd slot or raw area count too large");
  end

  a_rob_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_count <= rob_ptr_t'(RobDepth));
  a_chunk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_valid_o && !chunk_ready_i |=> chunk_valid_o && $stable(
    chunk_o
  ));
  a_raw_free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    raw_free_valid_i |-> !raw_free_q[raw_free_area_i[RawIdxWidth-1:0]]);
  a_pop_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_pop |-> entry_ready);

  // Reports arrive only for chunks in flight on the data path
  function automatic logic in_flight(rob_idx_t idx);
    rob_idx_t offset;
    offset = idx - head_idx;
    return rob_ptr_t'(offset) < rob_count;
  endfunction

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_done_assert
    a_done_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_done_valid_i[lane] |-> in_flight(
      lane_done_i[lane].ctx[RobIdxWidth-1:0]
    ) && !rob_done_q[lane_done_i[lane].ctx[RobIdxWidth-1:0]]);
  end
  a_norm_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) norm_valid_i |-> in_flight(norm_idx));
`endif

endmodule
