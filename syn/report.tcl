# =============================================================================
# report.tcl
# Cell, area and setup summary of one flow stage
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set stage    $::env(CGN_STAGE)
set out_file $::env(CGN_REPORT)

load_design $stage.odb $stage.sdc

# Parasitics and clocks as far as the stage has them
set stage_number [string index $stage 0]
if { $stage == "6_final" && [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif { $stage_number >= 3 } {
  estimate_parasitics -placement
}
if { $stage_number >= 4 } {
  set_propagated_clock [all_clocks]
}

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Logic levels count the cells a path passes through, not the launching flop
proc path_levels { path_end } {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr levels
    }
  }
  if { ![get_property [get_property $path_end startpoint] is_port] } {
    incr levels -1
  }
  return [expr { max($levels, 0) }]
}

proc pin_or_port_name { pin } {
  return [get_full_name $pin]
}

proc describe_path { label path_ends } {
  if { [llength $path_ends] == 0 } {
    return [format "%-22s none" $label]
  }
  set path_end [lindex $path_ends 0]
  return [format "%-22s %9.1f ps  levels %3d  %s -> %s" $label \
    [get_property $path_end slack] [path_levels $path_end] \
    [pin_or_port_name [get_property $path_end startpoint]] \
    [pin_or_port_name [get_property $path_end endpoint]]]
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set block     [ord::get_db_block]
set num_cells 0
set num_macros 0
set num_flops 0
set area      0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  set inst_area [expr { [$master getWidth] * [$master getHeight] / 1e6 }]
  set area [expr { $area + $inst_area }]
  if { [$master isBlock] } {
    incr num_macros
    set macro_area [expr { $macro_area + $inst_area }]
  } else {
    incr num_cells
  }
}
set num_flops [llength [all_registers -cells]]

set data_ends [concat [all_registers -data_pins] [all_outputs]]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "direction == input"] {
      lappend data_ends $pin
    }
  }
}
set reset_ports [get_ports -quiet rst_ni]

# The data pins include the asynchronous set and clear pins, so the data
# figures take the clock groups only and leave recovery and removal to the
# asynchronous group
set clock_groups {}
foreach clock [all_clocks] {
  lappend clock_groups [get_full_name $clock]
}

# Internal paths start at a register or macro clock pin
set internal_starts [all_registers -clock_pins]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "is_clock == 1"] {
      lappend internal_starts $pin
    }
  }
}

set fh [open $out_file w]
puts $fh [format "%-22s %s" "Design" $::env(DESIGN_NAME)]
puts $fh [format "%-22s %s" "Stage" $stage]
puts $fh [format "%-22s %d" "Standard cells" $num_cells]
puts $fh [format "%-22s %d" "Registers" $num_flops]
puts $fh [format "%-22s %d" "Macros" $num_macros]
puts $fh [format "%-22s %.1f um2" "Cell area" [expr { $area - $macro_area }]]
puts $fh [format "%-22s %.1f um2" "Macro area" $macro_area]
puts $fh [format "%-22s %s" "Reset port" [expr { [llength $reset_ports] > 0 ? "rst_ni" : "none" }]]

# Nets of two or more pins without a wire, as design_is_routed counts them
if { $stage == "5_route" || $stage == "6_final" } {
  set signal_nets 0
  set unrouted_nets 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getBTermCount] + [llength [$net getITerms]] < 2 } {
      continue
    }
    incr signal_nets
    if { [$net getWire] == "NULL" && ![$net isConnectedByAbutment] } {
      incr unrouted_nets
    }
  }
  puts $fh [format "%-22s %d" "Signal nets" $signal_nets]
  puts $fh [format "%-22s %d" "Unrouted nets" $unrouted_nets]
}

# Recovery and removal at the asynchronous set and clear pins. In the synthesis
# and floorplan reports the clocks are ideal and the reset net is unbuffered, so
# these two figures are checked only from 4_cts on.
set lines {}
foreach name $::env(CORNERS) {
  dict lappend lines $name [describe_path "  Recovery" \
    [find_timing_paths -path_delay max -corner $name -path_group asynchronous -group_path_count 1]]
  dict lappend lines $name [describe_path "  Removal" \
    [find_timing_paths -path_delay min -corner $name -path_group asynchronous -group_path_count 1]]
}

# Before clock tree synthesis the unbuffered reset net would set the data
# figures, so paths from rst_ni are cut there, in this report only and never in
# the constraints. From 4_cts on they stay, because rst_ni can also reach data
# pins, such as the reset pins of a block.
if { [llength $reset_ports] > 0 && $stage_number < 4 } {
  set_false_path -from $reset_ports
}

foreach name $::env(CORNERS) {
  dict lappend lines $name [describe_path "  Setup, data" \
    [find_timing_paths -path_delay max -corner $name -path_group $clock_groups -to $data_ends \
      -group_path_count 1]]
  dict lappend lines $name [describe_path "  Setup, internal" \
    [find_timing_paths -path_delay max -corner $name -path_group $clock_groups -from $internal_starts \
      -to $data_ends -group_path_count 1]]
  dict lappend lines $name [describe_path "  Hold, data" \
    [find_timing_paths -path_delay min -corner $name -path_group $clock_groups -to $data_ends \
      -group_path_count 1]]
  dict lappend lines $name [format "%-22s %d" "  Setup, failing ends" \
    [llength [find_timing_paths -path_delay max -corner $name -path_group $clock_groups -to $data_ends \
      -slack_max 0 -endpoint_path_count 1 -group_path_count 100000]]]
}

# Clock arrival at register and macro clock pins, late arrival of the rising
# edge, once the tree exists. A macro adds its own insertion delay behind its pin
proc clock_arrival_range { label pins corner } {
  set low ""
  set high ""
  foreach pin $pins {
    sta::redirect_string_begin
    report_arrival -scene $corner $pin
    set text [sta::redirect_string_end]
    if { ![regexp {\^\) r [-\d.]+:([-\d.]+)} $text -> arrival] } {
      continue
    }
    if { $low == "" || $arrival < $low } { set low $arrival }
    if { $high == "" || $arrival > $high } { set high $arrival }
  }
  if { $low == "" } {
    return [format "%-22s none" $label]
  }
  return [format "%-22s %7.1f to %7.1f ps" $label $low $high]
}

if { $stage_number >= 4 } {
  set macro_clocks {}
  set macro_names {}
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] } {
      lappend macro_names [string map {\\ ""} [$inst getName]]
      foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "is_clock == 1"] {
        lappend macro_clocks $pin
      }
    }
  }
  set register_clocks {}
  foreach pin [all_registers -clock_pins -edge_triggered] {
    if { [lsearch -exact $macro_names [get_full_name [get_cells -of_objects $pin]]] < 0 } {
      lappend register_clocks $pin
    }
  }
  foreach name $::env(CORNERS) {
    dict lappend lines $name [clock_arrival_range "  Clock, registers" $register_clocks $name]
    dict lappend lines $name [clock_arrival_range "  Clock, macros" $macro_clocks $name]
  }
}

# Full worst paths beside the summary
report_checks -path_delay max -corner WC -path_group $clock_groups -to $data_ends -group_path_count 5 \
  -fields {fanout cap slew} > [file rootname $out_file]_setup_wc.txt
report_checks -path_delay min -corner BC -path_group $clock_groups -to $data_ends -group_path_count 5 \
  > [file rootname $out_file]_hold_bc.txt
report_checks -path_delay min_max -path_group asynchronous -group_path_count 5 \
  > [file rootname $out_file]_reset.txt

# Before placement the data nets are unbuffered too. The loaded copy is
# buffered and resized without wires, never written back, so that logic depth
# can be told apart from fanout.
if { $stage_number < 3 } {
  repair_design
  foreach name $::env(CORNERS) {
    dict lappend lines $name [describe_path "  Setup, buffered" \
      [find_timing_paths -path_delay max -corner $name -path_group $clock_groups -to $data_ends \
        -group_path_count 1]]
  }
}

dict for {name corner_lines} $lines {
  puts $fh ""
  puts $fh "Corner $name"
  foreach line $corner_lines {
    puts $fh $line
  }
}
close $fh

puts [exec cat $out_file]
