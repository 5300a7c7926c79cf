# bk_ing layout

# Keep the rows 4 um off the macros, because the first run left shorts and
# spacing faults at the M4 pins of its user table macros
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4

# Leave the ports unbuffered, as for bk_bat and bk_con
export DONT_BUFFER_PORTS = 1
