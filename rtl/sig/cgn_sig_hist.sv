// =============================================================================
// cgn_sig_hist.sv
// Byte histogram with parallel-prefix rank search
// =============================================================================

module cgn_sig_hist #(
  parameter int unsigned CountWidth = 13
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,
  input  logic                  inc_valid_i,
  input  logic [7:0]            inc_bin_i,
  input  logic                  query_valid_i,
  input  logic [CountWidth-1:0] query_rank_i,
  output logic                  query_ready_o,
  output logic                  result_valid_o,
  output logic [7:0]            result_bin_o,
  output logic [CountWidth-1:0] result_below_o
);

  localparam int unsigned NumBins   = 256;
  localparam int unsigned NumGroups = 16;
  localparam int unsigned GroupBins = 16;
  localparam int unsigned ScanSteps = 4;

  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [2:0] {
    RankIdle,
    RankGroupScan,
    RankGroupPick,
    RankBinLoad,
    RankBinScan,
    RankBinPick
  } rank_state_e;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  count_t bin_count_q [NumBins];
  count_t group_count_q[NumGroups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bin = 0; bin < NumBins; bin++) begin
        bin_count_q[bin] <= '0;
      end
      for (int group = 0; group < NumGroups; group++) begin
        group_count_q[group] <= '0;
      end
    end else if (clear_i) begin
      for (int bin = 0; bin < NumBins; bin++) begin
        bin_count_q[bin] <= '0;
      end
      for (int group = 0; group < NumGroups; group++) begin
        group_count_q[group] <= '0;
      end
    end else if (inc_valid_i) begin
      bin_count_q[inc_bin_i]        <= bin_count_q[inc_bin_i] + 1'b1;
      group_count_q[inc_bin_i[7:4]] <= group_count_q[inc_bin_i[7:4]] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rank search
  // ---------------------------------------------------------------------------
  // An inclusive prefix over 16 values takes four doubling steps. The group
  // holding the rank is the first whose prefix exceeds it, then the same scan
  // runs over the 16 bins of that group.
  rank_state_e          state_q;
  logic [1:0]           step_q;
  count_t               prefix_q [NumGroups];
  count_t               rank_q;
  count_t               below_q;
  logic [3:0]           group_q;
  logic [NumGroups-1:0] above;
  logic [3:0]           first_above;
  count_t               below_first;

  always_comb begin
    for (int index = 0; index < NumGroups; index++) begin
      above[index] = (rank_q < prefix_q[index]);
    end
    first_above = 4'(NumGroups - 1);
    for (int index = NumGroups - 1; index >= 0; index--) begin
      if (above[index]) begin
        first_above = 4'(index);
      end
    end
    below_first = (first_above == '0) ? '0 : prefix_q[first_above-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RankIdle;
      step_q         <= '0;
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= 1'b0;
      case (state_q)
        RankIdle: begin
          if (query_valid_i) begin
            state_q <= RankGroupScan;
            step_q  <= '0;
          end
        end
        RankGroupScan: begin
          step_q <= step_q + 1'b1;
          if (step_q == 2'(ScanSteps - 1)) begin
            state_q <= RankGroupPick;
          end
        end
        RankGroupPick: begin
          state_q <= RankBinLoad;
        end
        RankBinLoad: begin
          state_q <= RankBinScan;
          step_q  <= '0;
        end
        RankBinScan: begin
          step_q <= step_q + 1'b1;
          if (step_q == 2'(ScanSteps - 1)) begin
            state_q <= RankBinPick;
          end
        end
        RankBinPick: begin
          state_q        <= RankIdle;
          result_valid_o <= 1'b1;
        end
        default: begin
          state_q <= RankIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    case (state_q)
      RankIdle: begin
        rank_q   <= query_rank_i;
        prefix_q <= group_count_q;
      end
      RankGroupScan, RankBinScan: begin
        for (int index = 0; index < NumGroups; index++) begin
          if (index >= (1 << step_q)) begin
            prefix_q[index] <= prefix_q[index] + prefix_q[index-(1<<step_q)];
          end
        end
      end
      RankGroupPick: begin
        group_q <= first_above;
        below_q <= below_first;
        rank_q  <= rank_q - below_first;
      end
      RankBinLoad: begin
        for (int index = 0; index < GroupBins; index++) begin
          prefix_q[index] <= bin_count_q[GroupBins*group_q+index];
        end
      end
      RankBinPick: begin
        result_bin_o   <= {group_q, first_above};
        result_below_o <= below_q + below_first;
      end
      default: begin
      end
    endcase
  end

  assign query_ready_o = (state_q == RankIdle);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The rank always falls inside the counted samples
  a_rank_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == RankGroupPick || state_q == RankBinPick) |-> above != '0);

  a_no_inc_while_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != RankIdle |-> !inc_valid_i && !clear_i);

  a_no_count_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inc_valid_i |-> group_count_q[inc_bin_i[7:4]] != '1);
`endif

endmodule
