# Tile buffer macro placement of one rsl_proxy plane

# A plane holds two 64 x 256 tile buffers (33.25 x 46.8 um), each with every pin on its
# left edge in R0 and the clock and control pins at the top end. The macro placer stands
# them face to face at the bottom edge of the core, about 100 um wide, which crowds both
# pin edges into one channel as in the whole unit, where global routing overflowed there.
# Buffer 0 is placed at the bottom left and buffer 1 at the top right, each with its pin
# edge facing the open core and its clock and control pins toward the core middle.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x0 [expr { [$core xMin] / double($dbu) }]
set core_y0 [expr { [$core yMin] / double($dbu) }]
set core_x1 [expr { [$core xMax] / double($dbu) }]
set core_y1 [expr { [$core yMax] / double($dbu) }]
set macro_width 33.25
set macro_height 46.8
set edge_margin 3.0
set min_gap 10.0

# Stop if the buffers would leave no channel between them
set channel [expr { $core_x1 - $core_x0 - 2 * $edge_margin - 2 * $macro_width }]
if { $channel < $min_gap || $core_y1 - $core_y0 < 2 * $edge_margin + $macro_height } {
  error [format "proxy_plane_macros: a %.1f x %.1f um core leaves %.1f um between the buffers" \
    [expr { $core_x1 - $core_x0 }] [expr { $core_y1 - $core_y0 }] $channel]
}

set tile "u_ram.g_macros.g_row\\\[0\\\].g_column\\\[0\\\].u_tile/g_64x256.u_macro"

# Buffer 0 at the bottom left, mirrored so that its pins face right
place_macro -macro_name "g_buffer\\\[0\\\].$tile" \
  -location [list [expr { $core_x0 + $edge_margin }] [expr { $core_y0 + $edge_margin }]] \
  -orientation MY

# Buffer 1 at the top right, flipped so that its clock corner faces down
place_macro -macro_name "g_buffer\\\[1\\\].$tile" \
  -location [list [expr { $core_x1 - $edge_margin - $macro_width }] \
    [expr { $core_y1 - $edge_margin - $macro_height }]] \
  -orientation MX
