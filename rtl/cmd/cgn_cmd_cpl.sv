// =============================================================================
// cgn_cmd_cpl.sv
// Completion ring writer with halt and retry
// =============================================================================

module cgn_cmd_cpl
  import cgn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  enable_i,
  input  dram_addr_t            cq_base_i,
  input  logic           [15:0] cq_size_i,
  input  logic           [15:0] cq_head_i,
  input  logic                  cq_reset_i,
  input  logic                  entry_ready_i,
  input  cgn_cpl_t              entry_i,
  input  logic                  entry_held_i,
  input  slot_id_t              entry_slot_i,
  input  ctx_id_t               entry_ctx_i,
  output logic                  entry_pop_o,
  output logic                  rel_valid_o,
  output slot_id_t              rel_slot_o,
  output logic                  cpl_req_valid_o,
  output cgn_dma_req_t          cpl_req_o,
  input  logic                  cpl_req_ready_i,
  output logic                  cpl_wdat_valid_o,
  output cgn_dma_wdata_t        cpl_wdat_o,
  input  logic                  cpl_wdat_ready_i,
  input  logic                  cpl_wrsp_valid_i,
  // The response context is the one this unit sent
  /* verilator lint_off UNUSEDSIGNAL */
  input  cgn_dma_wrsp_t         cpl_wrsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                  cpl_wrsp_ready_o,
  output logic           [15:0] cq_tail_o,
  output logic                  halted_o,
  output logic           [15:0] err_index_o,
  output logic                  fatal_o,
  output logic                  event_valid_o,
  output cgn_cpl_t              event_o,
  output logic                  busy_o
);

  typedef enum logic [1:0] {
    CplIdle,
    CplIssue,
    CplWait
  } cpl_state_e;

  cpl_state_e        state_q;
  logic       [15:0] tail_q;
  logic              phase_q;
  logic              halted_q;
  logic       [15:0] err_index_q;
  logic              enable_q;
  logic              req_pending_q;
  logic              wdat_pending_q;
  cgn_cpl_t          cpl_q;
  dram_addr_t        addr_q;
  logic              held_q;
  slot_id_t          slot_q;
  ctx_id_t           ctx_q;
  logic              fatal_q;
  logic              event_valid_q;
  logic              rel_valid_q;

  // ---------------------------------------------------------------------------
  // Ring room
  // ---------------------------------------------------------------------------
  logic       [15:0] tail_next;
  logic              ring_room;
  logic              start;
  logic              wrsp_fire;
  logic              write_ok;
  logic              write_err;

  assign tail_next = (tail_q == cq_size_i - 16'd1) ? '0 : tail_q + 16'd1;
  assign ring_room = (cq_size_i != '0) && (tail_next != cq_head_i);
  assign start     = (state_q == CplIdle) && !halted_q && !cq_reset_i && ring_room && entry_ready_i;
  assign wrsp_fire = cpl_wrsp_valid_i && cpl_wrsp_ready_o;
  assign write_ok  = wrsp_fire && !cpl_wrsp_i.err;
  assign write_err = wrsp_fire && cpl_wrsp_i.err;

  // ---------------------------------------------------------------------------
  // Write sequence
  // ---------------------------------------------------------------------------
  logic req_fire;
  logic wdat_fire;

  assign req_fire  = cpl_req_valid_o && cpl_req_ready_i;
  assign wdat_fire = cpl_wdat_valid_o && cpl_wdat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CplIdle;
      req_pending_q  <= 1'b0;
      wdat_pending_q <= 1'b0;
    end else begin
      unique case (state_q)
        CplIdle: begin
          if (start) begin
            state_q        <= CplIssue;
            req_pending_q  <= 1'b1;
            wdat_pending_q <= 1'b1;
          end
        end
        CplIssue: begin
          if (req_fire) begin
            req_pending_q <= 1'b0;
          end
          if (wdat_fire) begin
            wdat_pending_q <= 1'b0;
          end
          if ((req_fire || !req_pending_q) && (wdat_fire || !wdat_pending_q)) begin
            state_q <= CplWait;
          end
        end
        CplWait: begin
          if (wrsp_fire) begin
            state_q <= CplIdle;
          end
        end
        default: begin
          state_q <= CplIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      slot_q <= '0;
      ctx_q  <= '0;
    end else if (start) begin
      held_q <= entry_held_i;
      slot_q <= entry_slot_i;
      ctx_q  <= entry_ctx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      cpl_q                     <= entry_i;
      cpl_q.flags[CplFlagPhase] <= phase_q;
      addr_q                    <= cq_base_i + (dram_addr_t'(tail_q) << 5);
    end
  end

  assign cpl_req_valid_o  = (state_q == CplIssue) && req_pending_q;
  assign cpl_req_o.addr   = addr_q;
  assign cpl_req_o.beats  = BeatsWidth'(1);
  assign cpl_req_o.ctx    = ctx_q;
  assign cpl_wdat_valid_o = (state_q == CplIssue) && wdat_pending_q;
  assign cpl_wdat_o.data  = 256'(cpl_q);
  assign cpl_wdat_o.strb  = '1;
  assign cpl_wdat_o.last  = 1'b1;
  assign cpl_wrsp_ready_o = (state_q == CplWait);

  // ---------------------------------------------------------------------------
  // Ring tail, phase, halt
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q        <= '0;
      phase_q       <= 1'b1;
      halted_q      <= 1'b0;
      err_index_q   <= '0;
      enable_q      <= 1'b0;
      fatal_q       <= 1'b0;
      event_valid_q <= 1'b0;
      rel_valid_q   <= 1'b0;
    end else begin
      enable_q      <= enable_i;
      fatal_q       <= write_err;
      event_valid_q <= write_ok;
      rel_valid_q   <= write_ok && held_q;

      if (cq_reset_i) begin
        tail_q  <= '0;
        phase_q <= 1'b1;
      end else if (write_ok) begin
        tail_q <= tail_next;
        if (tail_next == '0) begin
          phase_q <= !phase_q;
        end
      end

      if (write_err) begin
        halted_q    <= 1'b1;
        err_index_q <= tail_q;
      end else if (enable_i && !enable_q) begin
        halted_q <= 1'b0;
      end
    end
  end

  assign entry_pop_o   = write_ok;
  assign rel_valid_o   = rel_valid_q;
  assign rel_slot_o    = slot_q;
  assign cq_tail_o     = tail_q;
  assign halted_o      = halted_q;
  assign err_index_o   = err_index_q;
  assign fatal_o       = fatal_q;
  assign event_valid_o = event_valid_q;
  assign event_o       = cpl_q;
  assign busy_o        = (state_q != CplIdle);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_o && !cpl_req_ready_i |=> cpl_req_valid_o && $stable(
    cpl_req_o
  ));
  a_wdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_wdat_valid_o && !cpl_wdat_ready_i |=> cpl_wdat_valid_o && $stable(
    cpl_wdat_o
  ));
  a_wrsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_wrsp_valid_i |-> state_q != CplIdle);
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !busy_o);
`endif

endmodule
