// =============================================================================
// cgn_vpu_dw_out.sv
// Depthwise output words, write port and done pulses
// =============================================================================

module cgn_vpu_dw_out
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  emit_i,
  input  logic                                  emit_last_i,
  input  spad_addr_t                            emit_addr_i,
  input  logic       [  $clog2(Cfg.ArrayDim):0] emit_lanes_i,
  input  logic       [      Cfg.ArrayDim*8-1:0] value_i,
  input  logic                                  reserve_i,
  input  logic       [                     2:0] reserve_count_i,
  input  logic                                  empty_done_i,
  output logic                                  room_o,
  output logic                                  drained_o,
  output logic                                  emit_busy_o,
  output logic                                  wr_valid_o,
  input  logic                                  wr_ready_i,
  output spad_addr_t                            wr_addr_o,
  output logic       [      Cfg.ArrayDim*8-1:0] wr_wdata_o,
  output logic                                  done_o
);

  localparam int unsigned Dim = Cfg.ArrayDim;
  localparam int unsigned VecWidth = Dim * 8;
  localparam int unsigned ByteWidth = $clog2(Dim);
  localparam int unsigned Steps = 4;
  localparam int unsigned LaneStages = VpuLaneLatency;

  // Output queue covers the tap pipeline, the shift register and the lanes
  localparam int unsigned OutDepth = 1 << $clog2(LaneStages + 24);
  localparam int unsigned OutCntWidth = $clog2(OutDepth + 1);

  typedef logic [ByteWidth:0] lanes_t;

  typedef struct packed {
    logic                last;
    spad_addr_t          addr;
    logic [VecWidth-1:0] data;
  } out_entry_t;

  // ---------------------------------------------------------------------------
  // Tags beside the requantizers
  // ---------------------------------------------------------------------------
  logic                      emit_valid_q[1:LaneStages];
  logic                      emit_last_q [1:LaneStages];
  spad_addr_t                emit_addr_q [1:LaneStages];
  lanes_t                    emit_lanes_q[1:LaneStages];
  out_entry_t                push_entry;
  logic       [VecWidth-1:0] masked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= LaneStages; stage++) begin
        emit_valid_q[stage] <= 1'b0;
        emit_last_q[stage]  <= 1'b0;
        emit_addr_q[stage]  <= '0;
        emit_lanes_q[stage] <= '0;
      end
    end else begin
      emit_valid_q[1] <= emit_i;
      emit_last_q[1]  <= emit_i && emit_last_i;
      emit_addr_q[1]  <= emit_addr_i;
      emit_lanes_q[1] <= emit_lanes_i;
      for (int stage = 2; stage <= LaneStages; stage++) begin
        emit_valid_q[stage] <= emit_valid_q[stage-1];
        emit_last_q[stage]  <= emit_last_q[stage-1];
        emit_addr_q[stage]  <= emit_addr_q[stage-1];
        emit_lanes_q[stage] <= emit_lanes_q[stage-1];
      end
    end
  end

  always_comb begin
    emit_busy_o = 1'b0;
    for (int stage = 1; stage <= LaneStages; stage++) begin
      if (emit_valid_q[stage]) begin
        emit_busy_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pad lanes and queue
  // ---------------------------------------------------------------------------
  logic       out_valid;
  logic       write_go;
  out_entry_t out_head;

  for (genvar lane = 0; lane < Dim; lane++) begin : g_pad
    assign masked[8*lane+:8] = (lanes_t'(lane) < emit_lanes_q[LaneStages]) ? value_i[8*lane+:8]
                               : 8'h00;
  end

  assign push_entry = '{
          last: emit_last_q[LaneStages],
          addr: emit_addr_q[LaneStages],
          data: masked
      };

  cgn_vpu_queue #(
    .Width($bits(out_entry_t)),
    .Depth(OutDepth)
  ) u_out_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (emit_valid_q[LaneStages]),
    // verilator lint_off PINCONNECTEMPTY
    // Credits taken when a quad starts guarantee room
    .in_ready_o (),
    .count_o    (),
    // verilator lint_on PINCONNECTEMPTY
    .in_data_i  (push_entry),
    .out_valid_o(out_valid),
    .out_ready_i(write_go),
    .out_data_o (out_head)
  );

  assign wr_valid_o = out_valid;
  assign wr_addr_o  = out_head.addr;
  assign wr_wdata_o = out_head.data;
  assign write_go   = wr_valid_o && wr_ready_i;

  // ---------------------------------------------------------------------------
  // Credits and done
  // ---------------------------------------------------------------------------
  logic [OutCntWidth-1:0] reserved_q;

  assign room_o    = (reserved_q <= OutCntWidth'(OutDepth - Steps));
  assign drained_o = (reserved_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      done_o     <= 1'b0;
    end else begin
      reserved_q <= reserved_q + (reserve_i ? OutCntWidth'(reserve_count_i) : '0)
                    - OutCntWidth'(write_go);
      done_o <= (write_go && out_head.last) || empty_done_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
    wr_addr_o
  ) && $stable(
    wr_wdata_o
  ));

  a_reserved_bound :
  assert property (@(posedge clk_i) !rst_ni || (reserved_q <= OutCntWidth'(OutDepth)));

  a_empty_done_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    empty_done_i |-> drained_o && !write_go);
`endif

endmodule
