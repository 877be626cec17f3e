# =============================================================================
# slec_mem_macros.tcl
# Macro placement of slec_mem at the layout size
# =============================================================================

# Every macro has its pins on its left edge and faces a channel of 11 to 16 um,
# where its staged row registers and decoders are placed, so no pin edge faces
# another macro. Every row origin puts the macro pins on M4 tracks, the
# mirrored top row included, so place_macro has nothing to snap.
set bg_ram   {g_bg_bank\[%d\].u_bg_ram.u_tile.g_macros.g_staged.g_row\[0\].g_col\[%d\].u_macro.g_64x256.u_macro}
set fg_ram   {u_fg_ram.u_tile.g_macros.g_staged.g_row\[0\].g_col\[%d\].u_macro.g_256x256.u_macro}
set park_ram {u_park_ram.u_tile.g_macros.g_staged.g_row\[0\].g_col\[%d\].u_macro.g_256x256.u_macro}
set hist_ram {u_hist_ram.u_tile.g_macros.g_staged.g_row\[%d\].g_col\[0\].u_macro.g_256x256.u_macro}

# -----------------------------------------------------------------------------
# Bottom row, background banks
# -----------------------------------------------------------------------------
place_macro -macro_name [format $bg_ram 0 0]   -location {12.000 7.968}    -orientation R0
place_macro -macro_name [format $bg_ram 0 1]   -location {61.250 7.968}    -orientation R0
place_macro -macro_name [format $bg_ram 1 0]   -location {110.500 7.968}   -orientation R0
place_macro -macro_name [format $bg_ram 1 1]   -location {159.750 7.968}   -orientation R0

# -----------------------------------------------------------------------------
# Middle row, foreground and park
# -----------------------------------------------------------------------------
place_macro -macro_name [format $fg_ram 0]     -location {12.000 64.800}   -orientation R0
place_macro -macro_name [format $fg_ram 1]     -location {61.250 64.800}   -orientation R0
place_macro -macro_name [format $park_ram 0]   -location {110.500 64.800}  -orientation R0
place_macro -macro_name [format $park_ram 1]   -location {159.750 64.800}  -orientation R0

# -----------------------------------------------------------------------------
# Top row, history
# -----------------------------------------------------------------------------
place_macro -macro_name [format $hist_ram 0]   -location {12.000 158.760}  -orientation MX
place_macro -macro_name [format $hist_ram 1]   -location {61.250 158.760}  -orientation MX
place_macro -macro_name [format $hist_ram 2]   -location {110.500 158.760} -orientation MX
