# bk_sch layout

# Leave perimeter for its 13,966 port bits, as for bk_con
export CORE_UTILIZATION = 30

# Space the pins 64 nm apart as for bk_con, whose extraction found port wires
# crossing in the strip outside the core with pins on every track
export PLACE_PINS_ARGS = -min_distance 0.064
