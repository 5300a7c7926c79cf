# bk_ing layout

# Give the 69 macros a wider channel and the die more room, because with a
# 6 um halo global routing could not pass the strip between the user table
# macros and the ports at the die's edge
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 30

# Keep the rows 4 um off the macros
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4

# Leave the ports unbuffered, as for bk_bat and bk_con
export DONT_BUFFER_PORTS = 1
