// =============================================================================
// cgn_cmd_sched.sv
// Logit bank allocation over the decoder lanes
// =============================================================================

module cgn_cmd_sched
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             lane_req_valid_i,
  output logic                             lane_req_ready_o,
  output cgn_lane_gnt_t                    lane_gnt_o,
  input  logic          [Cfg.NumLanes-1:0] bank_free_valid_i,
  input  logic          [Cfg.NumLanes-1:0] bank_free_bank_i,
  output logic                             busy_o
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumBanks = 2;

  logic [ NumBanks-1:0] used_q     [NumLanes];

  // ---------------------------------------------------------------------------
  // Choice: a bank of an idle lane first, else any free bank
  // ---------------------------------------------------------------------------
  logic                 found_idle;
  logic                 found_any;
  logic [LaneWidth-1:0] idle_lane;
  logic [LaneWidth-1:0] any_lane;
  logic                 any_bank;
  logic [LaneWidth-1:0] pick_lane;
  logic                 pick_bank;

  always_comb begin
    found_idle = 1'b0;
    found_any  = 1'b0;
    idle_lane  = '0;
    any_lane   = '0;
    any_bank   = 1'b0;
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      if (used_q[lane] == '0) begin
        found_idle = 1'b1;
        idle_lane  = LaneWidth'(lane);
      end
      if (used_q[lane] != '1) begin
        found_any = 1'b1;
        any_lane  = LaneWidth'(lane);
        any_bank  = used_q[lane][0];
      end
    end
    pick_lane = found_idle ? idle_lane : any_lane;
    pick_bank = found_idle ? 1'b0 : any_bank;
  end

  assign lane_req_ready_o = found_any;
  assign lane_gnt_o.lane  = pick_lane;
  assign lane_gnt_o.bank  = pick_bank;

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        used_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (bank_free_valid_i[lane]) begin
          used_q[lane][bank_free_bank_i[lane]] <= 1'b0;
        end
        if (lane_req_valid_i && found_any && pick_lane == LaneWidth'(lane)) begin
          used_q[lane][pick_bank] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    busy_o = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      busy_o = busy_o || (used_q[lane] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NumLanes >= 1 && NumLanes <= (1 << LaneWidth))
    else $fatal(1, "cgn_cmd_sched supports 1 to %0d lanes", 1 << LaneWidth);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_assert
    a_free_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_free_valid_i[lane] |-> used_q[lane][bank_free_bank_i[lane]]);
  end

  a_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_req_valid_i && lane_req_ready_o |-> !used_q[pick_lane][pick_bank]);
`endif

endmodule
