# Every register pin from clock tree synthesis on

# Time the clear pins again now that placement has buffered the resets
puts "pnr: clear pins timed again"
unset_path_exceptions -to [all_registers -async_pins]
