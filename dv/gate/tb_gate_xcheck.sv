// =============================================================================
// tb_gate_xcheck.sv
// Known control outputs of the netlist after reset
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_xcheck;

  import cgn_axi_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 64;

  logic          clk;
  logic          rst_n;
  cgn_axi_req_t  axi_req;
  cgn_axi_rsp_t  axi_rsp;
  cgn_lite_req_t reg_req;
  cgn_lite_rsp_t reg_rsp;
  logic          irq;

  int unsigned   num_checks;
  int unsigned   num_unknown;

  cgn_top_pnr u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .irq_o    (irq)
  );

  // ---------------------------------------------------------------------------
  // Clock and idle buses
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    axi_rsp = '0;
    reg_req = '0;
  end

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  task automatic expect_known(input string name, input logic [1:0] value, input int width,
                              input string phase);
    num_checks++;
    if ((^value) === 1'bx) begin
      num_unknown++;
      if (num_unknown <= 40 && width == 1) begin
        $display("[%0t] ERROR %s is %b %s", $time, name, value[0], phase);
      end else if (num_unknown <= 40) begin
        $display("[%0t] ERROR %s is %b %s", $time, name, value, phase);
      end
    end
  endtask

  task automatic check_outputs(input string phase);
    expect_known("axi aw_valid", {1'b0, axi_req.aw_valid}, 1, phase);
    expect_known("axi w_valid", {1'b0, axi_req.w_valid}, 1, phase);
    expect_known("axi b_ready", {1'b0, axi_req.b_ready}, 1, phase);
    expect_known("axi ar_valid", {1'b0, axi_req.ar_valid}, 1, phase);
    expect_known("axi r_ready", {1'b0, axi_req.r_ready}, 1, phase);
    expect_known("reg aw_ready", {1'b0, reg_rsp.aw_ready}, 1, phase);
    expect_known("reg w_ready", {1'b0, reg_rsp.w_ready}, 1, phase);
    expect_known("reg b_valid", {1'b0, reg_rsp.b_valid}, 1, phase);
    expect_known("reg b_resp", reg_rsp.b_resp, 2, phase);
    expect_known("reg ar_ready", {1'b0, reg_rsp.ar_ready}, 1, phase);
    expect_known("reg r_valid", {1'b0, reg_rsp.r_valid}, 1, phase);
    expect_known("reg r_resp", reg_rsp.r.resp, 2, phase);
    expect_known("irq", {1'b0, irq}, 1, phase);
  endtask

  // ---------------------------------------------------------------------------
  // Reset from X, then idle
  // ---------------------------------------------------------------------------
  // Reset is asserted from time zero, with every flop and macro output still X
  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_outputs("in reset");

    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("%0d cycles after reset", cycle + 1));
    end

    $display("%0d checks, %0d unknown", num_checks, num_unknown);
    if (num_checks == 0 || num_unknown > 0) begin
      $display("FAIL");
      $fatal(1, "control outputs unknown after reset");
    end
    $display("PASS");
    $finish;
  end

endmodule
