// =============================================================================
// cgn_beam_queue.sv
// Sorted-insertion survivor queue with hash merge
// =============================================================================

module cgn_beam_queue
  import cgn_pkg::*;
  import cgn_beam_pkg::*;
#(
    parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
    parameter int unsigned HashWidth = HashMaxWidth
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic            [  BeamWidth-1:0] width_i,
    input  logic                              cand_valid_i,
    output logic                              cand_ready_o,
    input  cgn_beam_entry_t                   cand_i,
    output cgn_beam_entry_t                   entry_o     [Cfg.MaxBeam],
    output logic            [Cfg.MaxBeam-1:0] valid_o,
    output logic                              busy_o
);

  localparam int unsigned Depth = Cfg.MaxBeam;
  localparam int unsigned MergeCycles = 5;
  localparam int unsigned StepWidth = $clog2(MergeCycles + 1);

  localparam hash_t KeyMask = hash_t'((64'd1 << HashWidth) - 64'd1);

  cgn_beam_entry_t                 entry_q      [Depth];
  logic            [    Depth-1:0] valid_q;

  logic                            offer;
  logic            [    Depth-1:0] hit;
  logic            [    Depth-1:0] hit_or_above;
  logic                            hit_any;
  cgn_beam_entry_t                 hit_entry;

  logic                            insert;
  cgn_beam_entry_t                 insert_entry;
  logic            [    Depth-1:0] not_below;
  logic                            remove;

  cgn_beam_entry_t                 next_entry   [Depth];
  logic            [    Depth-1:0] next_valid;

  logic            [StepWidth-1:0] merge_step_q;
  cgn_beam_entry_t                 merge_old_q;
  cgn_beam_entry_t                 merge_new_q;
  logic                            keep_old_q;
  score_t                          merge_pb;
  score_t                          merge_pnb;
  score_t                          merge_score;
  logic                            reinsert;
  cgn_beam_entry_t                 merged;

  function automatic hash_t key(hash_t value);
    return value & KeyMask;
  endfunction

  function automatic logic in_width(int unsigned position, logic [BeamWidth-1:0] limit);
    return position < int'(limit);
  endfunction

  // ---------------------------------------------------------------------------
  // Hash compare
  // ---------------------------------------------------------------------------
  assign cand_ready_o = (merge_step_q == '0);
  assign offer        = cand_valid_i && cand_ready_o && (cand_i.score != ScoreZero);

  always_comb begin
    logic seen;
    hit_entry = '0;
    for (int j = 0; j < Depth; j++) begin
      hit[j] = valid_q[j] && (key(entry_q[j].hash) == key(cand_i.hash));
      if (hit[j]) begin
        hit_entry = hit_entry | entry_q[j];
      end
    end
    seen = 1'b0;
    for (int j = 0; j < Depth; j++) begin
      seen            = seen || hit[j];
      hit_or_above[j] = seen;
    end
  end

  assign hit_any      = hit_or_above[Depth-1];
  assign remove       = offer && hit_any;

  // ---------------------------------------------------------------------------
  // Insert position
  // ---------------------------------------------------------------------------
  assign reinsert     = (merge_step_q == StepWidth'(MergeCycles));
  assign insert       = reinsert || (offer && !hit_any);
  assign insert_entry = reinsert ? merged : cand_i;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      not_below[j] = valid_q[j] && (entry_q[j].score >= insert_entry.score);
    end
  end

  // ---------------------------------------------------------------------------
  // Next queue contents
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      next_entry[j] = entry_q[j];
      next_valid[j] = valid_q[j];
      if (remove && hit_or_above[j]) begin
        if (j + 1 < Depth) begin
          next_entry[j] = entry_q[(j+1)%Depth];
          next_valid[j] = valid_q[(j+1)%Depth];
        end else begin
          next_valid[j] = 1'b0;
        end
      end else if (insert && !not_below[j]) begin
        if (j == 0 || not_below[(j+Depth-1)%Depth]) begin
          next_entry[j] = insert_entry;
          next_valid[j] = in_width(j, width_i);
        end else begin
          next_entry[j] = entry_q[(j+Depth-1)%Depth];
          next_valid[j] = valid_q[(j+Depth-1)%Depth] && in_width(j, width_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= next_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Depth; j++) begin
      entry_q[j] <= next_entry[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Merge of a hash match
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_step_q <= '0;
    end else if (remove) begin
      merge_step_q <= StepWidth'(1);
    end else if (reinsert) begin
      merge_step_q <= '0;
    end else if (merge_step_q != '0) begin
      merge_step_q <= merge_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (remove) begin
      merge_old_q <= hit_entry;
      merge_new_q <= cand_i;
      keep_old_q  <= (hit_entry.score >= cand_i.score);
    end
  end

  cgn_beam_logadd u_merge_pb (
      .clk_i   (clk_i),
      .enable_i(1'b1),
      .a_i     (merge_old_q.pb),
      .b_i     (merge_new_q.pb),
      .sum_o   (merge_pb)
  );

  cgn_beam_logadd u_merge_pnb (
      .clk_i   (clk_i),
      .enable_i(1'b1),
      .a_i     (merge_old_q.pnb),
      .b_i     (merge_new_q.pnb),
      .sum_o   (merge_pnb)
  );

  cgn_beam_logadd u_merge_score (
      .clk_i   (clk_i),
      .enable_i(1'b1),
      .a_i     (merge_pb),
      .b_i     (merge_pnb),
      .sum_o   (merge_score)
  );

  // The hash is always taken from the entry, which keeps the queue's keys unique
  always_comb begin
    merged       = keep_old_q ? merge_old_q : merge_new_q;
    merged.hash  = merge_old_q.hash;
    merged.pb    = merge_pb;
    merged.pnb   = merge_pnb;
    merged.score = merge_score;
  end

  assign entry_o = entry_q;
  assign valid_o = valid_q;
  assign busy_o  = (merge_step_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic queue_sorted;
  logic queue_unique;
  logic merge_key_absent;
  logic step_legal;

  always_comb begin
    queue_sorted     = 1'b1;
    queue_unique     = 1'b1;
    merge_key_absent = 1'b1;
    for (int j = 0; j + 1 < Depth; j++) begin
      if (valid_q[j+1] && (!valid_q[j] || entry_q[j].score < entry_q[j+1].score)) begin
        queue_sorted = 1'b0;
      end
    end
    for (int j = 0; j < Depth; j++) begin
      for (int k = j + 1; k < Depth; k++) begin
        if (valid_q[j] && valid_q[k] && key(entry_q[j].hash) == key(entry_q[k].hash)) begin
          queue_unique = 1'b0;
        end
      end
      if (merge_step_q != '0 && valid_q[j] && key(entry_q[j].hash) == key(merge_old_q.hash)) begin
        merge_key_absent = 1'b0;
      end
    end
    step_legal = (merge_step_q <= StepWidth'(MergeCycles));
  end

  // One-expression forms, also read by the queue proof
  a_sorted_f :
  assert property (@(posedge clk_i) !rst_ni || queue_sorted);
  a_unique_f :
  assert property (@(posedge clk_i) !rst_ni || queue_unique);
  a_merge_key_f :
  assert property (@(posedge clk_i) !rst_ni || merge_key_absent);
  a_step_f :
  assert property (@(posedge clk_i) !rst_ni || step_legal);

`ifndef FORMAL
  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[Depth-1:1] != '0 |-> queue_sorted);

  a_no_shared_hash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) > 1 |-> queue_unique);

  a_width_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) <= int'(width_i));

  a_cand_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_i && !cand_ready_o |=> cand_valid_i && $stable(
      cand_i
  ));

  a_merge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reinsert |-> !valid_q[Depth-1]);
`endif
`endif

endmodule
