# Ring macro placement of rsl_fetch

# Flip each macro so that its clock and control pins face the core rather than the die edge
place_macro -macro_name {u_ring_cb/g_slot\[0\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {77.526 179.952} -orientation R180
place_macro -macro_name {u_ring_cb/g_slot\[1\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {3.026 179.952} -orientation R180
place_macro -macro_name {u_ring_cb/g_slot\[2\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {40.276 179.952} -orientation R180
place_macro -macro_name {u_ring_cr/g_slot\[0\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {189.276 3.096} -orientation R0
place_macro -macro_name {u_ring_cr/g_slot\[1\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {114.776 3.096} -orientation MY
place_macro -macro_name {u_ring_cr/g_slot\[2\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {152.026 3.096} -orientation MY
place_macro -macro_name {u_ring_y/g_slot\[0\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {77.526 3.096} -orientation R0
place_macro -macro_name {u_ring_y/g_slot\[1\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {3.026 3.096} -orientation MY
place_macro -macro_name {u_ring_y/g_slot\[2\].u_slot.g_macros.g_row\[0\].g_column\[0\].u_tile/g_256x256.u_macro} -location {40.276 3.096} -orientation MY
