// =============================================================================
// cgn_tb_if.sv
// Testbench clock, reset and cycle count
// =============================================================================

// The interrupt level is sampled by the tests only.
// verilator lint_off UNUSEDSIGNAL
interface cgn_tb_if;
  logic            clk_i;
  logic            rst_ni;
  logic            rst_req;
  logic            irq;
  longint unsigned cycle;
endinterface
// verilator lint_on UNUSEDSIGNAL
