# Tile buffer macro placement of rsl_proxy

# rsl_proxy holds two 64 x 256 macros per plane (33.25 x 46.8 um), eight in all. A fakeram
# macro has every pin on its left edge in R0: 256 read data pins at the bottom, the mask
# and write data above them and the clock and control pins at the top end, 768 of them
# at a 48 nm pitch. The macro placer put the two alpha buffers face to face, and global
# routing overflowed in the channel between their read data pins. Here the macros stand
# in two columns at the left and right core edges, each with its pin edge facing the open
# core: luma and Cb at the left, mirrored so that their pins face right, and Cr and alpha
# at the right, in R0. The four macros of a column are spread evenly over the core height.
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

# Place one column of four macros from the bottom of the core up
proc place_buffer_column { buffers column_x orientation } {
  global core_y0 core_y1 macro_height edge_margin
  set count [llength $buffers]
  set gap [expr { ($core_y1 - $core_y0 - 2 * $edge_margin - $count * $macro_height) / ($count - 1) }]
  set y [expr { $core_y0 + $edge_margin }]
  foreach buffer $buffers {
    lassign $buffer plane index
    set name "$plane/g_buffer\\\[$index\\\].u_ram.g_macros.g_row\\\[0\\\].g_column\\\[0\\\].u_tile/g_64x256.u_macro"
    place_macro -macro_name $name -location [list $column_x $y] -orientation $orientation
    set y [expr { $y + $macro_height + $gap }]
  }
}

place_buffer_column {{u_plane_y 0} {u_plane_y 1} {u_plane_cb 0} {u_plane_cb 1}} \
  [expr { $core_x0 + $edge_margin }] MY
place_buffer_column {{u_plane_cr 0} {u_plane_cr 1} {u_plane_alpha 0} {u_plane_alpha 1}} \
  [expr { $core_x1 - $edge_margin - $macro_width }] R0
