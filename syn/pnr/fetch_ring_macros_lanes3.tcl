# Slot macro placement of one rsl_fetch ring on three lanes

# A three-lane ring holds three slots, each a 512-bit word in two 256 x 256 macros
# (33.25 x 84 um), the lower half in g_slot and the upper half in g_halves.g_upper. The
# two halves of a slot face their pin edges across a 28 um channel and are flipped so
# that their clock and control pins sit at the channel end nearest the open core, as in
# the whole unit. Slots 0 and 1 stand at the bottom core edge, one at each side, and slot
# 2 stands centred at the top edge. Positions come from the core area, because the die
# follows from utilization.
# The macros stand 12 um inside the core, so that the input buffers find sites between
# them and the die edge.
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
set edge_margin 12.0
set min_gap 10.0
set pair_width [expr { 2 * $macro_width + $pair_channel }]

# Stop if the bottom pairs or the rows would touch
set row_gap [expr { $core_x1 - $core_x0 - 2 * $edge_margin - 2 * $pair_width }]
set column_gap [expr { $core_y1 - $core_y0 - 2 * $edge_margin - 2 * $macro_height }]
if { $row_gap < $min_gap || $column_gap < $min_gap } {
  error [format "fetch_ring_macros_lanes3: a %.1f x %.1f um core leaves %.1f and %.1f um between pairs" \
    [expr { $core_x1 - $core_x0 }] [expr { $core_y1 - $core_y0 }] $row_gap $column_gap]
}

# Place the two halves of one slot, lower half left and mirrored so that the pins face
proc place_slot_pair { index x y left_orientation right_orientation } {
  global macro_width pair_channel
  set tile "u_slot.g_macros.g_row\\\[0\\\].g_column\\\[0\\\].u_tile/g_256x256.u_macro"
  set lower "g_slot\\\[$index\\\].$tile"
  set upper "g_halves.g_upper\\\[$index\\\].$tile"
  place_macro -macro_name $lower -location [list $x $y] -orientation $left_orientation
  place_macro -macro_name $upper -location [list [expr { $x + $macro_width + $pair_channel }] $y] \
    -orientation $right_orientation
}

set bottom_row [expr { $core_y0 + $edge_margin }]
set top_row [expr { $core_y1 - $edge_margin - $macro_height }]

# Slots 0 and 1 at the bottom corners, clock corner up
place_slot_pair 0 [expr { $core_x0 + $edge_margin }] $bottom_row MY R0
place_slot_pair 1 [expr { $core_x1 - $edge_margin - $pair_width }] $bottom_row MY R0

# Slot 2 centred at the top, clock corner down
place_slot_pair 2 [expr { ($core_x0 + $core_x1 - $pair_width) / 2 }] $top_row R180 MX
