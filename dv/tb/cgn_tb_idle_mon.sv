// =============================================================================
// cgn_tb_idle_mon.sv
// Unit activity while STATUS.IDLE is set
// =============================================================================

module cgn_tb_idle_mon
  import cgn_pkg::*;
  import cgn_tb_pkg::*;
#(
    parameter cgn_cfg_t Cfg = CgnDefaultCfg
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    status_idle_i,
    input logic                    mxu_idle_i,
    input logic                    vpu_idle_i,
    input logic                    chunk_valid_i,
    input logic                    in_valid_i,
    input logic                    pass_valid_i,
    input logic                    post_valid_i,
    input logic                    dw_valid_i,
    input logic                    logit_valid_i,
    input logic [Cfg.NumLanes-1:0] lane_start_valid_i,
    input logic [Cfg.NumLanes-1:0] lane_active_i
);

  localparam int unsigned ReportLimit = 4;

  int unsigned reports;
  int unsigned busy_cycles;

  function automatic string busy_terms();
    string terms;
    terms = "";
    if (!mxu_idle_i) terms = {terms, " mxu"};
    if (!vpu_idle_i) terms = {terms, " vpu"};
    if (chunk_valid_i) terms = {terms, " chunk"};
    if (in_valid_i) terms = {terms, " sig-to-seq"};
    if (pass_valid_i) terms = {terms, " pass"};
    if (post_valid_i) terms = {terms, " post"};
    if (dw_valid_i) terms = {terms, " dw"};
    if (logit_valid_i) terms = {terms, " logit"};
    for (int unsigned lane = 0; lane < Cfg.NumLanes; lane++) begin
      if (lane_start_valid_i[lane] || lane_active_i[lane]) terms = {terms, $sformatf(" lane%0d", lane)};
    end
    return terms;
  endfunction

  // Every cycle with STATUS.IDLE set is checked, and the first few busy ones are reported
  initial begin
    reports     = 0;
    busy_cycles = 0;
    forever begin
      @(posedge clk_i);
      if (rst_ni && status_idle_i) begin
        string terms;
        terms = busy_terms();
        if (terms != "") begin
          busy_cycles++;
          if (reports < ReportLimit) begin
            tb_fail($sformatf("STATUS.IDLE set while busy:%s", terms));
            reports++;
          end
        end
      end
    end
  end

  final begin
    if (busy_cycles > 0) $display("STATUS.IDLE was set in %0d busy cycles", busy_cycles);
  end

endmodule
