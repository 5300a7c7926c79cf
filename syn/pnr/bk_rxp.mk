# bk_rxp layout

# Leave room for the 6 um halos of its 35 register files, which take about
# two thirds of a die at 40 percent
export CORE_UTILIZATION = 30

# Leave the ports unbuffered, as for bk_trx, because every output is driven by
# a flop whose clock comes more than 300 ps after the edge
export DONT_BUFFER_PORTS = 1
