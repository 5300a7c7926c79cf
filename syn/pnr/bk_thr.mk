# bk_thr layout

# Bring the clock early to the registers that drive the outputs, because every
# output is driven by a flop whose clock would otherwise come after it is due
export PRE_CTS_TCL = $(BK_ROOT)/syn/pnr/early_clocks.tcl
