// =============================================================================
// cgn_beam_search.sv
// Survivors, fold and candidate generation for one lane
// =============================================================================

module cgn_beam_search
  import cgn_pkg::*;
  import cgn_beam_pkg::*;
#(
    parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
    parameter int unsigned HashWidth = HashMaxWidth
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic            [           BeamWidth-1:0] width_i,
    input  logic            [          FrameWidth-1:0] frames_i,
    input  logic                                       y_valid_i,
    input  logic            [NumClasses*LogpWidth-1:0] y_i,
    output logic                                       y_ready_o,
    output logic                                       clear_o,
    output logic                                       cand_valid_o,
    output cgn_beam_entry_t                            cand_o,
    input  logic                                       cand_ready_i,
    input  cgn_beam_entry_t                            entry_i     [Cfg.MaxBeam],
    input  logic            [         Cfg.MaxBeam-1:0] valid_i,
    output logic                                       bp_we_o,
    output logic            [          FrameWidth-2:0] bp_frame_o,
    output logic            [         BpWordWidth-1:0] bp_data_o,
    output logic                                       done_o,
    output logic                                       idle_o
);

  localparam int unsigned Depth = Cfg.MaxBeam;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned LastSlot = NumClasses - 1;
  localparam int unsigned DrainStages = 6;

  localparam hash_t KeyMask = hash_t'((64'd1 << HashWidth) - 64'd1);

  typedef logic [NumClasses*LogpWidth-1:0] vec_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    SearchIdle,
    SearchIssue,
    SearchDrain
  } search_state_e;

  search_state_e                     state_q;
  logic            [ FrameWidth-1:0] frame_q;
  logic            [ FrameWidth-1:0] frames_q;
  logic            [  BeamWidth-1:0] width_q;
  logic                              frame_open_q;
  rank_t                             rank_q;
  class_t                            slot_q;
  vec_t                              y_q;

  cgn_beam_entry_t                   surv            [Depth];
  cgn_beam_entry_t                   surv_sel;
  count_t                            count_q;
  logic            [      Depth-1:0] surv_valid_q;

  // Fold pairs of the selected survivor
  logic            [      Depth-1:0] parent_match;
  logic            [      Depth-1:0] child_match;
  logic            [      Depth-1:0] same_last;
  rank_t                             fold_parent;
  logic            [ NumClasses-1:0] fold_drop;
  score_t                            fold_base;

  logic                              stall;
  logic                              issue;
  logic                              issue_last;
  logic                              form;
  logic                              pipe_empty;
  logic            [DrainStages-1:0] last_slot_q;
  logic                              tail_q;

  // Pipeline, stage A to F
  logic                              a_valid_q;
  rank_t                             a_rank_q;
  class_t                            a_slot_q;
  cgn_beam_entry_t                   a_surv_q;
  logic            [      Depth-1:0] a_pick_pb_q;
  logic            [      Depth-1:0] a_pick_score_q;
  rank_t                             a_fold_parent_q;
  logic                              a_fold_ok_q;
  logic            [ NumClasses-1:0] a_fold_drop_q;

  logic                              b_valid;
  cgn_beam_entry_t                   b_entry;
  score_t                            b_fold;
  rank_t                             b_alt_parent;
  class_t                            b_alt_emit;

  logic                              b_valid_q;
  cgn_beam_entry_t                   b_entry_q;
  score_t                            b_fold_q;
  rank_t                             b_alt_parent_q;
  class_t                            b_alt_emit_q;

  logic                              c_valid_q;
  cgn_beam_entry_t                   c_entry_q;
  score_t                            c_fold_q;
  rank_t                             c_alt_parent_q;
  class_t                            c_alt_emit_q;

  logic                              d_valid_q;
  cgn_beam_entry_t                   d_entry_q;
  score_t                            d_fold_q;
  rank_t                             d_alt_parent_q;
  class_t                            d_alt_emit_q;

  score_t                            folded_pnb;
  score_t                            same_score;
  cgn_beam_entry_t                   d_entry;

  logic                              e_valid_q;
  cgn_beam_entry_t                   e_entry_q;
  logic                              f_valid_q;
  cgn_beam_entry_t                   f_entry_q;
  score_t                            score;

  logic                              bp_we_q;
  logic            [ FrameWidth-2:0] bp_frame_q;
  logic            [BpWordWidth-1:0] bp_data_q;
  logic                              done_q;

  function automatic logp_t class_logp(vec_t vec, class_t cls);
    return logp_t'(vec[int'(cls)*LogpWidth+:LogpWidth]);
  endfunction

  function automatic logic key_equal(hash_t a, hash_t b);
    return ((a ^ b) & KeyMask) == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  assign stall = !cand_ready_i;
  assign issue = (state_q == SearchIssue) && !stall && (frame_open_q || y_valid_i);
  assign issue_last = (slot_q == class_t'(LastSlot)) && (count_t'(rank_q) + 1'b1 == count_q);
  assign pipe_empty = !(a_valid_q || b_valid_q || c_valid_q || d_valid_q || e_valid_q || f_valid_q);
  assign form = (state_q == SearchDrain) && tail_q && cand_ready_i;
  assign y_ready_o = issue && !frame_open_q;
  assign clear_o = form || start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SearchIdle;
      frame_q      <= '0;
      frames_q     <= '0;
      width_q      <= BeamWidth'(1);
      frame_open_q <= 1'b0;
      rank_q       <= '0;
      slot_q       <= '0;
    end else begin
      unique case (state_q)
        SearchIdle: begin
          if (start_i) begin
            frame_q      <= '0;
            frames_q     <= frames_i;
            width_q      <= width_i;
            frame_open_q <= 1'b0;
            rank_q       <= '0;
            slot_q       <= '0;
            if (frames_i != '0) begin
              state_q <= SearchIssue;
            end
          end
        end
        SearchIssue: begin
          if (issue) begin
            frame_open_q <= 1'b1;
            if (issue_last) begin
              state_q <= SearchDrain;
            end else if (slot_q == class_t'(LastSlot)) begin
              slot_q <= '0;
              rank_q <= rank_q + 1'b1;
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end
        end
        SearchDrain: begin
          if (form) begin
            frame_q      <= frame_q + 1'b1;
            frame_open_q <= 1'b0;
            rank_q       <= '0;
            slot_q       <= '0;
            if (frame_q + 1'b1 == frames_q) begin
              state_q <= SearchIdle;
            end else begin
              state_q <= SearchIssue;
            end
          end
        end
        default: state_q <= SearchIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_ready_o) begin
      y_q <= y_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Survivors
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      surv_valid_q <= '0;
    end else if (start_i && state_q == SearchIdle) begin
      count_q      <= count_t'(1);
      surv_valid_q <= Depth'(1);
    end else if (form) begin
      count_q      <= count_t'($countones(valid_i));
      surv_valid_q <= valid_i;
    end
  end

  // Survivors are separate registers rather than an array, because synthesis
  // turns an array with an indexed read into a memory
  for (genvar q = 0; q < Depth; q++) begin : g_surv
    cgn_beam_entry_t entry_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q <= '0;
      end else if (start_i && state_q == SearchIdle) begin
        if (q == 0) begin
          entry_q <= '{
              hash: hash_empty(HashWidth),
              parent_hash: '0,
              last: '0,
              pb: ScoreOne,
              pnb: ScoreZero,
              score: ScoreOne,
              parent: '0,
              emit: '0
          };
        end
      end else if (form) begin
        entry_q       <= entry_i[q];
        entry_q.pb    <= renorm_score(entry_i[q].pb, entry_i[0].score);
        entry_q.pnb   <= renorm_score(entry_i[q].pnb, entry_i[0].score);
        entry_q.score <= renorm_score(entry_i[q].score, entry_i[0].score);
      end
    end

    assign surv[q] = entry_q;
  end

  // The last slot of a frame travels as a token even when its candidate is dropped,
  // so the frame period does not depend on which candidates were dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_slot_q <= '0;
      tail_q      <= 1'b0;
    end else begin
      if (!stall) begin
        last_slot_q <= {last_slot_q[DrainStages-2:0], issue && issue_last};
      end
      if (form) begin
        tail_q <= 1'b0;
      end else if (!stall && last_slot_q[DrainStages-1]) begin
        tail_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: survivor select and fold pairs
  // ---------------------------------------------------------------------------
  always_comb begin
    surv_sel = '0;
    for (int q = 0; q < Depth; q++) begin
      if (rank_q == rank_t'(q)) begin
        surv_sel = surv_sel | surv[q];
      end
    end
  end

  // Pairs are found for the survivor being issued only. This needs 2 x MaxBeam
  // hash compares in place of MaxBeam squared when the survivors form.
  always_comb begin
    fold_parent = '0;
    fold_drop   = '0;
    for (int p = 0; p < Depth; p++) begin
      parent_match[p] = surv_valid_q[p] && (surv_sel.last != '0) &&
          key_equal(surv[p].hash, surv_sel.parent_hash);
      child_match[p] = surv_valid_q[p] && (surv[p].last != '0) &&
          key_equal(surv_sel.hash, surv[p].parent_hash);
      same_last[p] = (surv[p].last == surv_sel.last);
      if (parent_match[p]) begin
        fold_parent = fold_parent | rank_t'(p);
      end
      if (child_match[p]) begin
        fold_drop[surv[p].last] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (!stall) begin
      a_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      a_rank_q        <= rank_q;
      a_slot_q        <= slot_q;
      a_surv_q        <= surv_sel;
      a_pick_pb_q     <= parent_match & same_last;
      a_pick_score_q  <= parent_match & ~same_last;
      a_fold_parent_q <= fold_parent;
      a_fold_ok_q     <= (parent_match != '0);
      a_fold_drop_q   <= fold_drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: candidate values
  // ---------------------------------------------------------------------------
  // Survivors hold still for the whole frame, so the fold base is read from
  // them again here through the picks registered in stage A
  always_comb begin
    fold_base = '0;
    for (int p = 0; p < Depth; p++) begin
      if (a_pick_pb_q[p]) begin
        fold_base = fold_base | surv[p].pb;
      end
      if (a_pick_score_q[p]) begin
        fold_base = fold_base | surv[p].score;
      end
    end
  end

  always_comb begin
    b_entry        = a_surv_q;
    b_entry.parent = a_rank_q;
    b_fold         = ScoreZero;
    b_alt_parent   = a_fold_parent_q;
    b_alt_emit     = a_surv_q.last;
    b_valid        = a_valid_q;
    if (a_slot_q == '0) begin
      b_entry.pb = add_score(a_surv_q.score, class_logp(y_q, '0));
      b_entry.pnb = (a_surv_q.last != '0) ?
          add_score(a_surv_q.pnb, class_logp(y_q, a_surv_q.last)) : ScoreZero;
      b_entry.emit = '0;
      if (a_fold_ok_q) begin
        b_fold = add_score(fold_base, class_logp(y_q, a_surv_q.last));
      end
    end else begin
      b_entry.hash = hash_extend(a_surv_q.hash, a_slot_q, HashWidth);
      b_entry.parent_hash = a_surv_q.hash;
      b_entry.last = a_slot_q;
      b_entry.pb = ScoreZero;
      b_entry.pnb = add_score((a_slot_q == a_surv_q.last) ? a_surv_q.pb : a_surv_q.score,
                              class_logp(y_q, a_slot_q));
      b_entry.emit = a_slot_q;
      if (a_fold_drop_q[a_slot_q]) begin
        b_valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else if (!stall) begin
      b_valid_q <= b_valid;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      b_entry_q      <= b_entry;
      b_fold_q       <= b_fold;
      b_alt_parent_q <= b_alt_parent;
      b_alt_emit_q   <= b_alt_emit;
      c_entry_q      <= b_entry_q;
      c_fold_q       <= b_fold_q;
      c_alt_parent_q <= b_alt_parent_q;
      c_alt_emit_q   <= b_alt_emit_q;
      d_entry_q      <= c_entry_q;
      d_fold_q       <= c_fold_q;
      d_alt_parent_q <= c_alt_parent_q;
      d_alt_emit_q   <= c_alt_emit_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages C and D: fold and same-side score
  // ---------------------------------------------------------------------------
  cgn_beam_logadd u_fold (
      .clk_i   (clk_i),
      .enable_i(!stall),
      .a_i     (b_entry_q.pnb),
      .b_i     (b_fold_q),
      .sum_o   (folded_pnb)
  );

  cgn_beam_logadd u_same (
      .clk_i   (clk_i),
      .enable_i(!stall),
      .a_i     (b_entry_q.pb),
      .b_i     (b_entry_q.pnb),
      .sum_o   (same_score)
  );

  always_comb begin
    d_entry     = d_entry_q;
    d_entry.pnb = folded_pnb;
    if (d_fold_q > same_score) begin
      d_entry.parent = d_alt_parent_q;
      d_entry.emit   = d_alt_emit_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages E and F: score
  // ---------------------------------------------------------------------------
  cgn_beam_logadd u_score (
      .clk_i   (clk_i),
      .enable_i(!stall),
      .a_i     (d_entry.pb),
      .b_i     (d_entry.pnb),
      .sum_o   (score)
  );

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      e_entry_q <= d_entry;
      f_entry_q <= e_entry_q;
    end
  end

  always_comb begin
    cand_o       = f_entry_q;
    cand_o.score = score;
  end

  assign cand_valid_o = f_valid_q;

  // ---------------------------------------------------------------------------
  // Back-pointer word
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_we_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      bp_we_q <= form;
      done_q  <= (form && (frame_q + 1'b1 == frames_q)) ||
                 (start_i && (state_q == SearchIdle) && (frames_i == '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (form) begin
      bp_frame_q <= frame_q[FrameWidth-2:0];
      bp_data_q  <= '0;
      for (int q = 0; q < Depth; q++) begin
        bp_data_q[q*BpEntryWidth+:BpEntryWidth] <= valid_i[q] ? {entry_i[q].emit, entry_i[q].parent}
                                                              : '0;
      end
    end
  end

  assign bp_we_o    = bp_we_q;
  assign bp_frame_o = bp_frame_q;
  assign bp_data_o  = bp_data_q;
  assign done_o     = done_q;
  assign idle_o     = (state_q == SearchIdle) && !done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (Depth * BpEntryWidth <= BpWordWidth)
    else $fatal(1, "cgn_beam_search: MaxBeam does not fit the back-pointer word");
    assert (HashWidth >= 8 && HashWidth <= HashMaxWidth)
    else $fatal(1, "cgn_beam_search: HashWidth out of range");
  end

  a_one_parent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> $onehot0(parent_match));

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != SearchIdle |-> count_q != '0 && 32'(count_q) <= 32'(width_q));

  a_form_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) form |-> valid_i[0] && pipe_empty);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SearchIdle);
`endif

endmodule
