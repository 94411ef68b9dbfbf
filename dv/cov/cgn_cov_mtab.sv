// =============================================================================
// cgn_cov_mtab.sv
// Model table cover points
// =============================================================================

module cgn_cov_mtab
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          slot_cmd_valid_i,
    input cgn_slot_cmd_e                 slot_cmd_op_i,
    input logic             [       7:0] slot_cmd_slot_i,
    input logic                          slot_cmd_rsp_valid_o,
    input cgn_cmd_result_e               slot_cmd_rsp_o,
    input cgn_load_result_e              slot_load_result_o  [Cfg.NumSlots],
    input logic             [CtxWidth:0] slot_refs_o         [Cfg.NumSlots],
    input cgn_slot_state_e               slot_state          [Cfg.NumSlots],
    input logic                          load_busy_o,
    input logic                          evt_slot_done_o,
    input logic                          evt_slot_empty_o,
    input logic                          acq_valid_i,
    input slot_id_t                      acq_slot_i,
    input logic                          rel_valid_i,
    input slot_id_t                      rel_slot_i
);

  logic done_ok;
  logic done_bus;
  logic done_crc;
  logic done_program;
  logic done_aborted;
  logic retiring_with_refs;

  always_comb begin
    done_ok            = 1'b0;
    done_bus           = 1'b0;
    done_crc           = 1'b0;
    done_program       = 1'b0;
    done_aborted       = 1'b0;
    retiring_with_refs = 1'b0;
    for (int slot = 0; slot < int'(Cfg.NumSlots); slot++) begin
      done_ok |= slot_load_result_o[slot] == LoadResultOk;
      done_bus |= slot_load_result_o[slot] == LoadResultBus;
      done_crc |= slot_load_result_o[slot] == LoadResultCrc;
      done_program |= slot_load_result_o[slot] == LoadResultProgram;
      done_aborted |= slot_load_result_o[slot] == LoadResultAborted;
      retiring_with_refs |= (slot_state[slot] == SlotRetiring) && (slot_refs_o[slot] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_mtab_cmd_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_cmd_rsp_valid_o && slot_cmd_rsp_o == CmdResultOk);
  cp_mtab_cmd_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_cmd_rsp_valid_o && slot_cmd_rsp_o == CmdResultRefused);
  cp_mtab_cmd_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_cmd_rsp_valid_o && slot_cmd_rsp_o == CmdResultBusy);
  cp_mtab_cmd_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_cmd_rsp_valid_o && slot_cmd_rsp_o == CmdResultRange);
  cp_mtab_load_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_slot_done_o && done_ok);
  cp_mtab_load_bus :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_slot_done_o && done_bus);
  cp_mtab_verify_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_slot_done_o && done_crc);
  cp_mtab_verify_program :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_slot_done_o && done_program);
  cp_mtab_erase_aborts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_slot_done_o && done_aborted);
  cp_mtab_erase_while_loading :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_cmd_valid_i && slot_cmd_op_i == SlotCmdErase && load_busy_o);
  cp_mtab_retire_with_refs :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retiring_with_refs);
  cp_mtab_slot_empty_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_slot_empty_o);
  cp_mtab_acquire_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      acq_valid_i && rel_valid_i && acq_slot_i == rel_slot_i);
  cp_mtab_cmd_with_dispatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_cmd_valid_i && acq_valid_i && slot_cmd_slot_i == 8'(acq_slot_i));

endmodule

bind cgn_mtab cgn_cov_mtab #(
    .Cfg(Cfg)
) u_cov_mtab (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .slot_cmd_valid_i    (slot_cmd_valid_i),
    .slot_cmd_op_i       (slot_cmd_op_i),
    .slot_cmd_slot_i     (slot_cmd_slot_i),
    .slot_cmd_rsp_valid_o(slot_cmd_rsp_valid_o),
    .slot_cmd_rsp_o      (slot_cmd_rsp_o),
    .slot_load_result_o  (slot_load_result_o),
    .slot_refs_o         (slot_refs_o),
    .slot_state          (state),
    .load_busy_o         (load_busy_o),
    .evt_slot_done_o     (evt_slot_done_o),
    .evt_slot_empty_o    (evt_slot_empty_o),
    .acq_valid_i         (acq_valid_i),
    .acq_slot_i          (acq_slot_i),
    .rel_valid_i         (rel_valid_i),
    .rel_slot_i          (rel_slot_i)
);
