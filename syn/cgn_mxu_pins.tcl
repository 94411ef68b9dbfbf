# =============================================================================
# cgn_mxu_pins.tcl
# Edge pins of the matrix unit blocks
# =============================================================================

# Rows of the array are stacked in one column in the unit above, each row R0
# below the one before. Every signal chained from row to row enters a row on
# its top edge and leaves on the bottom edge at the same x, so the output of
# a bit in one row faces the input of that bit in the next row. The
# accumulator groups stand below the last row and take the partial sums and
# step tags on their top edge.

# The flow sources this file inside a procedure, so its state is global
set ::block [ord::get_db_block]
set ::dbu   [$::block getDbUnitsPerMicron]
set ::die   [$::block getDieArea]
set ::core  [$::block getCoreArea]

proc um { value } {
  return [expr { $value / double($::dbu) }]
}

# Bits of a port in index order, or the port itself when it is one bit wide
proc port_bits { name } {
  global block
  if { [$block findBTerm $name] != "NULL" } {
    return [list $name]
  }
  set prefix "$name\["
  set bits {}
  foreach bterm [$block getBTerms] {
    set bit_name [$bterm getName]
    if { [string first $prefix $bit_name] == 0 } {
      scan [string range $bit_name [string length $prefix] end] %d index
      lappend bits [list $index $bit_name]
    }
  }
  if { $bits == {} } {
    utl::error FLW 811 "cgn_mxu_pins.tcl: no port $name in [$block getName]."
  }
  set names {}
  foreach bit [lsort -integer -index 0 $bits] {
    lappend names [lindex $bit 1]
  }
  return $names
}

# -----------------------------------------------------------------------------
# Array row
# -----------------------------------------------------------------------------
# The chained signals are paired input to output and ordered by array column,
# the weight byte of a column beside its partial sum, with the tile-row control
# ahead of column 0 at the left. Each pair gets one M5 track.
proc row_chain {} {
  set pairs {}
  foreach port {wgt_valid wgt_bank wgt_index} {
    foreach in [port_bits ${port}_i] out [port_bits ${port}_o] {
      lappend pairs [list $in $out]
    }
  }

  set data_in   [port_bits wgt_data_i]
  set data_out  [port_bits wgt_data_o]
  set psum_in   [port_bits psum_i]
  set psum_out  [port_bits psum_o]
  set columns   [expr { [llength $data_in] / 8 }]
  set psum_bits [expr { [llength $psum_in] / $columns }]
  for { set col 0 } { $col < $columns } { incr col } {
    for { set bit 0 } { $bit < 8 } { incr bit } {
      set index [expr { 8 * $col + $bit }]
      lappend pairs [list [lindex $data_in $index] [lindex $data_out $index]]
    }
    for { set bit 0 } { $bit < $psum_bits } { incr bit } {
      set index [expr { $psum_bits * $col + $bit }]
      lappend pairs [list [lindex $psum_in $index] [lindex $psum_out $index]]
    }
  }
  return $pairs
}

# M5 tracks over the core, less those beside the M5 strap pairs of pdn.tcl
# (5.4 um apart from 0.3 um), so that every pin wire runs straight into the
# core and, with the rows set on the same strap grid, straight across the
# channel to the next row.
proc free_tracks {} {
  global block core
  set grid   [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
  set pitch  [expr { round(5.4 * $::dbu) }]
  set first  [expr { [$core xMin] + round(0.15 * $::dbu) }]
  set last   [expr { [$core xMin] + round(0.75 * $::dbu) }]
  set tracks {}
  foreach x [$grid getGridX] {
    if { $x < [$core xMin] || $x > [$core xMax] } {
      continue
    }
    set phase [expr { ($x - [$core xMin]) % $pitch + [$core xMin] }]
    if { $phase >= $first && $phase <= $last } {
      continue
    }
    lappend tracks $x
  }
  return $tracks
}

proc place_row_pins {} {
  global die
  set pairs  [row_chain]
  set tracks [free_tracks]
  set count  [llength $pairs]
  if { [llength $tracks] < 2 * $count } {
    utl::error FLW 812 "cgn_mxu_pins.tcl: [llength $tracks] free M5 tracks for $count chained pins."
  }

  set top    [um [$die yMax]]
  set bottom [um [$die yMin]]
  for { set index 0 } { $index < $count } { incr index } {
    set track [expr { int(($index + 0.5) * [llength $tracks] / $count) }]
    set x     [um [lindex $tracks $track]]
    lassign [lindex $pairs $index] in out
    place_pin -pin_name $in -layer M5 -location [list $x $top] -pin_size {0.024 0.192} \
      -force_to_die_boundary
    place_pin -pin_name $out -layer M5 -location [list $x $bottom] -pin_size {0.024 0.192} \
      -force_to_die_boundary
  }
  utl::info FLW 813 "Placed $count chained pin pairs on [llength $tracks] free M5 tracks."

  # Activations enter at column 0, beside the clock and reset
  set left [concat rst_ni clk_i feed_bank_i [lreverse [port_bits feed_value_i]]]
  set_io_pin_constraint -region left:* -pin_names $left -group -order
}

# -----------------------------------------------------------------------------
# Accumulator group
# -----------------------------------------------------------------------------
# The step tag and the partial sums of the group, lane 0 at the left, face the
# last row. place_pins sets them in order on the top edge and places the other
# pins freely.
proc place_acc_pins {} {
  set top [concat tag_valid_i tag_first_i tag_last_i [port_bits tag_addr_i] [port_bits psum_i]]
  set_io_pin_constraint -region top:* -pin_names $top -group -order
}

switch [$::block getName] {
  cgn_mxu_row { place_row_pins }
  cgn_mxu_acc { place_acc_pins }
  default {
    utl::error FLW 814 "cgn_mxu_pins.tcl: no pin scheme for [$::block getName]."
  }
}
