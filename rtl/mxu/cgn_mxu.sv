// =============================================================================
// cgn_mxu.sv
// Systolic array unit with passes, accumulators and output buffer
// =============================================================================

module cgn_mxu
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                pass_valid_i,
  input  cgn_pass_cmd_t                       pass_i,
  output logic                                pass_ready_o,
  input  logic                                vec_valid_i,
  input  logic          [ Cfg.ArrayDim*8-1:0] vec_i,
  output logic                                vec_ready_o,
  input  logic                                tile_row_valid_i,
  input  logic          [ Cfg.ArrayDim*8-1:0] tile_row_i,
  output logic                                tile_row_ready_o,
  output logic                                sum_valid_o,
  output logic          [Cfg.ArrayDim*32-1:0] sum_o,
  input  logic                                sum_ready_i,
  output logic                                busy_o,
  output logic                                idle_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned PsumWidth = $clog2(Dim) + 16;
  localparam int unsigned RowWidth = $clog2(Dim);
  localparam int unsigned AccDepth = Cfg.AccDepth;
  localparam int unsigned AccAddrWidth = $clog2(AccDepth);
  localparam int unsigned StepWidth = $bits(pass_i.count);

  // Lanes per accumulator group, each with its own RAM banks and control
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned Groups = Dim / GroupLanes;
  localparam int unsigned GroupWidth = GroupLanes * 32;

  // Cycles from the input register to the de-skewed partial sums
  localparam int unsigned ArrayLatency = 2 * Dim + 1;

  // A bank may be reloaded once the last vector that used it has passed
  // row 0, because the weight chain reaches every later row later still.
  localparam int unsigned DrainCycles = Dim;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  // Output buffer covers the round trip from admission to credit return
  localparam int unsigned OutDepth = 2 * Dim + 16;
  localparam int unsigned OutCntWidth = $clog2(OutDepth + 1);
  localparam int unsigned FlightWidth = $clog2(ArrayLatency + 8);

  typedef struct packed {
    logic [StepWidth-1:0] count;
    logic                 first;
    logic                 last;
  } pass_entry_t;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [AccAddrWidth-1:0] addr;
  } step_tag_t;

  // ---------------------------------------------------------------------------
  // Pass queue
  // ---------------------------------------------------------------------------
  pass_entry_t pass_entry;
  pass_entry_t head;
  logic        head_valid;
  logic        pass_end;

  assign pass_entry = '{count: pass_i.count, first: pass_i.first, last: pass_i.last};

  cgn_fifo #(
    .T    (pass_entry_t),
    .Depth(2)
  ) u_pass_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pass_valid_i),
    .in_ready_o (pass_ready_o),
    .in_data_i  (pass_entry),
    .out_valid_o(head_valid),
    .out_ready_i(pass_end),
    .out_data_o (head),
    // verilator lint_off PINCONNECTEMPTY
    // Occupancy is not needed, the head valid is enough
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  logic [            1:0] bank_full_q;
  logic [ DrainWidth-1:0] drain_q     [2];
  logic                   run_bank_q;
  logic [  StepWidth-1:0] step_q;
  logic [OutCntWidth-1:0] reserved_q;
  logic                   credit_ok;
  logic                   pass_go;
  logic                   zero_pass;
  logic                   admit;
  logic                   last_step;
  logic                   sum_pop;

  assign credit_ok   = (reserved_q < OutCntWidth'(OutDepth));
  assign pass_go     = head_valid && bank_full_q[run_bank_q];
  assign zero_pass   = pass_go && (head.count == '0);
  assign vec_ready_o = pass_go && (head.count != '0) && (!head.last || credit_ok);
  assign admit       = vec_valid_i && vec_ready_o;
  assign last_step   = (step_q == head.count - 1'b1);
  assign pass_end    = zero_pass || (admit && last_step);
  assign busy_o      = admit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q     <= '0;
      run_bank_q <= 1'b0;
    end else begin
      if (pass_end) begin
        step_q     <= '0;
        run_bank_q <= !run_bank_q;
      end else if (admit) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Output credits, taken at admission of a last-pass vector and returned one
  // cycle after the pop. The pop is registered beside the accumulator groups,
  // which lie at the far end of the row stack from the admission logic, so the
  // return has a whole cycle of wire. Returning late only holds a credit one
  // cycle longer.
  logic sum_pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_pop_q <= 1'b0;
    end else begin
      sum_pop_q <= sum_pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      case ({
        admit && head.last, sum_pop_q
      })
        2'b10:   reserved_q <= reserved_q + 1'b1;
        2'b01:   reserved_q <= reserved_q - 1'b1;
        default: reserved_q <= reserved_q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Tile loader
  // ---------------------------------------------------------------------------
  logic                load_bank_q;
  logic [RowWidth-1:0] load_row_q;
  logic                row_take;
  logic                wgt_we_q;
  logic                wgt_bank_q;
  logic [RowWidth-1:0] wgt_row_q;
  logic [VecWidth-1:0] wgt_data_q;

  assign tile_row_ready_o = !bank_full_q[load_bank_q] && (drain_q[load_bank_q] == '0);
  assign row_take         = tile_row_valid_i && tile_row_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_bank_q <= 1'b0;
      load_row_q  <= '0;
      wgt_we_q    <= 1'b0;
      wgt_bank_q  <= 1'b0;
      wgt_row_q   <= '0;
    end else begin
      wgt_we_q <= row_take;
      if (row_take) begin
        wgt_bank_q <= load_bank_q;
        wgt_row_q  <= load_row_q;
        load_row_q <= load_row_q + 1'b1;
        // Wrap at the last row, because the array need not be a power of two wide
        if (load_row_q == RowWidth'(Dim - 1)) begin
          load_row_q  <= '0;
          load_bank_q <= !load_bank_q;
        end
      end
    end
  end

  // The tile row is registered every cycle and qualified by wgt_we_q, which
  // keeps the row take off the enables of the whole data word.
  always_ff @(posedge clk_i) begin
    wgt_data_q <= tile_row_i;
  end

  // Bank state, filled by the loader and released at the end of its pass
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic fill_done;
    logic release_bank;
    logic use_bank;

    assign fill_done = row_take && (load_bank_q == bank[0]) && (load_row_q == RowWidth'(Dim - 1));
    assign release_bank = pass_end && (run_bank_q == bank[0]);
    assign use_bank = admit && (run_bank_q == bank[0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_full_q[bank] <= 1'b0;
        drain_q[bank]     <= '0;
      end else begin
        if (fill_done) begin
          bank_full_q[bank] <= 1'b1;
        end else if (release_bank) begin
          bank_full_q[bank] <= 1'b0;
        end
        if (use_bank) begin
          drain_q[bank] <= DrainWidth'(DrainCycles);
        end else if (drain_q[bank] != '0) begin
          drain_q[bank] <= drain_q[bank] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------
  logic [     VecWidth-1:0] in_vec_q;
  logic                     in_bank_q;
  logic [Dim*PsumWidth-1:0] psum;

  always_ff @(posedge clk_i) begin
    in_vec_q  <= admit ? vec_i : '0;
    in_bank_q <= run_bank_q;
  end

  cgn_mxu_array #(
    .Cfg      (Cfg),
    .PsumWidth(PsumWidth)
  ) u_array (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_vec_i  (in_vec_q),
    .in_bank_i (in_bank_q),
    .wgt_we_i  (wgt_we_q),
    .wgt_bank_i(wgt_bank_q),
    .wgt_row_i (wgt_row_q),
    .wgt_data_i(wgt_data_q),
    .psum_o    (psum)
  );

  // ---------------------------------------------------------------------------
  // Step tags, delayed to meet the partial sums at the accumulator
  // ---------------------------------------------------------------------------
  // The last stage of the delay line sits in every lane group, so the chain
  // here ends one stage short of the array latency.
  step_tag_t tag_q   [ArrayLatency-1];
  step_tag_t tag_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < ArrayLatency - 1; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= '{
        valid: admit,
        first: head.first,
        last: head.last,
        addr: step_q[AccAddrWidth-1:0]
      };
      for (int stage = 1; stage < ArrayLatency - 1; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign tag_tail = tag_q[ArrayLatency-2];

  // ---------------------------------------------------------------------------
  // Accumulators and output buffers, one per lane group
  // ---------------------------------------------------------------------------
  logic [     Groups-1:0] group_sum_valid;
  logic [     Groups-1:0] group_write_valid;
  logic [OutCntWidth-1:0] group_count       [Groups];
  logic                   write_valid;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    cgn_mxu_acc #(
      .Cfg      (Cfg),
      .Lanes    (GroupLanes),
      .PsumWidth(PsumWidth),
      .OutDepth (OutDepth)
    ) u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tag_valid_i  (tag_tail.valid),
      .tag_first_i  (tag_tail.first),
      .tag_last_i   (tag_tail.last),
      .tag_addr_i   (tag_tail.addr),
      .psum_i       (psum[GroupLanes*PsumWidth*group+:GroupLanes*PsumWidth]),
      .sum_ready_i  (sum_ready_i),
      .sum_valid_o  (group_sum_valid[group]),
      .sum_o        (sum_o[GroupWidth*group+:GroupWidth]),
      .write_valid_o(group_write_valid[group]),
      .count_o      (group_count[group])
    );
  end

  // Every group runs the same control, so group 0 speaks for all of them
  assign sum_valid_o = group_sum_valid[0];
  assign sum_pop     = sum_valid_o && sum_ready_i;
  assign write_valid = group_write_valid[0];

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  logic [FlightWidth-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      case ({
        admit, write_valid
      })
        2'b10:   flight_q <= flight_q + 1'b1;
        2'b01:   flight_q <= flight_q - 1'b1;
        default: flight_q <= flight_q;
      endcase
    end
  end

  assign idle_o = !head_valid && (flight_q == '0) && (reserved_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (AccDepth == (1 << AccAddrWidth))
    else $fatal(1, "cgn_mxu accumulator depth must be a power of two");
    assert (Dim % GroupLanes == 0)
    else $fatal(1, "cgn_mxu array size must be a multiple of the lane group");
  end

  a_pass_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_i && !pass_ready_o |=> pass_valid_i && $stable(
    pass_i
  ));

  // A pass that reads or writes the accumulator must fit in it. A pass that
  // is both first and last bypasses it and may be longer.
  a_pass_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_i && !(pass_i.first && pass_i.last) |-> 32'(pass_i.count) <= AccDepth);

  a_vec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
    vec_i
  ));

  a_tile_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_row_valid_i && !tile_row_ready_o |=> tile_row_valid_i && $stable(
    tile_row_i
  ));

  a_sum_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_o && !sum_ready_i |=> sum_valid_o && $stable(
    sum_o
  ));

  // Formal form: credits bound the output buffer, so no result is ever dropped
  a_reserved_bound :
  assert property (@(posedge clk_i) !rst_ni || (reserved_q <= OutCntWidth'(OutDepth)));

  a_out_bound :
  assert property (@(posedge clk_i) !rst_ni || (group_count[0] <= reserved_q));

  for (genvar group = 1; group < Groups; group++) begin : g_group_check
    a_group_in_step :
    assert property (@(posedge clk_i) !rst_ni || (
      (group_sum_valid[group] == group_sum_valid[0])
      && (group_write_valid[group] == group_write_valid[0])
      && (group_count[group] == group_count[0])));
  end

  a_load_free_bank :
  assert property (@(posedge clk_i) !rst_ni || !row_take || !bank_full_q[load_bank_q]);

  a_admit_full_bank :
  assert property (@(posedge clk_i) !rst_ni || !admit || bank_full_q[run_bank_q]);

  a_flight_bound :
  assert property (@(posedge clk_i) !rst_ni || (flight_q <= FlightWidth'(ArrayLatency + 3)));
`endif

endmodule
