// =============================================================================
// cgn_vpu.sv
// Vector unit: parameters, depthwise, requantization and packing
// =============================================================================

module cgn_vpu
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       post_valid_i,
  input  cgn_post_cmd_t                              post_i,
  output logic                                       post_ready_o,
  output logic                                       post_done_o,
  input  logic                                       param_valid_i,
  input  cgn_param_cmd_t                             param_i,
  output logic                                       param_ready_o,
  output logic                                       param_done_o,
  input  logic                                       dw_valid_i,
  input  cgn_dw_cmd_t                                dw_i,
  output logic                                       dw_ready_o,
  output logic                                       dw_done_o,
  output logic                                       idle_o,
  input  logic                                       sum_valid_i,
  input  logic           [      Cfg.ArrayDim*32-1:0] sum_i,
  output logic                                       sum_ready_o,
  input  logic                                       prm_rsp_valid_i,
  input  cgn_dma_rdata_t                             prm_rsp_i,
  output logic                                       prm_rsp_ready_o,
  output logic                                       pw_req_valid_o,
  input  logic                                       pw_req_ready_i,
  output spad_addr_t                                 pw_req_addr_o,
  output logic           [       Cfg.ArrayDim*8-1:0] pw_req_wdata_o,
  output logic                                       rr_req_valid_o,
  input  logic                                       rr_req_ready_i,
  output spad_addr_t                                 rr_req_addr_o,
  input  logic                                       rr_rsp_valid_i,
  input  logic           [       Cfg.ArrayDim*8-1:0] rr_rsp_rdata_i,
  output logic                                       dw_req_valid_o,
  input  logic                                       dw_req_ready_i,
  output spad_addr_t                                 dw_req_addr_o,
  input  logic                                       dw_rsp_valid_i,
  input  logic           [       Cfg.ArrayDim*8-1:0] dw_rsp_rdata_i,
  output logic                                       dw_wr_valid_o,
  input  logic                                       dw_wr_ready_i,
  output spad_addr_t                                 dw_wr_addr_o,
  output logic           [       Cfg.ArrayDim*8-1:0] dw_wr_wdata_o,
  output logic                                       logit_valid_o,
  output logic           [            LaneWidth-1:0] logit_lane_o,
  output logic                                       logit_bank_o,
  output logic           [           FrameWidth-2:0] logit_frame_o,
  output logic           [NumClasses*LogitWidth-1:0] logit_data_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned ByteWidth = $clog2(Dim);
  localparam int unsigned CountWidth = $bits(post_i.count);
  localparam int unsigned GroupBits = $bits(post_i.group);
  localparam int unsigned GroupsWidth = $clog2(256 / Dim + 1);

  // Output and residual queues cover the pipeline and the credit loop
  localparam int unsigned OutDepth = 32;
  localparam int unsigned OutCntWidth = $clog2(OutDepth + 1);

  // Sixteen lanes give a 32-word residual queue of exactly 4,096 bits, which
  // the RAM wrapper keeps in flops. Doubling it fills two regfile macros in
  // about a quarter of that area.
  localparam int unsigned ResDepth = (Dim > 16) ? 32 : 64;
  localparam int unsigned ResCntWidth = $clog2(ResDepth + 1);

  // Activation table RAM of a lane, eight entries to a word and both buffers.
  // Two tables are exactly 4,096 bits, which the RAM wrapper keeps in flops,
  // so the RAM is twice as deep and fills one regfile macro with its upper
  // half unused. That macro replaces a 256-to-1 byte select in every lane.
  localparam int unsigned TableWidth = 64;
  localparam int unsigned TableWords = 2 * 256 * 8 / TableWidth;
  localparam int unsigned TableAddrWidth = $clog2(TableWords);
  localparam int unsigned TableDepth = 2 * TableWords;

  // Stage where the lanes present their results, and the slot stages that
  // meet the lane's saturation, table and residual steps
  localparam int unsigned LaneStages = VpuLaneLatency + 1;
  localparam int unsigned ReluStage = LaneStages - 3;
  localparam int unsigned TableStage = LaneStages - 2;
  localparam int unsigned ResidualStage = LaneStages - 1;

  typedef enum logic [1:0] {
    CmdIdle,
    CmdVectors,
    CmdTail
  } cmd_state_e;

  typedef struct packed {
    logic                   valid;
    logic                   tail;
    logic                   final_layer;
    cgn_act_e               act;
    logic                   residual;
    logic                   packed_out;
    logic                   layer_end;
    logic                   pbuf;
    logic [GroupBits-1:0]   group;
    logic [8:0]             cout;
    logic [SampleWidth-1:0] step;
    spad_addr_t             out_base;
    logic [LaneWidth-1:0]   lane;
    logic                   bank;
  } slot_tag_t;

  typedef struct packed {
    logic                done;
    logic                write;
    spad_addr_t          addr;
    logic [VecWidth-1:0] data;
  } out_entry_t;

  function automatic logic [GroupsWidth-1:0] word_groups(logic [8:0] cout);
    return GroupsWidth'((10'(cout) + 10'(Dim - 1)) >> ByteWidth);
  endfunction

  function automatic spad_addr_t word_of(spad_addr_t byte_addr);
    return byte_addr >> ByteWidth;
  endfunction

  // ---------------------------------------------------------------------------
  // Command queues
  // ---------------------------------------------------------------------------
  logic          post_fifo_ready;
  logic          post_head_valid;
  cgn_post_cmd_t post_head;
  logic          post_pop;
  logic          pf_ready;
  logic          post_push;

  assign post_ready_o = post_fifo_ready && pf_ready;
  assign post_push    = post_valid_i && post_ready_o;

  cgn_fifo #(
    .T    (cgn_post_cmd_t),
    .Depth(2)
  ) u_post_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (post_push),
    .in_ready_o (post_fifo_ready),
    .in_data_i  (post_i),
    .out_valid_o(post_head_valid),
    .out_ready_i(post_pop),
    .out_data_o (post_head),
    // verilator lint_off PINCONNECTEMPTY
    // The head valid is all the loader needs
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  cmd_state_e                      cmd_state_q;
  // verilator lint_off UNUSEDSIGNAL
  // The residual base is taken by the prefetcher and ctx is not needed here
  cgn_post_cmd_t                   cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          [ CountWidth-1:0] index_q;
  logic                            cmd_residual;
  logic                            cmd_packed;
  logic          [OutCntWidth-1:0] reserved_q;
  logic          [ResCntWidth-1:0] res_pending_q;
  logic          [ResCntWidth-1:0] res_count;
  logic                            credit_ok;
  logic                            res_ok;
  logic                            vec_admit;
  logic                            tail_emit;
  logic                            records_ready;
  logic                            cmd_load;
  logic                            res_pop;
  logic                            out_pop;
  logic                            out_release;

  assign cmd_residual = cmd_q.residual && !cmd_q.final_layer && (cmd_q.cout >= 9'(Dim));
  assign cmd_packed   = !cmd_q.final_layer && (cmd_q.cout < 9'(Dim));
  assign credit_ok    = (reserved_q < OutCntWidth'(OutDepth));
  assign res_ok       = !cmd_residual || (res_count > res_pending_q);

  assign sum_ready_o  = (cmd_state_q == CmdVectors) && (cmd_q.final_layer || credit_ok) && res_ok;
  assign vec_admit    = sum_valid_i && sum_ready_o;
  assign tail_emit    = (cmd_state_q == CmdTail) && credit_ok;
  assign cmd_load     = post_head_valid && records_ready && ((cmd_state_q == CmdIdle) || tail_emit);
  assign post_pop     = cmd_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CmdIdle;
      cmd_q       <= '0;
      index_q     <= '0;
    end else begin
      if (cmd_load) begin
        cmd_q       <= post_head;
        index_q     <= '0;
        cmd_state_q <= (post_head.count == '0) ? CmdTail : CmdVectors;
      end else if (tail_emit) begin
        cmd_state_q <= CmdIdle;
      end else if (vec_admit) begin
        index_q <= index_q + 1'b1;
        if (index_q == cmd_q.count - 1'b1) begin
          cmd_state_q <= CmdTail;
        end
      end
    end
  end

  // Output credits: one per written vector, one per tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q
                    + OutCntWidth'((vec_admit && !cmd_q.final_layer) || tail_emit)
                    - OutCntWidth'(out_pop)
                    - OutCntWidth'(out_release);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_pending_q <= '0;
    end else begin
      res_pending_q <= res_pending_q
                       + ResCntWidth'(vec_admit && cmd_residual)
                       - ResCntWidth'(res_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Parameter buffers
  // ---------------------------------------------------------------------------
  logic                      param_busy;
  logic [        Dim*32-1:0] bias;
  logic [        Dim*16-1:0] mult;
  logic [         Dim*6-1:0] shift;
  logic                      table_we;
  logic [TableAddrWidth-1:0] table_addr;
  logic [    TableWidth-1:0] table_wdata;
  logic                      dw_prm_fill;
  logic                      dw_prm_ready;
  logic                      dw_prm_swap;
  logic                      dw_prm_pbuf;
  logic [     GroupBits-1:0] dw_prm_group;
  logic [        Dim*32-1:0] dw_bias;
  logic [        Dim*16-1:0] dw_mult;
  logic [         Dim*6-1:0] dw_shift;
  logic [       Dim*128-1:0] dw_weight;

  // The records of the command at the queue head are staged while the command
  // before it runs, or read straight from the buffers at 16 lanes or fewer,
  // and a command is loaded only once they are in place
  cgn_vpu_param #(
    .Cfg           (Cfg),
    .GroupBits     (GroupBits),
    .TableWidth    (TableWidth),
    .TableAddrWidth(TableAddrWidth)
  ) u_param (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .param_valid_i  (param_valid_i),
    .param_i        (param_i),
    .param_ready_o  (param_ready_o),
    .param_done_o   (param_done_o),
    .prm_rsp_valid_i(prm_rsp_valid_i),
    .prm_rsp_i      (prm_rsp_i),
    .prm_rsp_ready_o(prm_rsp_ready_o),
    .busy_o         (param_busy),
    .pw_want_valid_i(post_head_valid),
    .pw_want_pbuf_i (post_head.pbuf),
    .pw_want_group_i(post_head.group),
    .pw_ready_o     (records_ready),
    .pw_swap_i      (cmd_load),
    .pw_free_i      (cmd_state_q != CmdVectors),
    .bias_o         (bias),
    .mult_o         (mult),
    .shift_o        (shift),
    .table_we_o     (table_we),
    .table_addr_o   (table_addr),
    .table_wdata_o  (table_wdata),
    .dw_fill_i      (dw_prm_fill),
    .dw_fill_pbuf_i (dw_prm_pbuf),
    .dw_fill_group_i(dw_prm_group),
    .dw_ready_o     (dw_prm_ready),
    .dw_swap_i      (dw_prm_swap),
    .dw_bias_o      (dw_bias),
    .dw_mult_o      (dw_mult),
    .dw_shift_o     (dw_shift),
    .dw_weight_o    (dw_weight)
  );

  // ---------------------------------------------------------------------------
  // Slot tags and addresses
  // ---------------------------------------------------------------------------
  slot_tag_t               tag_q      [1:LaneStages];
  logic       [Dim*32-1:0] acc_q;
  spad_addr_t              offset_q;
  logic       [       8:0] step_scale;
  spad_addr_t              position_q [3:LaneStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= LaneStages; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[1] <= '{
        valid: vec_admit || tail_emit,
        tail: tail_emit,
        final_layer: cmd_q.final_layer,
        act: cmd_q.act,
        residual: cmd_residual,
        packed_out: cmd_packed,
        layer_end: cmd_q.layer_end,
        pbuf: cmd_q.pbuf,
        group: cmd_q.group,
        cout: cmd_q.cout,
        step: cmd_q.t0 + SampleWidth'(index_q),
        out_base: cmd_q.out_base,
        lane: cmd_q.lane,
        bank: cmd_q.bank
      };
      for (int stage = 2; stage <= LaneStages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Packed maps place step t at byte t * cout, full maps at word t * groups
  assign step_scale = tag_q[1].packed_out ? tag_q[1].cout : 9'(word_groups(tag_q[1].cout));

  always_ff @(posedge clk_i) begin
    acc_q    <= sum_i;
    offset_q <= spad_addr_t'(tag_q[1].step) * spad_addr_t'(step_scale);
    if (tag_q[2].packed_out) begin
      position_q[3] <= tag_q[2].out_base + offset_q;
    end else begin
      position_q[3] <= word_of(tag_q[2].out_base) + offset_q + spad_addr_t'(tag_q[2].group);
    end
    for (int stage = 4; stage <= LaneStages; stage++) begin
      position_q[stage] <= position_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [Dim*8-1:0] lane_value;
  // verilator lint_off UNUSEDSIGNAL
  // Only the class lanes carry logits
  logic [Dim*16-1:0] lane_logit;
  // verilator lint_on UNUSEDSIGNAL
  logic [Dim*8-1:0] res_data;

  logic table_read;

  assign table_read = tag_q[ReluStage].valid && (tag_q[ReluStage].act == ActTable);

  for (genvar lane = 0; lane < Dim; lane++) begin : g_lane
    logic [           4:0] entry_word;
    logic [TableWidth-1:0] table_word;

    cgn_vpu_lane u_lane (
      .clk_i       (clk_i),
      .acc_i       (acc_q[32*lane+:32]),
      .bias_i      (bias[32*lane+:32]),
      .mult_i      (mult[16*lane+:16]),
      .shift_i     (shift[6*lane+:6]),
      .relu_i      (tag_q[ReluStage].act == ActRelu),
      .table_en_i  (tag_q[TableStage].act == ActTable),
      .table_addr_o(entry_word),
      .table_word_i(table_word),
      .residual_i  (tag_q[ResidualStage].residual && !tag_q[ResidualStage].tail),
      .res_i       (res_data[8*lane+:8]),
      .value_o     (lane_value[8*lane+:8]),
      .logit_o     (lane_logit[16*lane+:16])
    );

    cgn_ram_1r1w #(
      .Width(TableWidth),
      .Depth(TableDepth)
    ) u_table (
      .clk_i    (clk_i),
      .rd_en_i  (table_read),
      .rd_addr_i({1'b0, tag_q[ReluStage].pbuf, entry_word}),
      .rd_data_o(table_word),
      .wr_en_i  (table_we),
      .wr_addr_i({1'b0, table_addr}),
      .wr_data_i(table_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Residual prefetch
  // ---------------------------------------------------------------------------
  logic res_valid;
  logic pf_idle;

  assign res_pop = tag_q[ResidualStage].valid && !tag_q[ResidualStage].tail
                   && tag_q[ResidualStage].residual;

  cgn_vpu_prefetch #(
    .Cfg     (Cfg),
    .ResDepth(ResDepth)
  ) u_prefetch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .post_push_i   (post_push),
    .post_i        (post_i),
    .post_ready_o  (pf_ready),
    .rr_req_valid_o(rr_req_valid_o),
    .rr_req_ready_i(rr_req_ready_i),
    .rr_req_addr_o (rr_req_addr_o),
    .rr_rsp_valid_i(rr_rsp_valid_i),
    .rr_rsp_rdata_i(rr_rsp_rdata_i),
    .res_pop_i     (res_pop),
    .res_valid_o   (res_valid),
    .res_data_o    (res_data),
    .res_count_o   (res_count),
    .idle_o        (pf_idle)
  );

  // ---------------------------------------------------------------------------
  // Packing and output
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The last stage needs only the placement fields of its tag
  slot_tag_t                   last_tag;
  // verilator lint_on UNUSEDSIGNAL
  spad_addr_t                  last_pos;
  logic       [  VecWidth-1:0] masked;
  logic       [2*VecWidth-1:0] placed;
  logic       [  VecWidth-1:0] merged;
  logic       [ ByteWidth-1:0] byte_offset;
  logic       [ ByteWidth+1:0] fill_end_q;
  logic                        pack_valid_q;
  spad_addr_t                  pack_addr_q;
  logic       [  VecWidth-1:0] pack_word_q;
  out_entry_t                  push_q;
  logic                        push_valid_q;
  out_entry_t                  push_next;
  logic                        push_now;
  out_entry_t                  out_head;
  logic                        out_valid;

  assign last_tag    = tag_q[LaneStages];
  assign last_pos    = position_q[LaneStages];
  assign byte_offset = last_pos[ByteWidth-1:0];

  // Fill level and lane mask are set up one stage ahead of the packing
  always_ff @(posedge clk_i) begin
    fill_end_q <= (ByteWidth + 2)'(position_q[LaneStages-1][ByteWidth-1:0])
                  + (ByteWidth + 2)'(tag_q[LaneStages-1].cout);
  end

  // Channels at or above cout are pad bytes and are written as zero
  for (genvar lane = 0; lane < Dim; lane++) begin : g_mask
    logic [8:0] channel;
    logic       live_q;

    assign channel = 9'(lane) + 9'({tag_q[LaneStages-1].group, ByteWidth'(0)});

    always_ff @(posedge clk_i) begin
      live_q <= (channel < tag_q[LaneStages-1].cout);
    end

    assign masked[8*lane+:8] = live_q ? lane_value[8*lane+:8] : 8'h00;
  end

  assign placed = {{VecWidth{1'b0}}, masked} << {byte_offset, 3'b000};
  assign merged = (pack_valid_q ? pack_word_q : '0) | placed[VecWidth-1:0];

  always_comb begin
    push_now    = 1'b0;
    push_next   = '0;
    out_release = 1'b0;
    if (last_tag.valid && last_tag.tail) begin
      push_now       = 1'b1;
      push_next.done = 1'b1;
      // A partial word is written at every tail, so that all of a post's output
      // is in the scratchpad by its done pulse. The next block of the layer
      // keeps merging into it and writes it again once it is full.
      if (!last_tag.final_layer && last_tag.packed_out && pack_valid_q) begin
        push_next.write = 1'b1;
        push_next.addr  = pack_addr_q;
        push_next.data  = pack_word_q;
      end
    end else if (last_tag.valid && !last_tag.final_layer) begin
      if (!last_tag.packed_out) begin
        push_now        = 1'b1;
        push_next.write = 1'b1;
        push_next.addr  = last_pos;
        push_next.data  = masked;
      end else if (fill_end_q >= (ByteWidth + 2)'(Dim)) begin
        push_now        = 1'b1;
        push_next.write = 1'b1;
        push_next.addr  = word_of(last_pos);
        push_next.data  = merged;
      end else begin
        out_release = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_valid_q <= 1'b0;
      pack_addr_q  <= '0;
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= push_now;
      if (last_tag.valid && last_tag.tail && last_tag.layer_end) begin
        pack_valid_q <= 1'b0;
      end else if (last_tag.valid && !last_tag.tail && last_tag.packed_out) begin
        if (fill_end_q >= (ByteWidth + 2)'(Dim)) begin
          pack_valid_q <= (fill_end_q != (ByteWidth + 2)'(Dim));
          pack_addr_q  <= word_of(last_pos) + 1'b1;
        end else begin
          pack_valid_q <= 1'b1;
          pack_addr_q  <= word_of(last_pos);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    push_q <= push_next;
    if (last_tag.valid && !last_tag.tail && last_tag.packed_out) begin
      pack_word_q <= (fill_end_q >= (ByteWidth + 2)'(Dim)) ? placed[VecWidth+:VecWidth] : merged;
    end
  end

  cgn_vpu_queue #(
    .Width($bits(out_entry_t)),
    .Depth(OutDepth)
  ) u_out_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push_valid_q),
    // verilator lint_off PINCONNECTEMPTY
    // Credits taken at admission guarantee room
    .in_ready_o (),
    .count_o    (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data_i  (push_q),
    .out_valid_o(out_valid),
    .out_ready_i(out_valid && (!out_head.write || pw_req_ready_i)),
    .out_data_o (out_head)
  );

  assign out_pop        = out_valid && (!out_head.write || pw_req_ready_i);
  assign pw_req_valid_o = out_valid && out_head.write;
  assign pw_req_addr_o  = out_head.addr;
  assign pw_req_wdata_o = out_head.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_done_o <= 1'b0;
    end else begin
      post_done_o <= out_pop && out_head.done;
    end
  end

  // ---------------------------------------------------------------------------
  // Logits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logit_valid_o <= 1'b0;
    end else begin
      logit_valid_o <= last_tag.valid && !last_tag.tail && last_tag.final_layer;
    end
  end

  always_ff @(posedge clk_i) begin
    logit_lane_o  <= last_tag.lane;
    logit_bank_o  <= last_tag.bank;
    logit_frame_o <= last_tag.step[FrameWidth-2:0];
    logit_data_o  <= lane_logit[NumClasses*LogitWidth-1:0];
  end

  // ---------------------------------------------------------------------------
  // Depthwise engine
  // ---------------------------------------------------------------------------
  logic dw_busy;

  cgn_vpu_dw #(
    .Cfg      (Cfg),
    .GroupBits(GroupBits)
  ) u_dw (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dw_valid_i    (dw_valid_i),
    .dw_i          (dw_i),
    .dw_ready_o    (dw_ready_o),
    .dw_done_o     (dw_done_o),
    .busy_o        (dw_busy),
    .prm_fill_o    (dw_prm_fill),
    .prm_ready_i   (dw_prm_ready),
    .prm_rd_en_o   (dw_prm_swap),
    .prm_rd_pbuf_o (dw_prm_pbuf),
    .prm_rd_group_o(dw_prm_group),
    .prm_bias_i    (dw_bias),
    .prm_mult_i    (dw_mult),
    .prm_shift_i   (dw_shift),
    .prm_weight_i  (dw_weight),
    .req_valid_o   (dw_req_valid_o),
    .req_ready_i   (dw_req_ready_i),
    .req_addr_o    (dw_req_addr_o),
    .rsp_valid_i   (dw_rsp_valid_i),
    .rsp_rdata_i   (dw_rsp_rdata_i),
    .wr_valid_o    (dw_wr_valid_o),
    .wr_ready_i    (dw_wr_ready_i),
    .wr_addr_o     (dw_wr_addr_o),
    .wr_wdata_o    (dw_wr_wdata_o)
  );

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  logic slots_busy;

  always_comb begin
    slots_busy = push_valid_q;
    for (int stage = 1; stage <= LaneStages; stage++) begin
      slots_busy |= tag_q[stage].valid;
    end
  end

  assign idle_o = !post_head_valid && (cmd_state_q == CmdIdle) && pf_idle && !slots_busy
                  && (reserved_q == '0) && !param_busy && !dw_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_post_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_valid_i && !post_ready_o |=> post_valid_i && $stable(
    post_i
  ));

  a_sum_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_i && !sum_ready_o |=> sum_valid_i && $stable(
    sum_i
  ));

  a_pw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pw_req_valid_o && !pw_req_ready_i |=> pw_req_valid_o && $stable(
    pw_req_addr_o
  ) && $stable(
    pw_req_wdata_o
  ));

  // Formal form: the credit count bounds the output queue, so no word is lost
  a_reserved_bound :
  assert property (@(posedge clk_i) !rst_ni || (reserved_q <= OutCntWidth'(OutDepth)));

  a_res_head :
  assert property (@(posedge clk_i) !rst_ni || !res_pop || res_valid);

  a_pack_contiguous :
  assert property (@(posedge clk_i)
    !rst_ni || !(last_tag.valid && !last_tag.tail && last_tag.packed_out && pack_valid_q)
    || (word_of(
    last_pos
  ) == pack_addr_q));
`endif

endmodule
