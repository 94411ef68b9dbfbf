// =============================================================================
// cgn_seq.sv
// Layer sequencer
// =============================================================================

module cgn_seq
  import cgn_pkg::*;
  import cgn_seq_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               in_valid_i,
  input  cgn_ctx_t                           in_chunk_i,
  output logic                               in_ready_o,
  output logic                               in_consumed_o,
  input  cgn_slot_info_t                     slot_info_i       [Cfg.NumSlots],
  output logic                               prog_req_valid_o,
  output slot_id_t                           prog_req_slot_o,
  output logic            [  LayerWidth-1:0] prog_req_layer_o,
  input  logic                               prog_rsp_valid_i,
  input  cgn_layer_t                         prog_rsp_i,
  output logic                               wgt_req_valid_o,
  output cgn_dma_req_t                       wgt_req_o,
  input  logic                               wgt_req_ready_i,
  output logic                               prm_req_valid_o,
  output cgn_dma_req_t                       prm_req_o,
  input  logic                               prm_req_ready_i,
  output logic                               win_cmd_valid_o,
  output cgn_win_cmd_t                       win_cmd_o,
  input  logic                               win_cmd_ready_i,
  input  logic                               spad_wr_empty_i,
  output logic                               pass_valid_o,
  output cgn_pass_cmd_t                      pass_o,
  input  logic                               pass_ready_i,
  input  logic                               mxu_idle_i,
  input  logic                               mxu_busy_i,
  output logic                               post_valid_o,
  output cgn_post_cmd_t                      post_o,
  input  logic                               post_ready_i,
  input  logic                               post_done_i,
  output logic                               param_valid_o,
  output cgn_param_cmd_t                     param_o,
  input  logic                               param_ready_i,
  input  logic                               param_done_i,
  output logic                               dw_valid_o,
  output cgn_dw_cmd_t                        dw_o,
  input  logic                               dw_ready_i,
  input  logic                               dw_done_i,
  // Posts and depthwise commands are tracked by their done pulses, so the idle flag is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                               vpu_idle_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                               lane_req_valid_o,
  output ctx_id_t                            lane_req_ctx_o,
  input  logic                               lane_req_ready_i,
  input  cgn_lane_gnt_t                      lane_gnt_i,
  output logic            [Cfg.NumLanes-1:0] lane_start_valid_o,
  output cgn_lane_start_t                    lane_start_o,
  input  logic            [Cfg.NumLanes-1:0] lane_start_ready_i,
  output logic            [             1:0] perf_class_o,
  output logic                               perf_dw_wait_o,
  output logic                               idle_o
);

  localparam int unsigned PostsInFlight = 8;
  localparam int unsigned PostCntWidth = $clog2(PostsInFlight + 1);

  // The final layer's chunk waits for its last post, then for its lane start
  typedef enum logic [1:0] {
    TailIdle,
    TailRun,
    TailStart
  } tail_state_e;

  tail_state_e                         tail_state_q;
  cgn_ctx_t                            chunk_q;
  cgn_ctx_t                            tail_chunk_q;
  logic                                first_busy_q;
  logic                                input_seen_q;
  logic                                input_landed_q;
  logic            [LayerSeqWidth-1:0] layers_done_q;
  logic            [ PostIdxWidth-1:0] posts_done_q;
  logic            [ PostIdxWidth-1:0] posts_seen_q;
  logic            [ PostIdxWidth-1:0] landed_q;
  logic            [   DwCntWidth-1:0] dws_done_q;
  logic            [   DwCntWidth-1:0] dws_seen_q;
  logic            [   DwCntWidth-1:0] dws_landed_q;
  logic            [LayerSeqWidth-1:0] params_done_q;
  logic                                consumed_q;

  // Lane grant
  logic                                lane_req_q;
  logic                                gnt_valid_q;
  logic            [    LaneWidth-1:0] lane_q;
  logic                                bank_q;
  logic            [   FrameWidth-1:0] frames_q;

  // Parameter loader
  logic                                prm_busy_q;
  cgn_seq_param_t                      prm_q;
  logic                                prm_req_sent_q;
  logic                                prm_cmd_sent_q;
  logic                                prm_gate;

  // Window gate
  logic                                win_gate_q;
  logic                                win_release;

  // Depthwise release
  logic                                dw_gate_q;
  logic                                dw_release;
  logic                                dw_hazard_clear;
  logic                                dw_params;
  logic                                dw_inputs;
  logic                                dw_pending;
  logic                                gen_dw_valid;
  cgn_seq_dw_t                         gen_dw;
  logic                                dw_lay_valid;
  logic                                dw_lay_ready;
  logic                                dwgen_busy;

  // Performance class
  localparam int unsigned PassStepWidth = $bits(pass_o.count);

  typedef struct packed {
    cgn_perf_class_t            perf_class;
    logic [PassStepWidth-1:0]   count;
  } array_pass_t;

  logic                                pass_fire;
  array_pass_t                         array_pass;
  logic                                array_push;
  logic                                array_queue_ready;
  logic                                array_queue_valid;
  array_pass_t                         array_queue_head;
  logic                                entry_valid_q;
  logic            [PassStepWidth-1:0] entry_left_q;
  logic                                entry_last_q;
  logic                                entry_free;
  logic                                entry_from_queue;
  logic                                entry_load;
  array_pass_t                         entry_next;
  cgn_perf_class_t                     perf_class_q;

  // Chunk start and sub-units
  logic                                chunk_fire;
  logic                                setup_busy;
  logic                                lay_valid;
  cgn_seq_layer_t                      lay;
  logic                                lay_ready;
  logic                                lay_hold;
  logic                                gen_lay_ready;
  logic                                setup_prm_valid;
  cgn_seq_param_t                      setup_prm;
  logic                                setup_prm_ready;
  logic                                gen_busy;
  logic                                final_start;

  logic                                gen_win_valid;
  cgn_seq_win_t                        gen_win;
  logic                                gen_pass_valid;
  cgn_seq_pass_t                       gen_pass;
  logic                                gen_post_valid;
  cgn_seq_post_t                       gen_post;
  logic                                post_release;
  logic                                post_gate_q;
  logic                                post_params;
  logic                                post_fire;

  // Post completion tracking
  typedef struct packed {
    logic layer_end;
    logic first_layer;
    logic final_layer;
  } track_t;

  logic                      track_in_ready;
  logic                      track_valid;
  track_t                    track_in;
  track_t                    track_out;
  logic   [PostCntWidth-1:0] track_count;
  logic                      layer_finished;

  assign chunk_fire = in_valid_i && in_ready_o;

  // ---------------------------------------------------------------------------
  // Layer setup
  // ---------------------------------------------------------------------------
  cgn_seq_setup #(
    .Cfg(Cfg)
  ) u_setup (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (chunk_fire),
    .ctx_i           (in_chunk_i.ctx),
    .slot_i          (in_chunk_i.slot),
    .layers_i        (slot_info_i[in_chunk_i.slot].layers),
    .samples_i       (in_chunk_i.samples),
    .weight_addr_i   (slot_info_i[in_chunk_i.slot].weight_addr),
    .busy_o          (setup_busy),
    .prog_req_valid_o(prog_req_valid_o),
    .prog_req_slot_o (prog_req_slot_o),
    .prog_req_layer_o(prog_req_layer_o),
    .prog_rsp_valid_i(prog_rsp_valid_i),
    .prog_rsp_i      (prog_rsp_i),
    .lay_valid_o     (lay_valid),
    .lay_o           (lay),
    .lay_ready_i     (lay_ready),
    .dw_lay_valid_o  (dw_lay_valid),
    .dw_lay_ready_i  (dw_lay_ready),
    .prm_valid_o     (setup_prm_valid),
    .prm_o           (setup_prm),
    .prm_ready_i     (setup_prm_ready)
  );

  // ---------------------------------------------------------------------------
  // Loop nest and command queues
  // ---------------------------------------------------------------------------
  cgn_seq_gen #(
    .Cfg(Cfg)
  ) u_gen (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lay_valid_i  (lay_valid && !lay_hold),
    .lay_i        (lay),
    .lay_ready_o  (gen_lay_ready),
    .final_start_o(final_start),
    .busy_o       (gen_busy),
    .tile_valid_o (wgt_req_valid_o),
    .tile_o       (wgt_req_o),
    .tile_ready_i (wgt_req_ready_i),
    .win_valid_o  (gen_win_valid),
    .win_o        (gen_win),
    .win_ready_i  (win_cmd_ready_i && win_release),
    .pass_valid_o (gen_pass_valid),
    .pass_o       (gen_pass),
    .pass_ready_i (pass_ready_i),
    .post_valid_o (gen_post_valid),
    .post_o       (gen_post),
    .post_ready_i (post_ready_i && post_release)
  );

  // ---------------------------------------------------------------------------
  // Depthwise loop
  // ---------------------------------------------------------------------------
  cgn_seq_dwgen u_dwgen (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .lay_valid_i(dw_lay_valid),
    .lay_i      (lay),
    .lay_ready_o(dw_lay_ready),
    .busy_o     (dwgen_busy),
    .dw_valid_o (gen_dw_valid),
    .dw_o       (gen_dw),
    .dw_ready_i (dw_ready_i && dw_release)
  );

  // A final layer of the next chunk waits until the lane of the chunk before
  // it has started, because the lane grant and frame count are held once.
  assign lay_hold  = lay.final_layer && (tail_state_q != TailIdle);
  assign lay_ready = gen_lay_ready && !lay_hold;

  // ---------------------------------------------------------------------------
  // Landed writes
  // ---------------------------------------------------------------------------
  // A post or depthwise command has landed once wr_empty was seen high at least
  // one cycle after its done count was registered. The counts run across
  // chunks. The chunk input lands at the first such wr_empty after the chunk
  // was accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posts_done_q   <= '0;
      posts_seen_q   <= '0;
      landed_q       <= '0;
      dws_seen_q     <= '0;
      dws_landed_q   <= '0;
      input_seen_q   <= 1'b0;
      input_landed_q <= 1'b0;
    end else begin
      if (post_done_i) begin
        posts_done_q <= posts_done_q + 1'b1;
      end
      posts_seen_q <= posts_done_q;
      dws_seen_q   <= dws_done_q;
      if (spad_wr_empty_i) begin
        landed_q     <= posts_seen_q;
        dws_landed_q <= dws_seen_q;
      end
      if (chunk_fire) begin
        input_seen_q   <= 1'b0;
        input_landed_q <= 1'b0;
      end else begin
        input_seen_q <= 1'b1;
        if (spad_wr_empty_i && input_seen_q) begin
          input_landed_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window release
  // ---------------------------------------------------------------------------
  // The first window of a convolution block waits until the posts it reads
  // have landed (the chunk input in layer 0), and the first window of each
  // channel group of a pointwise block until that group's depthwise output
  // has. The needs only grow, so a released command stays valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_gate_q <= 1'b0;
    end else if (win_cmd_valid_o && win_cmd_ready_i) begin
      win_gate_q <= 1'b0;
    end else begin
      win_gate_q <= gen_win_valid && (!gen_win.input_gate || input_landed_q)
          && (!gen_win.post_gate || post_reached(landed_q, gen_win.post_need)) &&
          (!gen_win.dw_gate || dw_reached(dws_landed_q, gen_win.dw_need));
    end
  end

  assign win_release = !gen_win.gate || win_gate_q;
  assign win_cmd_valid_o = gen_win_valid && win_release;
  assign win_cmd_o = gen_win.cmd;

  assign pass_valid_o = gen_pass_valid;
  assign pass_o = gen_pass.cmd;

  // ---------------------------------------------------------------------------
  // Post release
  // ---------------------------------------------------------------------------
  // The first post of a layer waits until every post before it has landed,
  // because a pointwise layer's passes start without that gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_gate_q <= 1'b0;
    end else if (post_fire) begin
      post_gate_q <= 1'b0;
    end else begin
      post_gate_q <= gen_post_valid && post_reached(landed_q, gen_post.post_need);
    end
  end

  assign post_params = seq_reached(params_done_q, gen_post.seq + 1'b1);
  assign post_release = post_params && (!gen_post.gate || post_gate_q)
      && (!gen_post.cmd.final_layer || gnt_valid_q) && track_in_ready;
  assign post_valid_o = gen_post_valid && post_release;
  assign post_fire = post_valid_o && post_ready_i;

  always_comb begin
    post_o = gen_post.cmd;
    if (gen_post.cmd.final_layer) begin
      post_o.lane = lane_q;
      post_o.bank = bank_q;
    end
  end

  cgn_fifo #(
    .T    (track_t),
    .Depth(PostsInFlight)
  ) u_track_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (post_fire),
    .in_ready_o (track_in_ready),
    .in_data_i  (track_in),
    .out_valid_o(track_valid),
    .out_ready_i(post_done_i),
    .out_data_o (track_out),
    .count_o    (track_count)
  );

  assign track_in.layer_end = gen_post.cmd.layer_end;
  assign track_in.first_layer = gen_post.first_layer;
  assign track_in.final_layer = gen_post.cmd.final_layer;
  assign layer_finished = post_done_i && track_valid && track_out.layer_end;

  // ---------------------------------------------------------------------------
  // Depthwise release
  // ---------------------------------------------------------------------------
  // A depthwise command waits for its parameters and for the posts it depends
  // on to land. Both only grow, so a released command stays valid.
  assign dw_params = seq_reached(params_done_q, gen_dw.seq + 1'b1);
  assign dw_inputs = post_reached(landed_q, gen_dw.need) && (!gen_dw.input_gate || input_landed_q);
  assign dw_hazard_clear = dw_params && dw_inputs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_gate_q <= 1'b0;
    end else if (dw_valid_o && dw_ready_i) begin
      dw_gate_q <= 1'b0;
    end else begin
      dw_gate_q <= gen_dw_valid && dw_hazard_clear;
    end
  end

  assign dw_release      = dw_gate_q;
  assign dw_valid_o      = gen_dw_valid && dw_release;
  assign dw_o            = gen_dw.cmd;

  // ---------------------------------------------------------------------------
  // Parameter loads
  // ---------------------------------------------------------------------------
  // Layers take the two buffers in turn across chunks. A load into buffer
  // (seq & 1) waits for every post of layer seq - 2, the last user of that
  // buffer.
  assign setup_prm_ready = !prm_busy_q;
  assign prm_gate        = prm_busy_q && seq_reached(layers_done_q + 1'b1, prm_q.seq);

  assign prm_req_valid_o = prm_gate && !prm_req_sent_q;
  assign prm_req_o.addr  = prm_q.addr;
  assign prm_req_o.beats = BeatsWidth'(ParamBlockBytes / BeatBytes);
  assign prm_req_o.ctx   = prm_q.ctx;

  assign param_valid_o   = prm_gate && !prm_cmd_sent_q;
  assign param_o.pbuf    = prm_q.seq[0];
  assign param_o.ctx     = prm_q.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_busy_q     <= 1'b0;
      prm_q          <= '0;
      prm_req_sent_q <= 1'b0;
      prm_cmd_sent_q <= 1'b0;
    end else if (!prm_busy_q) begin
      if (setup_prm_valid) begin
        prm_busy_q <= 1'b1;
        prm_q      <= setup_prm;
      end
    end else begin
      if (prm_req_valid_o && prm_req_ready_i) begin
        prm_req_sent_q <= 1'b1;
      end
      if (param_valid_o && param_ready_i) begin
        prm_cmd_sent_q <= 1'b1;
      end
      if ((prm_req_sent_q || (prm_req_valid_o && prm_req_ready_i))
          && (prm_cmd_sent_q || (param_valid_o && param_ready_i))) begin
        prm_busy_q     <= 1'b0;
        prm_req_sent_q <= 1'b0;
        prm_cmd_sent_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk control
  // ---------------------------------------------------------------------------
  // A new chunk is taken once the layer setup has pushed every layer of the one
  // before and that chunk's first layer has read its input, so its setup and
  // parameter loads run while the previous chunk's last layers do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_state_q  <= TailIdle;
      chunk_q       <= '0;
      tail_chunk_q  <= '0;
      first_busy_q  <= 1'b0;
      layers_done_q <= '0;
      dws_done_q    <= '0;
      params_done_q <= '0;
      consumed_q    <= 1'b0;
      lane_req_q    <= 1'b0;
      gnt_valid_q   <= 1'b0;
      lane_q        <= '0;
      bank_q        <= 1'b0;
      frames_q      <= '0;
    end else begin
      consumed_q <= 1'b0;

      if (param_done_i) begin
        params_done_q <= params_done_q + 1'b1;
      end
      if (dw_done_i) begin
        dws_done_q <= dws_done_q + 1'b1;
      end
      if (layer_finished) begin
        layers_done_q <= layers_done_q + 1'b1;
        consumed_q    <= track_out.first_layer;
      end

      if (chunk_fire) begin
        chunk_q      <= in_chunk_i;
        first_busy_q <= 1'b1;
      end else if (layer_finished && track_out.first_layer) begin
        first_busy_q <= 1'b0;
      end

      if (final_start) begin
        lane_req_q <= 1'b1;
        frames_q   <= FrameWidth'(lay.t_out);
      end else if (lane_req_valid_o && lane_req_ready_i) begin
        lane_req_q  <= 1'b0;
        gnt_valid_q <= 1'b1;
        lane_q      <= lane_gnt_i.lane;
        bank_q      <= lane_gnt_i.bank;
      end

      unique case (tail_state_q)
        TailIdle: begin
          if (final_start) begin
            tail_state_q <= TailRun;
            tail_chunk_q <= chunk_q;
          end
        end
        TailRun: begin
          if (layer_finished && track_out.final_layer) begin
            tail_state_q <= TailStart;
          end
        end
        TailStart: begin
          if (lane_start_ready_i[lane_q]) begin
            tail_state_q <= TailIdle;
            gnt_valid_q  <= 1'b0;
          end
        end
        default: tail_state_q <= TailIdle;
      endcase
    end
  end

  assign in_ready_o       = !setup_busy && !first_busy_q;
  assign in_consumed_o    = consumed_q;

  assign lane_req_valid_o = lane_req_q;
  assign lane_req_ctx_o   = tail_chunk_q.ctx;

  always_comb begin
    lane_start_valid_o         = '0;
    lane_start_valid_o[lane_q] = (tail_state_q == TailStart);
  end

  assign lane_start_o.chunk  = tail_chunk_q;
  assign lane_start_o.bank   = bank_q;
  assign lane_start_o.frames = frames_q;

  // ---------------------------------------------------------------------------
  // Array class
  // ---------------------------------------------------------------------------
  // The array takes the next pass while the vectors of the one before are
  // still entering, so the class follows a copy of the array's pass queue and
  // changes with the last vector of each pass. The class of the last pass is
  // held until the array is idle.
  assign pass_fire  = pass_valid_o && pass_ready_i;
  assign array_pass = '{perf_class: gen_pass.perf_class, count: gen_pass.cmd.count};

  assign entry_free       = !entry_valid_q || (mxu_busy_i && entry_last_q);
  assign entry_from_queue = entry_free && array_queue_valid;
  assign entry_load       = entry_from_queue || (entry_free && pass_fire);
  assign entry_next       = entry_from_queue ? array_queue_head : array_pass;
  assign array_push       = pass_fire && !(entry_free && !array_queue_valid);

  cgn_fifo #(
    .T    (array_pass_t),
    .Depth(2)
  ) u_array_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (array_push),
    .in_ready_o (array_queue_ready),
    .in_data_i  (array_pass),
    .out_valid_o(array_queue_valid),
    .out_ready_i(entry_from_queue),
    .out_data_o (array_queue_head),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      entry_left_q  <= '0;
      entry_last_q  <= 1'b0;
      perf_class_q  <= '0;
    end else if (entry_load) begin
      entry_valid_q <= 1'b1;
      entry_left_q  <= entry_next.count;
      entry_last_q  <= (entry_next.count == PassStepWidth'(1));
      perf_class_q  <= entry_next.perf_class;
    end else if (entry_free) begin
      entry_valid_q <= 1'b0;
    end else if (mxu_busy_i) begin
      entry_left_q <= entry_left_q - 1'b1;
      entry_last_q <= (entry_left_q == PassStepWidth'(2));
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign perf_class_o = mxu_idle_i ? '0 : perf_class_q;
  assign dw_pending = !dw_reached(dws_landed_q, gen_win.dw_need);
  assign perf_dw_wait_o = gen_win_valid && gen_win.dw_gate && dw_pending;
  assign idle_o = !setup_busy && !first_busy_q && (tail_state_q == TailIdle);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_win_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    win_cmd_valid_o && !win_cmd_ready_i |=> win_cmd_valid_o && $stable(
      win_cmd_o
  ));

  a_post_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_valid_o && !post_ready_i |=> post_valid_o && $stable(
      post_o
  ));

  a_prm_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prm_req_valid_o && !prm_req_ready_i |=> prm_req_valid_o && $stable(
      prm_req_o
  ));

  a_param_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    param_valid_o && !param_ready_i |=> param_valid_o && $stable(
      param_o
  ));

  a_lane_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_req_valid_o && !lane_req_ready_i |=> lane_req_valid_o && $stable(
      lane_req_ctx_o
  ));

  a_lane_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|lane_start_valid_o) && !(|(lane_start_valid_o & lane_start_ready_i))
    |=> $stable(
      lane_start_valid_o
  ) && $stable(
      lane_start_o
  ));

  a_post_done_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_done_i |-> track_valid);

  a_chunk_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chunk_fire |-> !setup_busy && !first_busy_q);

  a_no_work_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !gen_busy && !dwgen_busy && !prm_busy_q && track_count == '0 && !post_done_i
        && !dw_done_i && !param_done_i);

  a_final_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    final_start |-> tail_state_q == TailIdle && !lane_req_q && !gnt_valid_q);

  a_final_post_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_valid_o && post_o.final_layer |-> gnt_valid_q);

  a_win_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    win_cmd_valid_o |-> (!gen_win.input_gate || input_landed_q)
        && (!gen_win.post_gate || post_reached(
      landed_q, gen_win.post_need
  )) && (!gen_win.dw_gate || dw_reached(
      dws_landed_q, gen_win.dw_need
  )));

  a_post_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    post_valid_o && gen_post.gate |-> post_reached(
      landed_q, gen_post.post_need
  ));

  a_dw_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dw_valid_o |-> post_reached(
      landed_q, gen_dw.need
  ) && (!gen_dw.input_gate || input_landed_q));

  a_array_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_push |-> array_queue_ready);

  a_array_vector_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mxu_busy_i |-> entry_valid_q);

  a_array_pass_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_fire |-> gen_pass.cmd.count != '0);

  a_dw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dw_valid_o && !dw_ready_i |=> dw_valid_o && $stable(
      dw_o
  ));

`endif

endmodule
