# =============================================================================
# cgn_mxu_macros.tcl
# Row column and accumulator tier of the cgn_mxu layout
# =============================================================================

# The array rows stand R0 in one column, row 0 at the top, so the bottom edge
# of every row, where its partial sums and tile word leave, faces the top edge
# of the next row, where they enter at the same x. The four accumulator
# groups stand R0 side by side below the last row, group 0 at the left under
# array column 0. The space above the column holds the tile loader, the space
# beside it the input skew, and the strip above the groups the output de-skew.
# The macro placer skips fixed macros and makes no halo blockages for them, so
# this script makes its own.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set core_lx [expr { [$core xMin] / double($dbu) }]
set core_ly [expr { [$core yMin] / double($dbu) }]
set core_ux [expr { [$core xMax] / double($dbu) }]
set core_uy [expr { [$core yMax] / double($dbu) }]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Channel between neighbouring rows, edge to edge. It carries 454 straight
# wires, needs no horizontal track, and keeps about 8 um of cell rows inside
# the halos for buffers on those wires.
set row_channel 10.0

# Strips above the column, between the last row and the groups, and below the
# groups, and the gap between groups
set top_strip    21.6
set deskew_strip 21.6
set bottom_strip 21.6
set group_gap    10.8

# Rows stand on multiples of 10.8 um in x, where the M5 tracks (48 nm) of the
# unit meet its M5 strap pitch (5.4 um), so that the chained pins, which avoid
# the straps of the row, avoid those of the unit too. The unit and the row
# both have a core margin of 2.16 um. Rows and groups stand on multiples of
# 2.16 um in y, where the cell rows (270 nm) meet the M4 tracks (48 nm).
set grid_x 10.8
set grid_y 2.16

proc snap { value grid } {
  return [expr { round($value / $grid) * $grid }]
}

proc snap_up { value grid } {
  return [expr { ceil($value / $grid - 1e-9) * $grid }]
}

proc place_fixed { inst x y } {
  global block dbu halo_x halo_y
  place_macro -macro_name [$inst getName] -location [list [format %.3f $x] [format %.3f $y]] \
    -orientation R0
  set box [$inst getBBox]
  set blockage [odb::dbBlockage_create $block \
    [expr { [$box xMin] - round($halo_x * $dbu) }] [expr { [$box yMin] - round($halo_y * $dbu) }] \
    [expr { [$box xMax] + round($halo_x * $dbu) }] [expr { [$box yMax] + round($halo_y * $dbu) }]]
  $blockage setSoft
}

# -----------------------------------------------------------------------------
# Blocks
# -----------------------------------------------------------------------------
set rows   {}
set groups {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  set name   [string map {\\ ""} [$inst getName]]
  if { $master == "cgn_mxu_row" && [regexp {g_row\[(\d+)\]} $name -> index] } {
    lappend rows [list $index $inst]
  } elseif { $master == "cgn_mxu_acc" && [regexp {g_group\[(\d+)\]} $name -> index] } {
    lappend groups [list $index $inst]
  } elseif { [[$inst getMaster] isBlock] } {
    utl::error FLW 821 "cgn_mxu_macros.tcl: no place for macro $name ($master)."
  }
}
if { $rows == {} || $groups == {} } {
  utl::error FLW 822 "cgn_mxu_macros.tcl: [llength $rows] rows and [llength $groups] groups found."
}
set rows   [lsort -integer -index 0 $rows]
set groups [lsort -integer -index 0 $groups]

set row_master   [[lindex $rows 0 1] getMaster]
set row_w        [expr { [$row_master getWidth] / double($dbu) }]
set row_h        [expr { [$row_master getHeight] / double($dbu) }]
set group_master [[lindex $groups 0 1] getMaster]
set group_w      [expr { [$group_master getWidth] / double($dbu) }]
set group_h      [expr { [$group_master getHeight] / double($dbu) }]

set row_pitch [snap_up [expr { $row_h + $row_channel }] $grid_y]
set column_h  [expr { ([llength $rows] - 1) * $row_pitch + $row_h }]
set tier_w    [expr { [llength $groups] * $group_w + ([llength $groups] - 1) * $group_gap }]

# -----------------------------------------------------------------------------
# Fit
# -----------------------------------------------------------------------------
set group_y [snap_up [expr { $core_ly + $bottom_strip }] $grid_y]
set last_y  [snap_up [expr { $group_y + $group_h + $deskew_strip }] $grid_y]
set top_y   [expr { $last_y + $column_h }]
if { $top_y + $top_strip > $core_uy } {
  utl::error FLW 823 "cgn_mxu_macros.tcl: the column reaches [format %.2f $top_y] um,\
    above [format %.2f [expr { $core_uy - $top_strip }]] um."
}
if { $tier_w > $core_ux - $core_lx } {
  utl::error FLW 824 "cgn_mxu_macros.tcl: the groups need [format %.2f $tier_w] um of\
    [format %.2f [expr { $core_ux - $core_lx }]] um."
}

set center   [expr { ($core_lx + $core_ux) / 2 }]
set column_x [snap [expr { $center - $row_w / 2 }] $grid_x]
set tier_x   [snap [expr { $center - $tier_w / 2 }] 0.432]

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set count [llength $rows]
foreach entry $rows {
  lassign $entry index inst
  place_fixed $inst $column_x [expr { $last_y + ($count - 1 - $index) * $row_pitch }]
}

set x $tier_x
foreach entry $groups {
  lassign $entry index inst
  place_fixed $inst $x $group_y
  set x [snap_up [expr { $x + $group_w + $group_gap }] 0.432]
}

utl::info FLW 825 "Rows at x [format %.2f $column_x] um every [format %.2f $row_pitch] um from\
  [format %.2f $last_y] to [format %.2f [expr { $top_y - $row_h }]] um, groups at y [format %.2f $group_y] um."
