// =============================================================================
// cgn_vpu_dw.sv
// Depthwise convolution engine, four taps per lane per cycle
// =============================================================================

module cgn_vpu_dw
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t    Cfg       = CgnBuildCfg,
  parameter int unsigned GroupBits = 4
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               dw_valid_i,
  input  cgn_dw_cmd_t                        dw_i,
  output logic                               dw_ready_o,
  output logic                               dw_done_o,
  output logic                               busy_o,
  output logic                               prm_rd_en_o,
  output logic                               prm_rd_pbuf_o,
  output logic        [       GroupBits-1:0] prm_rd_group_o,
  input  logic        [ Cfg.ArrayDim*32-1:0] prm_bias_i,
  input  logic        [ Cfg.ArrayDim*16-1:0] prm_mult_i,
  input  logic        [  Cfg.ArrayDim*6-1:0] prm_shift_i,
  input  logic        [Cfg.ArrayDim*128-1:0] prm_weight_i,
  output logic                               req_valid_o,
  input  logic                               req_ready_i,
  output logic                               req_we_o,
  output spad_addr_t                         req_addr_o,
  output logic        [  Cfg.ArrayDim*8-1:0] req_wdata_o,
  input  logic                               rsp_valid_i,
  input  logic        [  Cfg.ArrayDim*8-1:0] rsp_rdata_i
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned ByteWidth = $clog2(Dim);
  localparam int unsigned GroupsWidth = $clog2(256 / Dim + 1);
  localparam int unsigned StepWidth = SampleWidth + 3;
  localparam int unsigned Taps = 4;
  localparam int unsigned WinBanks = 4;
  localparam int unsigned WinRows = 32;
  localparam int unsigned WinSteps = WinBanks * WinRows;
  localparam int unsigned RowWidth = $clog2(WinRows);
  localparam int unsigned DaccWidth = 20;
  localparam int unsigned LaneStages = VpuLaneLatency;

  // Output queue covers the lane pipeline and the port turnaround
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutCntWidth = $clog2(OutDepth + 1);

  typedef logic signed [StepWidth-1:0] step_t;

  typedef enum logic [1:0] {
    DwIdle,
    DwSetup,
    DwRun,
    DwDrain
  } dw_state_e;

  typedef struct packed {
    spad_addr_t          addr;
    logic [VecWidth-1:0] data;
  } out_entry_t;

  // Window banks interleave input steps so that four taps of one quad always
  // fall into four different banks, whatever the dilation.
  function automatic logic [1:0] bank_of(step_t step, logic [1:0] zeros);
    return 2'(step >>> zeros);
  endfunction

  function automatic logic [RowWidth-1:0] row_of(step_t step, logic [1:0] zeros);
    logic [StepWidth-1:0] low_mask;
    low_mask = (StepWidth'(1) << zeros) - 1'b1;
    return RowWidth'(((step >>> (3'(zeros) + 3'd2)) << zeros) | (step & low_mask));
  endfunction

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  dw_state_e                     state_q;
  // verilator lint_off UNUSEDSIGNAL
  // The buffer select is used at the parameter read and ctx is not needed
  cgn_dw_cmd_t                   cmd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [GroupsWidth-1:0] stride_q;
  logic        [            1:0] zeros_q;
  logic        [            1:0] last_quad_q;
  step_t                         span_q;
  step_t                         last_in_q;
  logic                          cmd_take;
  logic                          run_done;

  assign dw_ready_o     = (state_q == DwIdle);
  assign cmd_take       = dw_valid_i && dw_ready_o;
  assign busy_o         = (state_q != DwIdle);
  assign prm_rd_en_o    = cmd_take;
  assign prm_rd_pbuf_o  = dw_i.pbuf;
  assign prm_rd_group_o = dw_i.group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= DwIdle;
      cmd_q       <= '0;
      stride_q    <= '0;
      zeros_q     <= '0;
      last_quad_q <= '0;
      span_q      <= '0;
      last_in_q   <= '0;
    end else begin
      case (state_q)
        DwIdle: begin
          if (cmd_take) begin
            state_q <= DwSetup;
            cmd_q <= dw_i;
            stride_q <= GroupsWidth'((10'(dw_i.channels) + 10'(Dim - 1)) >> ByteWidth);
            zeros_q     <= dw_i.dilation[0] ? 2'd0 : dw_i.dilation[1] ? 2'd1 :
                           dw_i.dilation[2] ? 2'd2 : 2'd3;
            last_quad_q <= 2'((dw_i.kernel - 4'd1) >> 2);
            span_q <= (step_t'(dw_i.kernel) - step_t'(1)) * step_t'(dw_i.dilation);
          end
        end
        DwSetup: begin
          last_in_q  <= step_t'(cmd_q.t0) + step_t'(cmd_q.count) - step_t'(cmd_q.pad) + span_q
                        - step_t'(1);
          state_q <= DwRun;
        end
        DwRun: begin
          if (run_done) begin
            state_q <= DwDrain;
          end
        end
        default: begin
          if (dw_done_o) begin
            state_q <= DwIdle;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Input fetch, each word of the group read once
  // ---------------------------------------------------------------------------
  step_t      fetch_q;
  step_t      written_q;
  spad_addr_t fetch_addr_q;
  step_t      fetch_end;
  step_t      need_low;
  logic       fetch_want;
  logic       read_lock_q;
  logic       read_go;
  logic       write_go;
  logic       out_valid;
  out_entry_t out_head;

  // Steps outside the input are zero taps and are never fetched
  assign fetch_end   = (last_in_q >= step_t'(cmd_q.t_len)) ? step_t'(cmd_q.t_len) - step_t'(1)
                                                         : last_in_q;
  assign fetch_want  = (state_q == DwRun) && (fetch_q <= fetch_end)
                       && (fetch_q < need_low + step_t'(WinSteps));

  // A read that is offered stays offered until taken, ahead of any write
  assign req_valid_o = read_lock_q || out_valid || fetch_want;
  assign req_we_o = !read_lock_q && out_valid;
  assign req_addr_o = req_we_o ? out_head.addr : fetch_addr_q;
  assign req_wdata_o = out_head.data;
  assign read_go = req_valid_o && req_ready_i && !req_we_o;
  assign write_go = req_valid_o && req_ready_i && req_we_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= '0;
      written_q    <= '0;
      fetch_addr_q <= '0;
      read_lock_q  <= 1'b0;
    end else begin
      if (state_q == DwSetup) begin
        fetch_q      <= (step_t'(cmd_q.t0) < step_t'(cmd_q.pad)) ? '0
                        : step_t'(cmd_q.t0) - step_t'(cmd_q.pad);
        written_q    <= (step_t'(cmd_q.t0) < step_t'(cmd_q.pad)) ? '0
                        : step_t'(cmd_q.t0) - step_t'(cmd_q.pad);
        fetch_addr_q <= (cmd_q.in_base >> ByteWidth) + spad_addr_t'(cmd_q.group)
                        + ((step_t'(cmd_q.t0) < step_t'(cmd_q.pad)) ? '0
                           : (spad_addr_t'(cmd_q.t0) - spad_addr_t'(cmd_q.pad))
                             * spad_addr_t'(stride_q));
      end else begin
        if (read_go) begin
          fetch_q      <= fetch_q + step_t'(1);
          fetch_addr_q <= fetch_addr_q + spad_addr_t'(stride_q);
        end
        if (rsp_valid_i) begin
          written_q <= written_q + step_t'(1);
        end
      end
      read_lock_q <= req_valid_o && !req_ready_i && !req_we_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  logic [         1:0] win_wr_bank;
  logic [RowWidth-1:0] win_wr_row;
  logic [WinBanks-1:0] win_rd_en;
  logic [RowWidth-1:0] win_rd_row  [WinBanks];
  logic [VecWidth-1:0] win_data    [WinBanks];

  assign win_wr_bank = bank_of(written_q, zeros_q);
  assign win_wr_row  = row_of(written_q, zeros_q);

  for (genvar bank = 0; bank < WinBanks; bank++) begin : g_win
    cgn_ram_1r1w #(
      .Width(VecWidth),
      .Depth(WinRows)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (win_rd_en[bank]),
      .rd_addr_i(win_rd_row[bank]),
      .rd_data_o(win_data[bank]),
      .wr_en_i  (rsp_valid_i && (win_wr_bank == 2'(bank))),
      .wr_addr_i(win_wr_row),
      .wr_data_i(rsp_rdata_i)
    );
  end

  // ---------------------------------------------------------------------------
  // Tap walk, one quad of taps per cycle
  // ---------------------------------------------------------------------------
  logic  [            9:0] out_index_q;
  logic  [            1:0] quad_q;
  step_t                   out_low_q;
  logic  [OutCntWidth-1:0] reserved_q;
  logic                    out_start;
  logic                    quad_go;
  logic                    quad_last;
  step_t                   tap_step    [Taps];
  logic  [       Taps-1:0] tap_live;
  logic  [            1:0] tap_bank    [Taps];
  logic                    out_pop;

  // An output step starts once its last tap is in the window and its word has room
  assign need_low = out_low_q;
  assign out_start = (state_q == DwRun) && (quad_q == '0) && (out_index_q < cmd_q.count)
                     && (reserved_q < OutCntWidth'(OutDepth))
                     && (((out_low_q + span_q) < written_q) || (fetch_end < written_q));
  assign quad_go = out_start || (quad_q != '0);
  assign quad_last = quad_go && (quad_q == last_quad_q);
  assign run_done = (state_q == DwRun) && (out_index_q == cmd_q.count) && (quad_q == '0);

  for (genvar tap = 0; tap < Taps; tap++) begin : g_tap
    logic [3:0] index;

    assign index = {quad_q, 2'(tap)};
    assign tap_step[tap] = out_low_q + step_t'(index * cmd_q.dilation);
    assign tap_live[tap] = quad_go && (index < cmd_q.kernel) && (tap_step[tap] >= 0)
                           && (tap_step[tap] < step_t'(cmd_q.t_len));
    assign tap_bank[tap] = bank_of(tap_step[tap], zeros_q);
  end

  always_comb begin
    for (int bank = 0; bank < WinBanks; bank++) begin
      win_rd_en[bank]  = 1'b0;
      win_rd_row[bank] = '0;
      for (int tap = 0; tap < Taps; tap++) begin
        if (tap_live[tap] && (tap_bank[tap] == 2'(bank))) begin
          win_rd_en[bank]  = 1'b1;
          win_rd_row[bank] = row_of(tap_step[tap], zeros_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
      quad_q      <= '0;
      out_low_q   <= '0;
    end else if (state_q == DwSetup) begin
      out_index_q <= '0;
      quad_q      <= '0;
      out_low_q   <= step_t'(cmd_q.t0) - step_t'(cmd_q.pad);
    end else if (quad_go) begin
      if (quad_last) begin
        quad_q      <= '0;
        out_index_q <= out_index_q + 1'b1;
        out_low_q   <= out_low_q + step_t'(1);
      end else begin
        quad_q <= quad_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply and accumulate
  // ---------------------------------------------------------------------------
  logic                        read_valid_q;
  logic                        read_first_q;
  logic                        read_last_q;
  logic        [          1:0] read_quad_q;
  logic        [     Taps-1:0] read_live_q;
  logic        [          1:0] read_bank_q  [Taps];
  logic                        prod_valid_q;
  logic                        prod_first_q;
  logic                        prod_last_q;
  logic signed [         15:0] product_q    [ Dim] [Taps];
  logic signed [DaccWidth-1:0] dacc_q       [ Dim];
  logic                        dacc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_quad_q  <= '0;
      read_live_q  <= '0;
      prod_valid_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q  <= 1'b0;
      dacc_valid_q <= 1'b0;
      for (int tap = 0; tap < Taps; tap++) begin
        read_bank_q[tap] <= '0;
      end
    end else begin
      read_valid_q <= quad_go;
      read_first_q <= out_start;
      read_last_q  <= quad_last;
      read_quad_q  <= quad_q;
      read_live_q  <= tap_live;
      for (int tap = 0; tap < Taps; tap++) begin
        read_bank_q[tap] <= tap_bank[tap];
      end
      prod_valid_q <= read_valid_q;
      prod_first_q <= read_first_q;
      prod_last_q  <= read_last_q;
      dacc_valid_q <= prod_valid_q && prod_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Dim; lane++) begin
      for (int tap = 0; tap < Taps; tap++) begin
        product_q[lane][tap] <= read_live_q[tap] ? $signed(win_data[read_bank_q[tap]][8*lane+:8]) *
          $signed(prm_weight_i[128*lane+8*{read_quad_q, 2'(tap)}+:8]) : 16'sd0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      for (int lane = 0; lane < Dim; lane++) begin
        dacc_q[lane] <= (prod_first_q ? '0 : dacc_q[lane])
                        + DaccWidth'(product_q[lane][0]) + DaccWidth'(product_q[lane][1])
                        + DaccWidth'(product_q[lane][2]) + DaccWidth'(product_q[lane][3]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requantization
  // ---------------------------------------------------------------------------
  logic       [VecWidth-1:0] lane_value;
  logic                      emit_valid_q[1:LaneStages];
  spad_addr_t                emit_addr_q [1:LaneStages];
  spad_addr_t                out_addr_q;

  for (genvar lane = 0; lane < Dim; lane++) begin : g_lane
    // verilator lint_off UNUSEDSIGNAL
    // Depthwise results never leave as logits
    logic [15:0] logit;
    // verilator lint_on UNUSEDSIGNAL

    cgn_vpu_lane u_lane (
      .clk_i     (clk_i),
      .acc_i     (32'(dacc_q[lane])),
      .bias_i    (prm_bias_i[32*lane+:32]),
      .mult_i    (prm_mult_i[16*lane+:16]),
      .shift_i   (prm_shift_i[6*lane+:6]),
      .relu_i    (1'b0),
      .table_en_i(1'b0),
      .table_i   ('0),
      .residual_i(1'b0),
      .res_i     (8'sd0),
      .value_o   (lane_value[8*lane+:8]),
      .logit_o   (logit)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_addr_q <= '0;
      for (int stage = 1; stage <= LaneStages; stage++) begin
        emit_valid_q[stage] <= 1'b0;
        emit_addr_q[stage]  <= '0;
      end
    end else begin
      if (state_q == DwSetup) begin
        out_addr_q <= (cmd_q.out_base >> ByteWidth) + spad_addr_t'(cmd_q.group);
      end else if (dacc_valid_q) begin
        out_addr_q <= out_addr_q + spad_addr_t'(stride_q);
      end
      emit_valid_q[1] <= dacc_valid_q;
      emit_addr_q[1]  <= out_addr_q;
      for (int stage = 2; stage <= LaneStages; stage++) begin
        emit_valid_q[stage] <= emit_valid_q[stage-1];
        emit_addr_q[stage]  <= emit_addr_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------
  out_entry_t                push_entry;
  logic       [VecWidth-1:0] masked;

  for (genvar lane = 0; lane < Dim; lane++) begin : g_mask
    logic [8:0] channel;

    assign channel           = 9'(lane) + 9'({cmd_q.group, ByteWidth'(0)});
    assign masked[8*lane+:8] = (channel < cmd_q.channels) ? lane_value[8*lane+:8] : 8'h00;
  end

  assign push_entry = '{addr: emit_addr_q[LaneStages], data: masked};

  cgn_vpu_queue #(
    .Width($bits(out_entry_t)),
    .Depth(OutDepth)
  ) u_out_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (emit_valid_q[LaneStages]),
    // verilator lint_off PINCONNECTEMPTY
    // Credits taken when an output step starts guarantee room
    .in_ready_o (),
    .count_o    (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data_i  (push_entry),
    .out_valid_o(out_valid),
    .out_ready_i(write_go),
    .out_data_o (out_head)
  );

  assign out_pop = write_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      dw_done_o  <= 1'b0;
    end else begin
      reserved_q <= reserved_q + OutCntWidth'(out_start) - OutCntWidth'(out_pop);
      dw_done_o  <= (state_q == DwDrain) && (reserved_q == '0) && !dw_done_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
    req_we_o
  ) && $stable(
    req_addr_o
  ));

  a_wide_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_take |-> (dw_i.channels >= 9'(Dim)));

  a_kernel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_take |-> (dw_i.kernel != '0) && (dw_i.dilation != '0));

  // Formal form: a fetched step never overwrites a window row still needed
  a_window_room :
  assert property (@(posedge clk_i)
    !rst_ni || (state_q != DwRun) || (fetch_q <= out_low_q + step_t'(WinSteps)));

  a_written_order :
  assert property (@(posedge clk_i) !rst_ni || (state_q != DwRun) || (written_q <= fetch_q));

  a_reserved_bound :
  assert property (@(posedge clk_i) !rst_ni || (reserved_q <= OutCntWidth'(OutDepth)));
`endif

endmodule
