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

# A unit input is launched by a register of a neighbouring unit on the same
# clock tree, so its earliest arrival includes that register's clock insertion
# delay (about 150 ps at WC after clock tree synthesis) and its clock-to-output
# delay. A 50 ps budget made hold repair run out of buffers on cgn_mtab
# and cgn_cmd.
set in_min_delay  150.0
set out_min_delay 0.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_max_delay  -clock core_clk $data_inputs
set_input_delay  -min $in_min_delay  -clock core_clk $data_inputs
set_output_delay -max $out_max_delay -clock core_clk [all_outputs]
set_output_delay -min $out_min_delay -clock core_clk [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
