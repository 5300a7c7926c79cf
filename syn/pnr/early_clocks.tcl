# Early clock for the registers that drive outputs

source [file join [file dirname [info script]] all_pins.tcl]

# Ask the tree to bring the clock early to each register that launches a path
# to an output port, where that path would miss behind a tree of the usual
# latency and the register's own inputs have the slack to give. The outputs
# are due 472 ps after the ideal edge, and a tree of 350 ps leaves a flop too
# little of that. The tree builds these latencies as skew and removes them,
# so the routed constraints carry none.
# Leave a small core alone. Its tree is short (about 100 ps in bk_tx), so the
# builder made the skew by delaying every other register instead.
set core [[ord::get_db_block] getCoreArea]
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
set edge [expr {min([$core dx], [$core dy]) / double($micron)}]
if {$edge < $::env(BK_OUTPUT_CLOCK_MIN_CORE)} {
  puts [format "pnr: core of %.1f um, no early clocks" $edge]
  return
}

set early $::env(BK_OUTPUT_CLOCK_EARLY)
set keep $::env(BK_OUTPUT_SETUP_KEEP)
set need $::env(BK_OUTPUT_TREE_LATENCY)
set outputs [all_outputs]

# Take the registers that start the worst paths to each output, where these
# have less slack than the tree will take, from one search over all outputs
set starts {}
foreach path [find_timing_paths -to $outputs -path_delay max -slack_max $need \
                -group_path_count 1000000 -endpoint_path_count 4] {
  set start [get_property $path startpoint]
  if {[get_property $start is_port]} {
    continue
  }
  foreach pin [get_pins -of_objects [get_cells -of_objects $start]] {
    if {[get_property $pin is_register_clock]} {
      dict set starts [get_full_name $pin] $pin
    }
  }
}

set count 0
dict for {name pin} $starts {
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
