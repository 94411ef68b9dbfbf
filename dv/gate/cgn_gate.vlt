// =============================================================================
// cgn_gate.vlt
// Hierarchical blocks of the gate-level build
// =============================================================================

`verilator_config

// -----------------------------------------------------------------------------
// One block per unit
// -----------------------------------------------------------------------------
hier_block -module "cgn_regs__*"
hier_block -module "cgn_mtab__*"
hier_block -module "cgn_cmd__*"
hier_block -module "cgn_dma__*"
hier_block -module "cgn_sig__*"
hier_block -module "cgn_spad__*"
hier_block -module "cgn_seq__*"
hier_block -module "cgn_mxu__*"
hier_block -module "cgn_vpu__*"
hier_block -module "cgn_beam__*"
hier_block -module "cgn_trace__*"
