# =============================================================================
# gate_synth.tcl
# Flow synthesis with a fast ABC mapping
# =============================================================================

# The stock script takes its ABC script from abc_args, which the preamble sets
# and the script uses in one file. A write trace swaps in GATE_ABC_SCRIPT as
# the preamble sets the list, and leaves every other step of synthesis as is.
proc use_gate_abc_script { name element op } {
  upvar #0 abc_args abc_args
  set index [lsearch -exact $abc_args -script]
  if { $index < 0 } {
    error "abc_args holds no -script"
  }
  lset abc_args [expr { $index + 1 }] $::env(GATE_ABC_SCRIPT)
}

trace add variable ::abc_args write use_gate_abc_script
source $::env(SCRIPTS_DIR)/synth.tcl
