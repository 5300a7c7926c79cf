# bk_con layout

# Leave perimeter for its 23,773 port bits, whose pins at 30 percent left two
# port nets touching in extraction
export CORE_UTILIZATION = 27

# Buffer the ports again. Without port buffers, hold repair reached its buffer
# limit and left 1,876 input paths short of hold by up to 197 ps, while setup
# had 42 ps in hand. A buffer on every port adds a stage to each input path and
# raises that limit, which grows with the cell count.
export DONT_BUFFER_PORTS = 0
