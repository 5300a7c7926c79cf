# bk_con layout

# Leave perimeter for its 23,501 port bits
export CORE_UTILIZATION = 30

# Leave the ports unbuffered, because the first run missed setup on paths from
# the inputs, where a port buffer costs a stage
export DONT_BUFFER_PORTS = 1
