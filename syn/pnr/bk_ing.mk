# bk_ing layout

# Give the 69 macros a wider channel and the die more room, because with a
# 6 um halo global routing could not pass the strip between the user table
# macros and the ports at the die's edge
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 30

# Keep the rows 5 um off the macros, half the halo, so that no rows are left in
# the gap between two macros placed a halo apart. With 4 um the power grid
# failed on strips of rows 2 um wide there, which no strap reached.
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 5

# Leave the ports unbuffered, as for bk_bat and bk_con
export DONT_BUFFER_PORTS = 1

# Pad the inputs at their ports behind the clock tree, as for bk_con and
# bk_rtx. The stock repair stopped at its buffer limit in clock tree synthesis,
# and its buffers in the profile select took 420 ps of setup from the path
# between stage 1 and stage 2.
export POST_CTS_TCL = $(BK_ROOT)/syn/pnr/hold_repair.tcl
