# Failing paths of a synthesized netlist, grouped by unit
#
# Run as: gatesyn tools/paths.tcl NETLIST TOP SDC OUT_DIR [COUNT]
# Reads a netlist that synth.tcl wrote and times it with the same libraries,
# wire estimate and constraints.

lassign $argv netlist top sdc out_dir count
if {$count eq ""} {
  set count 20000
}

proc progress {text} {
  puts "paths: $text"
  flush stdout
}

# Unit of a pin: the first instance below the top, or port for a port
proc unit_of {pin} {
  if {[string first / $pin] < 0} {
    return port
  }
  set first [lindex [split $pin .] 0]
  if {[string first / $first] >= 0} {
    return top
  }
  return $first
}

file mkdir $out_dir

source [file join [file dirname [file normalize [info script]]] read_netlist.tcl]
progress "[llength $clears] asynchronous clear pins left untimed"

# Every failing endpoint of each clock, one line each
set groups [dict create]
foreach clock [all_clocks] {
  set name [get_name $clock]
  progress "failing endpoints of $name"
  set path $out_dir/ends_$name.txt
  report_checks -to [get_clocks $name] -path_count $count -slack_max 0 -format end > $path
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
      continue
    }
    set start_unit [unit_of $start]
    set end_unit [unit_of $end]
    if {$start_unit eq "port"} {
      set kind in
    } elseif {$end_unit eq "port"} {
      set kind out
    } else {
      set kind reg
    }
    set key [list $name $kind $start_unit $end_unit]
    if {![dict exists $groups $key]} {
      dict set groups $key [list 0 $slack $start $end]
    }
    lassign [dict get $groups $key] ends worst worst_start worst_end
    if {$slack < $worst} {
      set worst $slack
      set worst_start $start
      set worst_end $end
    }
    dict set groups $key [list [expr {$ends + 1}] $worst $worst_start $worst_end]
  }
  close $channel
}

# One line per clock, kind, start unit and end unit, the worst first
set rows {}
dict for {key value} $groups {
  lappend rows [concat $key $value]
}
set rows [lsort -real -index 5 $rows]
set summary [open $out_dir/groups.txt w]
puts $summary [format "%-8s %-4s %-8s %-8s %7s %10s  %s" clock kind start end ends worst "worst start -> end"]
foreach row $rows {
  lassign $row name kind start_unit end_unit ends worst start end
  puts $summary [format "%-8s %-4s %-8s %-8s %7d %10.1f  %s -> %s" $name $kind $start_unit $end_unit $ends $worst \
    $start $end]
}
close $summary

# The worst path of each group in full
progress "worst path of each of [llength $rows] groups"
set full $out_dir/group_paths.txt
close [open $full w]
foreach row $rows {
  lassign $row name kind start_unit end_unit ends worst start end
  set channel [open $full a]
  puts $channel "==== $name $kind $start_unit -> $end_unit: $ends failing endpoints, worst $worst"
  close $channel
  if {$kind eq "in"} {
    set from [get_ports -quiet [list $start]]
  } else {
    set from [get_pins -quiet [list $start]]
  }
  if {$kind eq "out"} {
    set to [get_ports -quiet [list $end]]
  } else {
    set to [get_pins -quiet [list $end]]
  }
  if {[llength $from] == 0 || [llength $to] == 0} {
    set channel [open $full a]
    puts $channel "not found: $start -> $end"
    close $channel
    continue
  }
  report_checks -from $from -to $to -format full >> $full
}
progress "done: [llength $rows] groups in $out_dir/groups.txt"
