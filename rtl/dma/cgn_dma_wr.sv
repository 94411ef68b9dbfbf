// =============================================================================
// cgn_dma_wr.sv
// AXI write engine for completion and result clients
// =============================================================================

module cgn_dma_wr
  import cgn_pkg::*;
  import cgn_axi_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input logic clk_i,
  input logic rst_ni,

  // Clients, completion first then one per lane
  input  logic           req_valid_i [1+Cfg.NumLanes],
  input  cgn_dma_req_t   req_i       [1+Cfg.NumLanes],
  output logic           req_ready_o [1+Cfg.NumLanes],
  input  logic           wdat_valid_i[1+Cfg.NumLanes],
  input  cgn_dma_wdata_t wdat_i      [1+Cfg.NumLanes],
  output logic           wdat_ready_o[1+Cfg.NumLanes],
  output logic           wrsp_valid_o[1+Cfg.NumLanes],
  output cgn_dma_wrsp_t  wrsp_o      [1+Cfg.NumLanes],
  input  logic           wrsp_ready_i[1+Cfg.NumLanes],

  // AXI write channels
  output logic        aw_valid_o,
  output cgn_axi_ax_t aw_o,
  input  logic        aw_ready_i,
  output logic        w_valid_o,
  output cgn_axi_w_t  w_o,
  input  logic        w_ready_i,
  input  logic        b_valid_i,
  input  cgn_axi_b_t  b_i,
  output logic        b_ready_o,

  output logic idle_o
);

  // verilog_format: off
  localparam int unsigned Clients        = 1 + Cfg.NumLanes;
  localparam int unsigned ClientWidth    = $clog2(Clients);
  localparam int unsigned MaxBurst       = 32;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned OutWidth       = $clog2(MaxOutstanding + 1);
  localparam int unsigned RspDepth       = 4;
  localparam int unsigned RspWidth       = $clog2(RspDepth + 1);
  localparam int unsigned CplClient      = 0;
  // verilog_format: on

  typedef logic [ClientWidth-1:0] client_t;

  typedef struct packed {
    client_t    client;
    logic [7:0] beats;
    logic       final_burst;
  } worder_t;

  typedef struct packed {
    ctx_id_t ctx;
    logic    final_burst;
  } binfo_t;

  function automatic axi_id_t client_id(int unsigned client);
    if (client == CplClient) begin
      return axi_id_t'(AxiIdCpl);
    end
    return axi_id_t'(AxiIdResult0) + axi_id_t'(client - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Splitters and response accounting
  // ---------------------------------------------------------------------------
  logic                            split_valid    [Clients];
  dram_addr_t                      split_addr     [Clients];
  logic          [            7:0] split_beats    [Clients];
  logic                            split_final    [Clients];
  ctx_id_t                         split_ctx      [Clients];
  logic                            split_idle     [Clients];
  logic                            split_req_valid[Clients];
  logic                            split_req_ready[Clients];
  logic                            binfo_ready    [Clients];
  logic                            binfo_valid    [Clients];
  binfo_t                          binfo_head     [Clients];
  binfo_t                          binfo_push     [Clients];
  logic                            binfo_pop      [Clients];
  logic                            rsp_push       [Clients];
  logic                            rsp_in_ready   [Clients];
  cgn_dma_wrsp_t                   rsp_push_data  [Clients];
  logic          [   RspWidth-1:0] pending_q      [Clients];
  logic                            eligible       [Clients];
  logic                            grant          [Clients];
  logic                            any_grant;

  logic                            aw_valid_q;
  cgn_axi_ax_t                     aw_q;
  logic                            aw_free;
  logic          [   OutWidth-1:0] outstanding_q;
  logic                            b_done;
  logic                            worder_ready;
  logic                            worder_valid;
  worder_t                         worder_push;
  worder_t                         worder_head;
  logic                            worder_pop;
  logic                            b_valid_q;
  cgn_axi_b_t                      b_q;
  logic          [ClientWidth-1:0] rr_q;

  assign aw_free = !aw_valid_q || aw_ready_i;
  assign b_done  = b_valid_q;

  for (genvar c = 0; c < Clients; c++) begin : g_client
    logic take;
    logic err_q;
    logic b_match;
    logic b_err;

    assign split_req_valid[c]        = req_valid_i[c] && (pending_q[c] != RspWidth'(RspDepth));
    assign req_ready_o[c]            = split_req_ready[c] && (pending_q[c] != RspWidth'(RspDepth));
    assign take                      = grant[c];
    assign binfo_push[c].ctx         = split_ctx[c];
    assign binfo_push[c].final_burst = split_final[c];

    cgn_dma_split #(
      .MaxBeats(MaxBurst)
    ) u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (split_req_valid[c]),
      .req_i        (req_i[c]),
      .req_ready_o  (split_req_ready[c]),
      .burst_valid_o(split_valid[c]),
      .burst_addr_o (split_addr[c]),
      .burst_beats_o(split_beats[c]),
      .burst_final_o(split_final[c]),
      .burst_ctx_o  (split_ctx[c]),
      .burst_take_i (take),
      .idle_o       (split_idle[c])
    );

    cgn_fifo #(
      .T    (binfo_t),
      .Depth(MaxOutstanding)
    ) u_binfo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take),
      .in_ready_o (binfo_ready[c]),
      .in_data_i  (binfo_push[c]),
      .out_valid_o(binfo_valid[c]),
      .out_ready_i(binfo_pop[c]),
      .out_data_o (binfo_head[c]),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
    );

    // Response per client request, error if any of its bursts failed
    assign b_match              = b_valid_q && (b_q.id == client_id(c));
    assign b_err                = b_q.resp[1];
    assign binfo_pop[c]         = b_match;
    assign rsp_push[c]          = b_match && binfo_head[c].final_burst;
    assign rsp_push_data[c].ctx = binfo_head[c].ctx;
    assign rsp_push_data[c].err = err_q || b_err;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_q        <= 1'b0;
        pending_q[c] <= '0;
      end else begin
        if (b_match) begin
          err_q <= binfo_head[c].final_burst ? 1'b0 : (err_q || b_err);
        end
        if ((req_valid_i[c] && req_ready_o[c]) && !(wrsp_valid_o[c] && wrsp_ready_i[c])) begin
          pending_q[c] <= pending_q[c] + 1'b1;
        end else if (!(req_valid_i[c] && req_ready_o[c]) && (wrsp_valid_o[c] && wrsp_ready_i[c])) begin
          pending_q[c] <= pending_q[c] - 1'b1;
        end
      end
    end

    cgn_fifo #(
      .T    (cgn_dma_wrsp_t),
      .Depth(RspDepth)
    ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rsp_push[c]),
      .in_ready_o (rsp_in_ready[c]),
      .in_data_i  (rsp_push_data[c]),
      .out_valid_o(wrsp_valid_o[c]),
      .out_ready_i(wrsp_ready_i[c]),
      .out_data_o (wrsp_o[c]),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
    );

    assign eligible[c] = split_valid[c] && binfo_ready[c] && aw_free && worder_ready &&
                         (outstanding_q != OutWidth'(MaxOutstanding));
  end

  // ---------------------------------------------------------------------------
  // Address arbitration, completion first then lanes round robin
  // ---------------------------------------------------------------------------
  always_comb begin
    logic        found;
    int unsigned lane;
    for (int c = 0; c < Clients; c++) begin
      grant[c] = 1'b0;
    end
    found = eligible[CplClient];
    grant[CplClient] = eligible[CplClient];
    for (int unsigned offset = 0; offset < Cfg.NumLanes; offset++) begin
      lane = int'(rr_q) + offset;
      if (lane >= Cfg.NumLanes) begin
        lane = lane - Cfg.NumLanes;
      end
      if (!found && eligible[1+lane]) begin
        grant[1+lane] = 1'b1;
        found         = 1'b1;
      end
    end
  end

  always_comb begin
    any_grant   = 1'b0;
    worder_push = '0;
    for (int c = 0; c < Clients; c++) begin
      if (grant[c]) begin
        any_grant = 1'b1;
        worder_push.client = client_t'(c);
        worder_push.beats = split_beats[c];
        worder_push.final_burst = split_final[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_q          <= '0;
      rr_q          <= '0;
      outstanding_q <= '0;
    end else begin
      if (aw_free) begin
        aw_valid_q <= any_grant;
      end
      for (int c = 0; c < Clients; c++) begin
        if (grant[c]) begin
          aw_q.id    <= client_id(c);
          aw_q.addr  <= split_addr[c];
          aw_q.len   <= split_beats[c] - 8'd1;
          aw_q.size  <= AxiSize32B;
          aw_q.burst <= AxiBurstIncr;
          aw_q.lock  <= 1'b0;
          aw_q.cache <= 4'b0010;
          aw_q.prot  <= 3'b000;
          aw_q.qos   <= 4'd0;
          if (c != CplClient) begin
            rr_q <= (c == Clients - 1) ? '0 : client_t'(c);
          end
        end
      end
      if (any_grant && !b_done) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!any_grant && b_done) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // ---------------------------------------------------------------------------
  // Write data in address order
  // ---------------------------------------------------------------------------
  logic             w_in_valid;
  logic             w_in_ready;
  cgn_axi_w_t       w_in;
  logic       [7:0] w_count_q;
  logic             w_last;
  logic             w_push;
  logic             w_client_last;

  cgn_fifo #(
    .T    (worder_t),
    .Depth(MaxOutstanding)
  ) u_worder (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (any_grant),
    .in_ready_o (worder_ready),
    .in_data_i  (worder_push),
    .out_valid_o(worder_valid),
    .out_ready_i(worder_pop),
    .out_data_o (worder_head),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    w_in_valid    = 1'b0;
    w_in          = '0;
    w_client_last = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      wdat_ready_o[c] = worder_valid && (worder_head.client == client_t'(c)) && w_in_ready;
      if (worder_valid && (worder_head.client == client_t'(c))) begin
        w_in_valid    = wdat_valid_i[c];
        w_in.data     = wdat_i[c].data;
        w_in.strb     = wdat_i[c].strb;
        w_client_last = wdat_i[c].last;
      end
    end
    w_in.last = w_last;
  end

  assign w_last     = (w_count_q == worder_head.beats - 8'd1);
  assign w_push     = w_in_valid && w_in_ready;
  assign worder_pop = w_push && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_push) begin
      w_count_q <= w_last ? '0 : (w_count_q + 8'd1);
    end
  end

  cgn_fifo #(
    .T    (cgn_axi_w_t),
    .Depth(2)
  ) u_w (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (w_in_valid),
    .in_ready_o (w_in_ready),
    .in_data_i  (w_in),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (w_o),
    // Occupancy is not needed here
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o    ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  assign b_ready_o = rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else begin
      b_valid_q <= b_valid_i;
      if (b_valid_i) begin
        b_q <= b_i;
      end
    end
  end

  always_comb begin
    idle_o = !aw_valid_q && (outstanding_q == '0) && !b_valid_q;
    for (int c = 0; c < Clients; c++) begin
      idle_o = idle_o && split_idle[c] && (pending_q[c] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Stability helpers, so every check below is a single expression
  logic        aw_hold_q;
  cgn_axi_ax_t aw_prev_q;
  logic        w_hold_q;
  cgn_axi_w_t  w_prev_q;
  logic        wdat_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_q   <= 1'b0;
      aw_prev_q   <= '0;
      w_hold_q    <= 1'b0;
      w_prev_q    <= '0;
      wdat_hold_q <= 1'b0;
    end else begin
      aw_hold_q   <= aw_valid_o && !aw_ready_i;
      aw_prev_q   <= aw_o;
      w_hold_q    <= w_valid_o && !w_ready_i;
      w_prev_q    <= w_o;
      wdat_hold_q <= w_in_valid && !w_in_ready;
    end
  end

  logic [Clients-1:0] b_hits;

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      b_hits[c] = b_valid_q && (b_q.id == client_id(c));
    end
  end

  a_aw_stable :
  assert property (@(posedge clk_i) !rst_ni || !aw_hold_q || (aw_valid_o && aw_o == aw_prev_q));

  a_aw_page :
  assert property (@(posedge clk_i)
    !rst_ni || !aw_valid_o || ({1'b0, aw_o.addr[11:5]} + {1'b0, aw_o.len}) < 9'd128);

  a_w_stable :
  assert property (@(posedge clk_i) !rst_ni || !w_hold_q || (w_valid_o && w_o == w_prev_q));

  a_wdat_stable :
  assert property (@(posedge clk_i) !rst_ni || !wdat_hold_q || w_in_valid);

  // A client marks exactly the final beat of its request
  a_wdat_last :
  assert property (@(posedge clk_i)
    !rst_ni || !w_push || (w_client_last == (w_last && worder_head.final_burst)));

  a_outstanding :
  assert property (@(posedge clk_i) !rst_ni || outstanding_q <= OutWidth'(MaxOutstanding));

  a_b_known :
  assert property (@(posedge clk_i)
    !rst_ni || !b_valid_q || (b_hits != '0 && (b_hits & (b_hits - 1'b1)) == '0));

  for (genvar c = 0; c < Clients; c++) begin : g_check
    a_b_expected :
    assert property (@(posedge clk_i) !rst_ni || !b_hits[c] || binfo_valid[c]);

    a_rsp_room :
    assert property (@(posedge clk_i) !rst_ni || !rsp_push[c] || rsp_in_ready[c]);

    a_pending :
    assert property (@(posedge clk_i) !rst_ni || pending_q[c] <= RspWidth'(RspDepth));
  end
`endif

endmodule
