// =============================================================================
// cgn_cov_regs.sv
// Register file cover points
// =============================================================================

module cgn_cov_regs
  import cgn_pkg::*;
  import cgn_axi_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       b_valid,
    input logic       b_ready,
    input logic [1:0] b_resp,
    input logic       r_valid,
    input logic       r_ready,
    input logic [1:0] r_resp,
    input logic       irq_o,
    input logic       enable_o,
    input logic       halted_i,
    input logic       cpl_valid_i,
    input logic       fatal_i,
    input logic       write_go,
    input logic       read_go,
    input logic       wr_events,
    input logic       wr_counter_clear,
    input logic       wr_commit,
    input logic       clear_bit0,
    input logic       clear_cycles
);

  logic b_error;
  logic r_error;

  assign b_error = b_valid && b_ready && (b_resp == AxiRespSlverr);
  assign r_error = r_valid && r_ready && (r_resp == AxiRespSlverr);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_reg_write_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_error);
  cp_reg_read_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_error);
  cp_reg_read_write_same_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_go && read_go);
  cp_reg_event_clear_collide :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_events && clear_bit0 && cpl_valid_i);
  cp_reg_counter_clear_collide :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_counter_clear && clear_cycles);
  cp_reg_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_commit && clear_bit0);
  cp_reg_irq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(irq_o));
  cp_reg_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fatal_i);
  cp_reg_halt_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(halted_i));
  cp_reg_disable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(enable_o));

endmodule

bind cgn_regs cgn_cov_regs u_cov_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .b_valid         (reg_rsp_o.b_valid),
    .b_ready         (reg_req_i.b_ready),
    .b_resp          (reg_rsp_o.b_resp),
    .r_valid         (reg_rsp_o.r_valid),
    .r_ready         (reg_req_i.r_ready),
    .r_resp          (reg_rsp_o.r.resp),
    .irq_o           (irq_o),
    .enable_o        (enable_o),
    .halted_i        (halted_i),
    .cpl_valid_i     (cpl_valid_i),
    .fatal_i         (fatal_i),
    .write_go        (write_go),
    .read_go         (read_go),
    .wr_events       (wr.events),
    .wr_counter_clear(wr.counter_clear),
    .wr_commit       (wr.commit),
    .clear_bit0      (write_data[0]),
    .clear_cycles    (write_data[8])
);
