# bk_bat layout

# Leave the ports unbuffered, because the first run missed setup on paths from
# the inputs, where a port buffer costs a stage
export DONT_BUFFER_PORTS = 1
