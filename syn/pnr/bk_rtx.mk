# bk_rtx layout

# Size the die for the 36 macros of 2,048 words and their 6 um halos, which
# the macro placer packs into a block of about 400 by 500 um, and leave the
# cells about 110,000 um2 beside it. The smallest tiling took 160 macros,
# whose 10 um halos set a die of 787 um. A smaller die shortens the clock
# tree, whose latency every output and input has to make up.
export CORE_UTILIZATION = 50

# Leave the ports unbuffered, as for bk_bat, bk_con and bk_ing, because
# synthesis already misses setup on the paths to and from the ports
export DONT_BUFFER_PORTS = 1

# Pad the inputs at their ports behind the clock tree as for bk_con, because
# the stock repair stopped at its buffer limit in both of its hold passes
export POST_CTS_TCL = $(BK_ROOT)/syn/pnr/hold_repair.tcl
