# bk_sch layout

# Start at 40 percent for a smaller die and a shorter clock tree, because the
# tree's latency of 390 to 403 ps at WC left a flop-driven output no time
# against the 471.7 ps by which it is due. The 14,032 port bits need about
# 540 um of edge at the pin spacing below, far less than the die has.
export CORE_UTILIZATION = 40

# Space the pins 64 nm apart as for bk_con, whose extraction found port wires
# crossing in the strip outside the core with pins on every track
export PLACE_PINS_ARGS = -min_distance 0.064

# Buffer the inputs alone. Nearly every output leaves a flop, and on 74c8953 a
# flop that drives its port alone still missed by 28 ps, of which the port
# buffer took 32 ps. The inputs keep their buffers, because hold repair needed
# 123,000 buffers with them and reached its limit in clock tree synthesis.
export BUFFER_PORTS_ARGS = -inputs
