# bk_thr layout

# Leave the ports unbuffered, as for bk_trx, because every output is driven by
# a flop that sees the clock more than 300 ps after the edge
export DONT_BUFFER_PORTS = 1
