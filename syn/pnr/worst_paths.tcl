# Worst paths of a routed unit

# Load the final design with its extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_path $::env(REPORTS_DIR)/6_worst_paths.rpt
set channel [open $report_path w]
puts "paths: writing $report_path"

set clear_pins [all_registers -async_pins]
set register_starts [all_registers -clock_pins]
set register_ends [all_registers -data_pins]

# Write the start and end of the worst path of one check
proc worst_line {channel label corner delay args} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1 {*}$args] {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  if {$worst eq ""} {
    puts $channel "$corner $label none"
    return
  }
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  puts $channel [format "%s %s %.1f %s -> %s" $corner $label [get_property $worst slack] $start $end]
}

# List each check at each corner, and between registers alone
foreach corner $::env(CORNERS) {
  worst_line $channel setup $corner max
  worst_line $channel hold $corner min
  worst_line $channel recovery $corner max -to $clear_pins
  worst_line $channel removal $corner min -to $clear_pins
  worst_line $channel register $corner max -from $register_starts -to $register_ends
}
close $channel

# Print the worst setup and hold paths in full at each corner
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -fields {fanout} -digits 1
  report_checks -corner $corner -path_delay min -fields {fanout} -digits 1
}
