// =============================================================================
// cgn_mtab_slots.sv
// Slot states, reference counts and slot commands
// =============================================================================

module cgn_mtab_slots
  import cgn_pkg::*;
#(
  parameter cgn_cfg_t Cfg = CgnBuildCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                cmd_valid_i,
  input  cgn_slot_cmd_e                       cmd_op_i,
  input  logic             [             7:0] cmd_slot_i,
  output logic                                cmd_rsp_valid_o,
  output cgn_cmd_result_e                     cmd_rsp_o,
  input  logic                                acq_valid_i,
  input  slot_id_t                            acq_slot_i,
  input  logic                                rel_valid_i,
  input  slot_id_t                            rel_slot_i,
  output cgn_slot_state_e                     state_o        [Cfg.NumSlots],
  output logic                                verified_o     [Cfg.NumSlots],
  output cgn_load_result_e                    load_result_o  [Cfg.NumSlots],
  output logic             [      CtxWidth:0] refs_o         [Cfg.NumSlots],
  output logic             [Cfg.NumSlots-1:0] slot_ok_o,
  output logic                                evt_done_o,
  output logic                                evt_empty_o,
  output logic                                eng_start_o,
  output slot_id_t                            eng_slot_o,
  output logic                                eng_abort_o,
  output logic                                eng_busy_o,
  input  logic                                eng_done_i,
  input  cgn_load_result_e                    eng_result_i,
  input  logic                                wr_req_i,
  output logic                                wr_valid_o
);

  localparam int unsigned NumSlots = Cfg.NumSlots;
  localparam int unsigned RefsWidth = CtxWidth + 1;
  localparam int unsigned MaxRefs = Cfg.RobDepth;

  typedef logic [RefsWidth-1:0] refs_t;

  // ---------------------------------------------------------------------------
  // Per-slot state
  // ---------------------------------------------------------------------------
  cgn_slot_state_e  state_q      [NumSlots];
  cgn_slot_state_e  state_d      [NumSlots];
  logic             verified_q   [NumSlots];
  logic             verified_d   [NumSlots];
  logic             loaded_q     [NumSlots];
  logic             loaded_d     [NumSlots];
  cgn_load_result_e load_result_q[NumSlots];
  cgn_load_result_e load_result_d[NumSlots];
  refs_t            refs_q       [NumSlots];
  refs_t            refs_d       [NumSlots];

  logic             eng_busy_q;
  logic             eng_verify_q;
  slot_id_t         eng_slot_q;
  logic             eng_abort_q;

  logic             rsp_valid_q;
  cgn_cmd_result_e  rsp_q;
  logic             evt_done_q;
  logic             evt_empty_q;

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  logic             cmd_in_range;
  slot_id_t         cmd_slot;
  cgn_slot_state_e  cmd_state;
  cgn_cmd_result_e  cmd_result;
  logic             cmd_accept;

  assign cmd_in_range = (cmd_slot_i < 8'(NumSlots));
  assign cmd_slot     = cmd_slot_i[SlotWidth-1:0];
  assign cmd_state    = state_q[cmd_slot];

  always_comb begin
    cmd_result = CmdResultRefused;
    if (!cmd_in_range) begin
      cmd_result = CmdResultRange;
    end else begin
      unique case (cmd_op_i)
        SlotCmdLoad: begin
          if (cmd_state == SlotEmpty) begin
            cmd_result = eng_busy_q ? CmdResultBusy : CmdResultOk;
          end
        end
        SlotCmdVerify: begin
          if (cmd_state == SlotLoading && loaded_q[cmd_slot]) begin
            cmd_result = eng_busy_q ? CmdResultBusy : CmdResultOk;
          end
        end
        SlotCmdActivate: begin
          if (cmd_state == SlotLoading && verified_q[cmd_slot]) begin
            cmd_result = CmdResultOk;
          end
        end
        SlotCmdRetire: begin
          if (cmd_state == SlotValid) begin
            cmd_result = CmdResultOk;
          end
        end
        SlotCmdErase: begin
          cmd_result = CmdResultOk;
        end
        default: begin
          cmd_result = CmdResultRefused;
        end
      endcase
    end
  end

  assign cmd_accept = cmd_valid_i && (cmd_result == CmdResultOk);

  // ---------------------------------------------------------------------------
  // Load engine start and abort
  // ---------------------------------------------------------------------------
  logic eng_start;
  logic eng_erase;

  assign eng_start = cmd_accept && (cmd_op_i == SlotCmdLoad || cmd_op_i == SlotCmdVerify);
  assign eng_erase = cmd_accept && (cmd_op_i == SlotCmdErase) && eng_busy_q &&
                     (cmd_slot == eng_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_busy_q   <= 1'b0;
      eng_verify_q <= 1'b0;
      eng_slot_q   <= '0;
      eng_abort_q  <= 1'b0;
    end else begin
      if (eng_start) begin
        eng_busy_q   <= 1'b1;
        eng_verify_q <= (cmd_op_i == SlotCmdVerify);
        eng_slot_q   <= cmd_slot;
        eng_abort_q  <= 1'b0;
      end else if (eng_done_i && eng_busy_q) begin
        eng_busy_q  <= 1'b0;
        eng_abort_q <= 1'b0;
      end else if (eng_erase) begin
        eng_abort_q <= 1'b1;
      end
    end
  end

  assign eng_start_o = eng_start;
  assign eng_slot_o = eng_slot_q;
  assign eng_abort_o = eng_abort_q;
  assign eng_busy_o = eng_busy_q;

  // Writes reach only the slot being loaded, and never once an abort is pending
  assign wr_valid_o = wr_req_i && eng_busy_q && !eng_verify_q && !eng_abort_q &&
                      (state_q[eng_slot_q] == SlotLoading);

  // ---------------------------------------------------------------------------
  // Next state per slot
  // ---------------------------------------------------------------------------
  logic [NumSlots-1:0] valid_after_cmd;
  logic [NumSlots-1:0] reached_empty;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic this_cmd;
      logic this_done;
      logic acq;
      logic rel;

      this_cmd         = cmd_accept && (cmd_slot == slot_id_t'(s));
      this_done        = eng_done_i && eng_busy_q && (eng_slot_q == slot_id_t'(s));
      acq              = acq_valid_i && (acq_slot_i == slot_id_t'(s));
      rel              = rel_valid_i && (rel_slot_i == slot_id_t'(s));

      state_d[s]       = state_q[s];
      verified_d[s]    = verified_q[s];
      loaded_d[s]      = loaded_q[s];
      load_result_d[s] = load_result_q[s];
      reached_empty[s] = 1'b0;

      // references
      refs_d[s]        = refs_q[s];
      if (acq && !rel) begin
        refs_d[s] = refs_q[s] + 1'b1;
      end else if (rel && !acq) begin
        refs_d[s] = refs_q[s] - 1'b1;
      end

      // An ERASE seen at any point before the result, even in its own cycle,
      // turns the result into ABORTED.
      if (this_done) begin
        load_result_d[s] = eng_result_i;
        if (eng_abort_q || eng_erase) begin
          load_result_d[s] = LoadResultAborted;
        end else if (eng_result_i == LoadResultOk) begin
          if (eng_verify_q) begin
            verified_d[s] = 1'b1;
          end else begin
            loaded_d[s] = 1'b1;
          end
        end
      end

      if (this_cmd) begin
        unique case (cmd_op_i)
          SlotCmdLoad: begin
            state_d[s]       = SlotLoading;
            verified_d[s]    = 1'b0;
            loaded_d[s]      = 1'b0;
            load_result_d[s] = LoadResultRunning;
          end
          SlotCmdVerify: begin
            verified_d[s]    = 1'b0;
            load_result_d[s] = LoadResultRunning;
          end
          SlotCmdActivate: begin
            state_d[s] = SlotValid;
          end
          SlotCmdRetire, SlotCmdErase: begin
            verified_d[s] = 1'b0;
            loaded_d[s]   = 1'b0;
            if (refs_d[s] == '0) begin
              state_d[s]       = SlotEmpty;
              reached_empty[s] = 1'b1;
            end else begin
              state_d[s] = SlotRetiring;
            end
          end
          default: begin
          end
        endcase
      end else if (state_q[s] == SlotRetiring && refs_d[s] == '0) begin
        state_d[s]       = SlotEmpty;
        reached_empty[s] = 1'b1;
      end
    end
  end

  // Dispatch view, kept apart from the reference update that depends on acq_valid_i
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic this_cmd;

      this_cmd           = cmd_accept && (cmd_slot == slot_id_t'(s));
      valid_after_cmd[s] = (state_q[s] == SlotValid) ? !this_cmd || (cmd_op_i == SlotCmdActivate)
                                                      : this_cmd && (cmd_op_i == SlotCmdActivate);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        state_q[s]       <= SlotEmpty;
        verified_q[s]    <= 1'b0;
        loaded_q[s]      <= 1'b0;
        load_result_q[s] <= LoadResultNone;
        refs_q[s]        <= '0;
      end
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        state_q[s]       <= state_d[s];
        verified_q[s]    <= verified_d[s];
        loaded_q[s]      <= loaded_d[s];
        load_result_q[s] <= load_result_d[s];
        refs_q[s]        <= refs_d[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses and events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= CmdResultOk;
      evt_done_q  <= 1'b0;
      evt_empty_q <= 1'b0;
    end else begin
      rsp_valid_q <= cmd_valid_i;
      if (cmd_valid_i) begin
        rsp_q <= cmd_result;
      end
      evt_done_q  <= eng_done_i && eng_busy_q;
      evt_empty_q <= |reached_empty;
    end
  end

  assign cmd_rsp_valid_o = rsp_valid_q;
  assign cmd_rsp_o       = rsp_q;
  assign evt_done_o      = evt_done_q;
  assign evt_empty_o     = evt_empty_q;
  assign slot_ok_o       = valid_after_cmd;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      state_o[s]       = state_q[s];
      verified_o[s]    = verified_q[s];
      load_result_o[s] = load_result_q[s];
      refs_o[s]        = refs_q[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NumSlots >= 1 && NumSlots <= (1 << SlotWidth))
    else $fatal(1, "cgn_mtab_slots supports 1 to %0d slots", 1 << SlotWidth);
    assert (MaxRefs < (1 << RefsWidth))
    else $fatal(1, "cgn_mtab_slots reference counter too narrow");
  end

  // Environment rules, checked in simulation and assumed by the proof
  a_acq_valid_slot :
  assert property (@(posedge clk_i) !rst_ni || !acq_valid_i || slot_ok_o[acq_slot_i]);
  a_done_when_busy :
  assert property (@(posedge clk_i) !rst_ni || !eng_done_i || eng_busy_q);

  // Reference count invariants in one-expression form for the proof
  for (genvar s = 0; s < NumSlots; s++) begin : g_refs_assert
    a_refs_bound :
    assert property (@(posedge clk_i) !rst_ni || refs_q[s] <= RefsWidth'(MaxRefs));
    a_refs_empty :
    assert property (@(posedge clk_i) !rst_ni || state_q[s] != SlotEmpty || refs_q[s] == '0);
    a_refs_loading :
    assert property (@(posedge clk_i) !rst_ni || state_q[s] != SlotLoading || refs_q[s] == '0);
    a_no_overflow :
    assert property (@(posedge clk_i)
      !rst_ni || !(acq_valid_i && acq_slot_i == slot_id_t'(s) && refs_q[s] == RefsWidth'(MaxRefs) &&
                   !(rel_valid_i && rel_slot_i == slot_id_t'(s))));
    a_no_underflow :
    assert property (@(posedge clk_i)
      !rst_ni || !(rel_valid_i && rel_slot_i == slot_id_t'(s) && refs_q[s] == '0));
  end

  a_write_no_refs :
  assert property (@(posedge clk_i) !rst_ni || !wr_valid_o || refs_q[eng_slot_q] == '0);
  a_write_loading :
  assert property (@(posedge clk_i) !rst_ni || !wr_valid_o || state_q[eng_slot_q] == SlotLoading);
`endif

endmodule
