# Worst path from each input bus of a synthesized netlist
#
# Run as: gatesyn tools/inputs.tcl NETLIST TOP SDC OUT_FILE
# Reads a netlist that synth.tcl wrote with the same libraries, wire estimate
# and constraints, and writes one line per input bus: its worst slack, the
# bit it starts at and the endpoint.

lassign $argv netlist top sdc out_file

proc progress {text} {
  puts "inputs: $text"
  flush stdout
}

source [file join [file dirname [file normalize [info script]]] read_netlist.tcl]

# Group the input bits by bus
set buses [dict create]
foreach port [all_inputs] {
  set name [get_name $port]
  regsub {\[[0-9]+\]$} $name {} bus
  dict lappend buses $bus $port
}
progress "[dict size $buses] input buses"

# Worst endpoint of each bus, the worst first
set scratch $out_file.part
set rows {}
dict for {bus ports} $buses {
  report_checks -from $ports -format end > $scratch
  set channel [open $scratch r]
  set report [read $channel]
  close $channel
  if {[regexp {Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $report -> end slack start]} {
    lappend rows [list $bus $slack $start $end]
  } else {
    lappend rows [list $bus none - -]
  }
}
set timed [lsort -real -index 1 [lsearch -all -inline -not -index 1 $rows none]]
set untimed [lsearch -all -inline -index 1 $rows none]
set channel [open $out_file w]
puts $channel [format "%-24s %10s  %s" bus worst "start -> end"]
foreach row [concat $timed $untimed] {
  lassign $row bus slack start end
  if {$slack ne "none"} {
    set slack [format %.1f $slack]
  }
  puts $channel [format "%-24s %10s  %s -> %s" $bus $slack $start $end]
}
close $channel
file delete $scratch
progress "done: [llength $timed] timed buses in $out_file"
