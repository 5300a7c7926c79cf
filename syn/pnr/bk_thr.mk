# bk_thr layout

# Shrink the die that the 40 bucket RAM macros set, so that the register
# cluster between them lies closer to the pins. Three rows of macros with
# their halos still fit the core.
export CORE_UTILIZATION = 45

# Leave the ports unbuffered, as for bk_trx, because every output is driven by
# a flop that sees the clock more than 300 ps after the edge
export DONT_BUFFER_PORTS = 1
