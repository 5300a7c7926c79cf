# Sign-off figures of a routed unit

# Write one section a name line opens, so a missing one is seen by the check
proc corner_section {channel name lines} {
  puts $channel "section $name"
  foreach line $lines {
    puts $channel $line
  }
  puts $channel "end $name"
}

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report_path w]
puts "corners: writing $report_path"

# Worst and total negative slack of setup and hold at each corner, and of
# recovery and removal at the clear pins on their own
proc slack_line {corner label delay args} {
  set worst [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1 {*}$args]
  set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1 {*}$args]
  set wns none
  foreach path $worst {
    set slack [get_property $path slack]
    if {$wns eq "none" || $slack < $wns} {
      set wns $slack
    }
  }
  set tns 0.0
  foreach path $failing {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  if {$wns ne "none" && $wns > 0} {
    set tns 0.0
  }
  return [format "%s %s wns %s tns %.2f ends %d" $corner $label $wns $tns [llength $failing]]
}

set slack_lines {}
set clear_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    lappend slack_lines [slack_line $corner $check $delay]
  }
  foreach {check delay} {recovery max removal min} {
    lappend slack_lines [slack_line $corner $check $delay -to $clear_pins]
  }
}

# Worst setup slack between registers alone, which port budgets can hide
set register_starts [all_registers -clock_pins]
set register_ends [all_registers -data_pins]
foreach corner $::env(CORNERS) {
  set worst [find_timing_paths -path_delay max -corner $corner -from $register_starts \
    -to $register_ends -sort_by_slack -group_path_count 1]
  set wns none
  foreach path $worst {
    set slack [get_property $path slack]
    if {$wns eq "none" || $slack < $wns} {
      set wns $slack
    }
  }
  lappend slack_lines "$corner register wns $wns"
}
corner_section $channel slack $slack_lines

# Count the clear pins that a signal drives and no timed path reaches. A worst
# recovery slack alone would pass a false path that hides most of them.
set clear_count 0
set untimed_count 0
set clear_lines {}
foreach pin $clear_pins {
  set tied 0
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
    if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      set tied 1
    }
  }
  if {$tied} {
    continue
  }
  incr clear_count
  if {[llength [find_timing_paths -path_delay max -to $pin]] == 0} {
    incr untimed_count
    if {$untimed_count <= 20} {
      lappend clear_lines "untimed [get_full_name $pin]"
    }
  }
}
lappend clear_lines "clear pins $clear_count untimed $untimed_count"
corner_section $channel clears $clear_lines

# Port count, which the check compares with the netlist and the constraints
set port_lines [list "ports [llength [concat [all_inputs] [all_outputs]]]"]
corner_section $channel ports $port_lines

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
set open_count 0
set open_lines {}
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr open_count
    if {$open_count <= 20} {
      lappend open_lines "open [$net getName]"
    }
  }
}
lappend open_lines "unrouted $open_count"
corner_section $channel routing $open_lines

# Cells, macros and area
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
}
set area_lines [list "cells $cell_count" "macros $macro_count"]
corner_section $channel design $area_lines

close $channel
report_design_area
