// =============================================================================
// cgn_tb_pkg.sv
// Top-level testbench classes
// =============================================================================

// Class fields, log records and register constants are read selectively by the tests.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNDRIVEN
package cgn_tb_pkg;

  import cgn_pkg::*;
  import cgn_axi_pkg::*;

  `include "cgn_dpi.svh"
  `include "cgn_tb_defs.svh"
  `include "cgn_tb_dram.svh"
  `include "cgn_tb_lite_op.svh"
  `include "cgn_tb_lite.svh"
  `include "cgn_tb_host.svh"
  `include "cgn_tb_chunk.svh"
  `include "cgn_tb_rand.svh"
  `include "cgn_tb_slot_model.svh"
  `include "cgn_tb_sb.svh"
  `include "cgn_tb_env.svh"

endpackage
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
