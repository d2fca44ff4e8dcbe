# Ring macro placement of rsl_fetch

# The die of 311.4 um square comes from 40% utilization of 37,571 cells with the twelve
# 33.25 x 84 um ring macros. A fakeram macro has every pin on its left edge in R0, with
# the clock and control pins at the top end. The macros stand in two rows of three
# pairs, at the bottom and top die edges. The two macros of a pair face their pin edges
# across a 28 um channel, and each is flipped so that its clock and control pins sit at
# the inner corner, next to the core, rather than 84 um away at the die edge.
set pair_channel 28.0
set pair_gap 10.0
set macro_width 33.25
set left_edge 3.026
set bottom_row 3.096
set top_row 224.0

# Place one row as pairs of slots, left macro mirrored so that its pins face right
proc place_ring_row { slots row_y left_orientation right_orientation } {
  global pair_channel pair_gap macro_width left_edge
  set x $left_edge
  foreach {left right} $slots {
    foreach slot [list $left $right] orientation [list $left_orientation $right_orientation] {
      lassign $slot ring index
      set name "$ring/g_slot\\\[$index\\\].u_slot.g_macros.g_row\\\[0\\\].g_column\\\[0\\\].u_tile/g_256x256.u_macro"
      place_macro -macro_name $name -location [list $x $row_y] -orientation $orientation
      set x [expr { $x + $macro_width + $pair_channel }]
    }
    set x [expr { $x - $pair_channel + $pair_gap }]
  }
}

# Luma and Cr rings at the bottom, clock corner up
place_ring_row {{u_ring_y 0} {u_ring_y 1} {u_ring_y 2} {u_ring_cr 0} {u_ring_cr 1} {u_ring_cr 2}} \
  $bottom_row MY R0

# Cb and alpha rings at the top, clock corner down
place_ring_row {{u_ring_cb 0} {u_ring_cb 1} {u_ring_cb 2} {u_ring_alpha 0} {u_ring_alpha 1} {u_ring_alpha 2}} \
  $top_row R180 MX
