// =============================================================================
// cgn_vpu_prefetch.sv
// Residual word prefetch ahead of post-processing
// =============================================================================

module cgn_vpu_prefetch
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg      = CgnBuildCfg,
  parameter int unsigned ResDepth = 32
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   post_push_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the residual placement fields are needed here
  input  cgn_post_cmd_t                          post_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                                   post_ready_o,
  output logic                                   rr_req_valid_o,
  input  logic                                   rr_req_ready_i,
  output spad_addr_t                             rr_req_addr_o,
  input  logic                                   rr_rsp_valid_i,
  input  logic          [    Cfg.ArrayDim*8-1:0] rr_rsp_rdata_i,
  input  logic                                   res_pop_i,
  output logic                                   res_valid_o,
  output logic          [    Cfg.ArrayDim*8-1:0] res_data_o,
  output logic          [$clog2(ResDepth+1)-1:0] res_count_o,
  output logic                                   idle_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned ByteWidth = $clog2(Dim);
  localparam int unsigned CountWidth = $bits(post_i.count);
  localparam int unsigned GroupBits = $bits(post_i.group);
  localparam int unsigned GroupsWidth = $clog2(256 / Dim + 1);
  localparam int unsigned ResCntWidth = $clog2(ResDepth + 1);

  typedef struct packed {
    logic                   residual;
    logic [CountWidth-1:0]  count;
    logic [SampleWidth-1:0] t0;
    logic [GroupBits-1:0]   group;
    logic [8:0]             cout;
    spad_addr_t             res_base;
  } prefetch_cmd_t;

  typedef enum logic [1:0] {
    PfIdle,
    PfStart,
    PfIssue
  } pf_state_e;

  function automatic logic [GroupsWidth-1:0] word_groups(logic [8:0] cout);
    return GroupsWidth'((10'(cout) + 10'(Dim - 1)) >> ByteWidth);
  endfunction

  // ---------------------------------------------------------------------------
  // Command copy
  // ---------------------------------------------------------------------------
  prefetch_cmd_t entry;
  prefetch_cmd_t head;
  logic          head_valid;
  logic          head_pop;

  // Residual needs a full-width map and is ignored on the head layer
  assign entry = '{
      residual: post_i.residual && !post_i.final_layer && (post_i.cout >= 9'(Dim)),
      count: post_i.count,
      t0: post_i.t0,
      group: post_i.group,
      cout: post_i.cout,
      res_base: post_i.res_base
    };

  cgn_fifo #(
    .T    (prefetch_cmd_t),
    .Depth(2)
  ) u_cmd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (post_push_i),
    .in_ready_o (post_ready_o),
    .in_data_i  (entry),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    // verilator lint_off PINCONNECTEMPTY
    // The head valid is all the prefetcher needs
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  pf_state_e                    state_q;
  logic       [ CountWidth-1:0] left_q;
  logic       [GroupsWidth-1:0] stride_q;
  spad_addr_t                   base_q;
  spad_addr_t                   offset_q;
  spad_addr_t                   addr_q;
  logic       [ResCntWidth-1:0] outstanding_q;
  logic                         issue;

  // A read is offered only with room for its word, so responses need no ready
  assign head_pop = head_valid && (state_q == PfIdle);
  assign rr_req_valid_o = (state_q == PfIssue)
                          && ((res_count_o + outstanding_q) < ResCntWidth'(ResDepth));
  assign rr_req_addr_o = addr_q;
  assign issue = rr_req_valid_o && rr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= PfIdle;
      left_q   <= '0;
      stride_q <= '0;
      base_q   <= '0;
      offset_q <= '0;
      addr_q   <= '0;
    end else begin
      case (state_q)
        PfIdle: begin
          if (head_pop && head.residual && (head.count != '0)) begin
            state_q  <= PfStart;
            left_q   <= head.count;
            stride_q <= word_groups(head.cout);
            base_q   <= (head.res_base >> ByteWidth) + spad_addr_t'(head.group);
            offset_q <= spad_addr_t'(head.t0) * spad_addr_t'(word_groups(head.cout));
          end
        end
        PfStart: begin
          addr_q  <= base_q + offset_q;
          state_q <= PfIssue;
        end
        default: begin
          if (issue) begin
            addr_q <= addr_q + spad_addr_t'(stride_q);
            left_q <= left_q - 1'b1;
            if (left_q == CountWidth'(1)) begin
              state_q <= PfIdle;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + ResCntWidth'(issue) - ResCntWidth'(rr_rsp_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Residual words
  // ---------------------------------------------------------------------------
  cgn_vpu_queue #(
    .Width(Dim * 8),
    .Depth(ResDepth)
  ) u_res_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rr_rsp_valid_i),
    // verilator lint_off PINCONNECTEMPTY
    // Room is reserved before each read is issued
    .in_ready_o (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data_i  (rr_rsp_rdata_i),
    .out_valid_o(res_valid_o),
    .out_ready_i(res_pop_i),
    .out_data_o (res_data_o),
    .count_o    (res_count_o)
  );

  assign idle_o = !head_valid && (state_q == PfIdle) && (outstanding_q == '0)
                  && (res_count_o == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rr_req_valid_o && !rr_req_ready_i |=> rr_req_valid_o && $stable(
    rr_req_addr_o
  ));

  // Formal form: reads in flight never exceed the free residual entries
  a_res_room :
  assert property (@(posedge clk_i)
    !rst_ni || ((res_count_o + outstanding_q) <= ResCntWidth'(ResDepth)));

  a_res_head :
  assert property (@(posedge clk_i) !rst_ni || !res_pop_i || res_valid_o);
`endif

endmodule
