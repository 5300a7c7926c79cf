# Early clock for the registers that drive outputs

source [file join [file dirname [info script]] all_pins.tcl]

# Ask the tree to bring the clock early to each register that launches a path
# to an output port, where that path would miss behind a tree of the usual
# latency and the register's own inputs have the slack to give. The outputs
# are due 472 ps after the ideal edge, and a tree of 350 ps leaves a flop too
# little of that. The tree builds these latencies as skew and removes them,
# so the routed constraints carry none.
set early $::env(BK_OUTPUT_CLOCK_EARLY)
set keep $::env(BK_OUTPUT_SETUP_KEEP)
set need $::env(BK_OUTPUT_TREE_LATENCY)
set outputs [all_outputs]
set count 0
foreach pin [get_fanin -to $outputs -startpoints_only -flat] {
  if {[get_property $pin is_port] || ![get_property $pin is_register_clock]} {
    continue
  }

  # Skip a register whose output paths meet behind the tree anyway
  set paths [find_timing_paths -from $pin -to $outputs -path_delay max -group_path_count 1]
  if {[llength $paths] == 0 || [get_property [lindex $paths 0] slack] >= $need} {
    continue
  }

  # Keep the setup slack of the paths into the register
  set worst ""
  foreach data [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == input"] {
    if {[get_property $data is_register_clock] || [regexp {/(RESETN|SETN)$} [get_full_name $data]]} {
      continue
    }
    set slack [get_property $data slack_max]
    if {[string is double -strict $slack] && ($worst eq "" || $slack < $worst)} {
      set worst $slack
    }
  }
  if {$worst ne "" && $worst < $early + $keep} {
    continue
  }
  set_clock_latency -$early $pin
  incr count
}
puts "pnr: $count registers before outputs get the clock $early ps early"
