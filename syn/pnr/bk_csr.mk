# bk_csr layout

# Leave perimeter for its 27,348 port bits, because the first run at 40
# percent left spacing faults between port pins at the die's edge
export CORE_UTILIZATION = 25

# Leave the ports unbuffered, as for bk_trx, because nearly every setup miss on
# fe3d177 and 74c8953 ends at a flop-driven output
export DONT_BUFFER_PORTS = 1
