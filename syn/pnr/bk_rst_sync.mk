# bk_rst_sync layout

# Give the two flops a die of three power strap pitches in place of one sized
# by utilization, which would be about a micron wide and leave no room for the
# grid. The flow takes one of the two ways alone.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 1.08 1.08 15.12 15.12
