# =============================================================================
# synth_blocks.tcl
# Stock synthesis around separately built blocks
# =============================================================================

source $::env(SCRIPTS_DIR)/synth.tcl

# Block instances keep the parameters of their RTL, which the OpenROAD netlist
# reader rejects, so they are stripped from the written netlist.
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
set handle [open $netlist r]
set text [read $handle]
close $handle

foreach block $::env(SYNTH_BLACKBOXES) {
  set count [regsub -all "(\n *$block) #\\(\n(?: +\\.\[^\n\]*\n)+ *\\)" $text {\1} text]
  puts "Stripped parameters from $count instances of $block"
}

set handle [open $netlist w]
puts -nonewline $handle $text
close $handle
