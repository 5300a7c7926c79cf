# bk_sch layout

# Leave perimeter for its 13,966 port bits, as for bk_con
export CORE_UTILIZATION = 30

# Space the pins 64 nm apart as for bk_con, whose extraction found port wires
# crossing in the strip outside the core with pins on every track
export PLACE_PINS_ARGS = -min_distance 0.064

# Buffer the inputs alone. Nearly every output leaves a flop, and on 74c8953 a
# flop that drives its port alone still missed by 28 ps, of which the port
# buffer took 32 ps. The inputs keep their buffers, because hold repair needed
# 123,000 buffers with them and reached its limit in clock tree synthesis.
export BUFFER_PORTS_ARGS = -inputs
