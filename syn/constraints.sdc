# =============================================================================
# constraints.sdc
# Timing constraints for every unit and the top level
# =============================================================================

# Times in ps, capacitance in fF (ASAP7 library units)

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_port_name clk_i
set clk_period    2500.0

create_clock -name core_clk -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 25.0 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A unit port meets another unit inside the same cycle, so each side gets 30
# percent of the period and the wires between them the rest
set in_max_delay  [expr {0.30 * $clk_period}]
set out_max_delay [expr {0.30 * $clk_period}]

# A unit port meets a register of a neighbouring unit on the same balanced
# clock tree, whose clock arrives with this unit's own. Port delays are
# therefore taken from the clock pin of one of the unit's flops, so that they
# carry the unit's clock insertion delay. Timed from the clock port instead, a
# minimum input delay had to stand in for that insertion delay. The tree of
# cgn_mtab is 300 to 380 ps deep at WC, and with 150 ps hold repair of cgn_cmd
# ran out of buffers. The 20 ps minimum is the neighbour's clock-to-output delay less the
# skew between the two registers.
set in_min_delay  20.0
set out_min_delay 0.0

set flop_clock_pins {}
foreach pin [all_registers -clock_pins -edge_triggered] {
  if { [get_property $pin lib_pin_name] == "CLK" } {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
set ref_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_max_delay  -clock core_clk -reference_pin $ref_pin $data_inputs
set_input_delay  -min $in_min_delay  -clock core_clk -reference_pin $ref_pin $data_inputs
set_output_delay -max $out_max_delay -clock core_clk -reference_pin $ref_pin [all_outputs]
set_output_delay -min $out_min_delay -clock core_clk -reference_pin $ref_pin [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
