// =============================================================================
// cgn_cov_trace.sv
// Trace unit cover points
// =============================================================================

module cgn_cov_trace
  import cgn_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        done_valid_o,
    input cgn_status_e done_status,
    input frame_cnt_t  done_bases,
    input frame_cnt_t  done_frames,
    input logic        write_error,
    input logic        data_stall,
    input logic        request_stall,
    input logic        bank_free_valid_o
);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_trace_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && done_status == StatusOk && done_bases != '0);
  cp_trace_no_bases :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && done_status == StatusOk && done_bases == '0 && done_frames != '0);
  cp_trace_zero_frames :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && done_frames == '0);
  cp_trace_max_frames :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && 32'(done_frames) == Cfg.MaxFrames);
  cp_trace_bus_status :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && done_status == StatusBus);
  cp_trace_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_error);
  cp_trace_data_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_stall);
  cp_trace_request_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) request_stall);
  cp_trace_bank_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_free_valid_o);

endmodule

bind cgn_trace cgn_cov_trace #(
    .Cfg(Cfg)
) u_cov_trace (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .done_valid_o     (done_valid_o),
    .done_status      (done_o.status),
    .done_bases       (done_o.bases),
    .done_frames      (done_o.frames),
    .write_error      (res_wrsp_valid_i && res_wrsp_ready_o && res_wrsp_i.err),
    .data_stall       (res_wdat_valid_o && !res_wdat_ready_i),
    .request_stall    (res_req_valid_o && !res_req_ready_i),
    .bank_free_valid_o(bank_free_valid_o)
);
