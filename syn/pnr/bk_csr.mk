# bk_csr layout

# Leave perimeter for its 27,348 port bits, because the first run at 40
# percent left spacing faults between port pins at the die's edge
export CORE_UTILIZATION = 25
