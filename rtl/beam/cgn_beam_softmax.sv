// =============================================================================
// cgn_beam_softmax.sv
// Per-frame Q5.13 log-softmax running ahead of the search
// =============================================================================

module cgn_beam_softmax
  import cgn_pkg::*;
  import cgn_beam_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic [          FrameWidth-1:0] frames_i,
    output logic                            rd_en_o,
    output logic [          FrameWidth-2:0] rd_frame_o,
    input  logic [NumClasses*LogpWidth-1:0] rd_data_i,
    output logic                            wr_en_o,
    output logic [          FrameWidth-2:0] wr_frame_o,
    output logic [NumClasses*LogpWidth-1:0] wr_data_o,
    output logic                            y_valid_o,
    output logic [NumClasses*LogpWidth-1:0] y_o,
    input  logic                            y_ready_i,
    output logic                            idle_o
);

  localparam int unsigned VecWidth = NumClasses * LogpWidth;
  localparam int unsigned AheadFrames = 4;
  localparam int unsigned AheadWidth = $clog2(AheadFrames + 1);
  localparam int unsigned ChainSteps = NumClasses - 1;
  localparam int unsigned FrontStages = 3;
  localparam int unsigned Latency = FrontStages + 2 * ChainSteps + 1;

  typedef logic [VecWidth-1:0] vec_t;
  typedef logic [FrameWidth-2:0] frame_t;

  logic   [FrameWidth-1:0] issued_q;
  logic   [FrameWidth-1:0] frames_q;
  logic   [AheadWidth-1:0] in_flight_q;
  logic   [AheadWidth-1:0] fifo_count;
  logic                    issue;
  logic                    push;
  logic                    fifo_ready;

  logic   [   Latency-1:0] valid_q;
  frame_t                  frame_q       [            Latency];
  vec_t                    logits_q      [  1:FrontStages-1];
  logp_t                   pair_max_q    [                2];
  logp_t                   frame_max_q;
  vec_t                    offsets;
  vec_t                    offsets_q     [FrontStages:Latency-1];
  logp_t                   partial       [     ChainSteps+1];

  vec_t                    lp;
  vec_t                    lp_q;
  frame_t                  lp_frame_q;
  logic                    lp_valid_q;

  function automatic logp_t class_logit(vec_t vec, int unsigned cls);
    return logp_t'(vec[cls*LogpWidth+:LogpWidth]);
  endfunction

  function automatic logp_t max_logit(logp_t a, logp_t b);
    return ($signed(a) > $signed(b)) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame issue with credits
  // ---------------------------------------------------------------------------
  assign issue = (issued_q != frames_q) &&
                 ((AheadWidth + 1)'(in_flight_q) + (AheadWidth + 1)'(fifo_count) <
                  (AheadWidth + 1)'(AheadFrames));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q    <= '0;
      frames_q    <= '0;
      in_flight_q <= '0;
    end else begin
      if (start_i) begin
        issued_q <= '0;
        frames_q <= frames_i;
      end else if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (issue && !push) begin
        in_flight_q <= in_flight_q + 1'b1;
      end else if (push && !issue) begin
        in_flight_q <= in_flight_q - 1'b1;
      end
    end
  end

  assign rd_en_o    = issue;
  assign rd_frame_o = issued_q[FrameWidth-2:0];

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      lp_valid_q <= 1'b0;
    end else begin
      valid_q    <= {valid_q[Latency-2:0], issue};
      lp_valid_q <= valid_q[Latency-1];
    end
  end

  // RAM data arrives in stage 0, one cycle after the read
  always_ff @(posedge clk_i) begin
    frame_q[0] <= rd_frame_o;
    for (int s = 1; s < Latency; s++) begin
      frame_q[s] <= frame_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame maximum, stages 0 and 1
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    logits_q[1]   <= rd_data_i;
    pair_max_q[0] <= max_logit(class_logit(rd_data_i, 0), class_logit(rd_data_i, 1));
    pair_max_q[1] <= max_logit(class_logit(rd_data_i, 2), class_logit(rd_data_i, 3));
    logits_q[2]   <= logits_q[1];
    frame_max_q   <= max_logit(max_logit(pair_max_q[0], pair_max_q[1]), class_logit(logits_q[1], 4));
  end

  // ---------------------------------------------------------------------------
  // Offsets from the maximum, stage 2
  // ---------------------------------------------------------------------------
  // Five log zeros give a maximum of LZ13, and the frame is then read as five
  // equal logits, because the search needs one class above log zero.
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      if (frame_max_q == LogZero) begin
        offsets[c*LogpWidth+:LogpWidth] = '0;
      end else if (class_logit(logits_q[2], c) == LogZero) begin
        offsets[c*LogpWidth+:LogpWidth] = LogZero;
      end else begin
        offsets[c*LogpWidth+:LogpWidth] = sat_logp(logp_wide_t'(class_logit(logits_q[2], c)) -
                                                   logp_wide_t'(frame_max_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    offsets_q[FrontStages] <= offsets;
    for (int s = FrontStages + 1; s < Latency; s++) begin
      offsets_q[s] <= offsets_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Normalizer chain, from stage 3
  // ---------------------------------------------------------------------------
  assign partial[0] = class_logit(offsets_q[FrontStages], 0);

  for (genvar step = 0; step < ChainSteps; step++) begin : g_chain
    cgn_beam_logadd #(
        .value_t      (logp_t),
        .FractionWidth(LogpFraction),
        .TableEntries (LogpTableEntries)
    ) u_logadd (
        .clk_i   (clk_i),
        .enable_i(1'b1),
        .a_i     (partial[step]),
        .b_i     (class_logit(offsets_q[FrontStages+2*step], step + 1)),
        .sum_o   (partial[step+1])
    );
  end

  // ---------------------------------------------------------------------------
  // Log-probabilities
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      if (class_logit(offsets_q[Latency-1], c) == LogZero) begin
        lp[c*LogpWidth+:LogpWidth] = LogZero;
      end else begin
        lp[c*LogpWidth+:LogpWidth] = sat_logp(logp_wide_t'(class_logit(offsets_q[Latency-1], c)) -
                                              logp_wide_t'(partial[ChainSteps]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lp_q       <= lp;
    lp_frame_q <= frame_q[Latency-1];
  end

  assign push       = lp_valid_q;
  assign wr_en_o    = lp_valid_q;
  assign wr_frame_o = lp_frame_q;
  assign wr_data_o  = lp_q;

  // ---------------------------------------------------------------------------
  // Frames waiting for the search
  // ---------------------------------------------------------------------------
  cgn_fifo #(
      .T    (vec_t),
      .Depth(AheadFrames)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (lp_q),
      .out_valid_o(y_valid_o),
      .out_ready_i(y_ready_i),
      .out_data_o (y_o),
      .count_o    (fifo_count)
  );

  assign idle_o = (issued_q == frames_q) && (in_flight_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_frames_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> int'(frames_i) <= Cfg.MaxFrames);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_ready);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o && !y_valid_o);

  // The largest offset is 0, so the normalizer stays within 0 to ln NumClasses
  a_normalizer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[Latency-1] |-> $signed(partial[ChainSteps]) >= 0 && $signed(partial[ChainSteps]) <= LogClasses);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (AheadWidth + 1)'(in_flight_q) + (AheadWidth + 1)'(fifo_count) <= (AheadWidth + 1)'(AheadFrames));
`endif

endmodule
