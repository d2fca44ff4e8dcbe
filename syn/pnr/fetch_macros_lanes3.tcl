# Ring macro placement of rsl_fetch on three lanes

# On three lanes a ring slot holds a 512-bit word in two 256 x 256 macros (33.25 x 84 um),
# the lower half in g_slot and the upper half in g_halves.g_upper, so the four rings hold
# 24 macros. A fakeram macro has every pin on its left edge in R0, with the clock and
# control pins at the top end. The two halves of a slot form a pair that faces its pin
# edges across a 28 um channel, and each half is flipped so that its clock and control
# pins sit at the end of the channel nearest the open core. Four pairs stand in a row at
# the bottom core edge and four at the top, with the channel open toward the core. The
# other four stand two in a column at the left and two at the right edge, between the
# rows, so that each ring's slots lie together around the core. Positions come from the
# core area, because the die follows from utilization.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x0 [expr { [$core xMin] / double($dbu) }]
set core_y0 [expr { [$core yMin] / double($dbu) }]
set core_x1 [expr { [$core xMax] / double($dbu) }]
set core_y1 [expr { [$core yMax] / double($dbu) }]
set macro_width 33.25
set macro_height 84.0
set pair_channel 28.0
set edge_margin 3.0
set min_gap 10.0
set pair_width [expr { 2 * $macro_width + $pair_channel }]

# Spread four pairs over the core width and the column pairs over the height between rows
set row_gap [expr { ($core_x1 - $core_x0 - 2 * $edge_margin - 4 * $pair_width) / 3 }]
set column_gap [expr { ($core_y1 - $core_y0 - 2 * $edge_margin - 4 * $macro_height) / 3 }]
if { $row_gap < $min_gap || $column_gap < $min_gap } {
  error [format "fetch_macros_lanes3: a %.1f x %.1f um core leaves %.1f and %.1f um between pairs" \
    [expr { $core_x1 - $core_x0 }] [expr { $core_y1 - $core_y0 }] $row_gap $column_gap]
}

# Place the two halves of one slot, lower half left and mirrored so that the pins face
proc place_slot_pair { slot x y left_orientation right_orientation } {
  global macro_width pair_channel
  lassign $slot ring index
  set tile "u_slot.g_macros.g_row\\\[0\\\].g_column\\\[0\\\].u_tile/g_256x256.u_macro"
  set lower "$ring/g_slot\\\[$index\\\].$tile"
  set upper "$ring/g_halves.g_upper\\\[$index\\\].$tile"
  place_macro -macro_name $lower -location [list $x $y] -orientation $left_orientation
  place_macro -macro_name $upper -location [list [expr { $x + $macro_width + $pair_channel }] $y] \
    -orientation $right_orientation
}

# Place a row of four pairs from the left core edge
proc place_slot_row { slots y left_orientation right_orientation } {
  global core_x0 edge_margin pair_width row_gap
  set x [expr { $core_x0 + $edge_margin }]
  foreach slot $slots {
    place_slot_pair $slot $x $y $left_orientation $right_orientation
    set x [expr { $x + $pair_width + $row_gap }]
  }
}

set bottom_row [expr { $core_y0 + $edge_margin }]
set top_row [expr { $core_y1 - $edge_margin - $macro_height }]
set lower_column [expr { $bottom_row + $macro_height + $column_gap }]
set upper_column [expr { $lower_column + $macro_height + $column_gap }]
set left_column [expr { $core_x0 + $edge_margin }]
set right_column [expr { $core_x1 - $edge_margin - $pair_width }]

# Luma and the first Cb slot at the bottom, clock corner up
place_slot_row {{u_ring_y 0} {u_ring_y 1} {u_ring_y 2} {u_ring_cb 0}} $bottom_row MY R0

# The first alpha slot and Cr at the top, clock corner down
place_slot_row {{u_ring_alpha 0} {u_ring_cr 0} {u_ring_cr 1} {u_ring_cr 2}} $top_row R180 MX

# Columns between the rows, clock corners toward the middle gap
place_slot_pair {u_ring_alpha 2} $left_column $lower_column MY R0
place_slot_pair {u_ring_alpha 1} $left_column $upper_column R180 MX
place_slot_pair {u_ring_cb 1} $right_column $lower_column MY R0
place_slot_pair {u_ring_cb 2} $right_column $upper_column R180 MX
