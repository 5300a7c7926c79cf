# bk_con layout

# Leave perimeter for its 23,501 port bits
export CORE_UTILIZATION = 30

# Buffer the ports again. Without port buffers, hold repair reached its buffer
# limit and left 1,876 input paths short of hold by up to 197 ps, while setup
# had 42 ps in hand. A buffer on every port adds a stage to each input path and
# raises that limit, which grows with the cell count.
export DONT_BUFFER_PORTS = 0
