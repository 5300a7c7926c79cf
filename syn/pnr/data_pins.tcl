# Data pins alone before placement

# Leave the clear pins of the registers untimed until the resets are buffered,
# because an unbuffered reset net would otherwise set the worst slack of the
# floorplan and the placement repairs
puts "pnr: clear pins untimed until clock tree synthesis"
set_false_path -to [all_registers -async_pins]
