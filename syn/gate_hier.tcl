# =============================================================================
# gate_hier.tcl
# Unit hierarchy kept in the gate-level netlist
# =============================================================================

# Each unit, and the blocks it repeats, stays a module of its own, so ABC maps
# one module at a time and the simulators can build the units apart. Names
# carry the instance path after a dollar sign, hence the patterns.
set keep_modules {
  cgn_regs cgn_mtab cgn_cmd cgn_dma cgn_sig cgn_spad cgn_seq
  cgn_mxu cgn_mxu_row
  cgn_vpu cgn_vpu_lane cgn_vpu_dw_lane
  cgn_beam cgn_beam_softmax cgn_beam_search cgn_beam_queue cgn_trace
}

foreach module $keep_modules {
  setattr -mod -set keep_hierarchy 1 "$module\$*"
}
