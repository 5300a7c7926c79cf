# Worst path from each input bus of a synthesized netlist
#
# Run as: gatesyn tools/inputs.tcl NETLIST TOP SDC OUT_FILE
# Reads a netlist that synth.tcl wrote with the same libraries, wire estimate
# and constraints, and writes one line per input bus: its worst slack, the
# bit it starts at and the endpoint.

lassign $argv netlist top sdc out_file
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

proc progress {text} {
  puts "inputs: $text"
  flush stdout
}

# Same libraries and wire estimate as the synthesis run
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
read_liberty {*}$cell_libs
read_liberty {*}[lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}[lsort [glob $platform/lef/fakeram*.lef $platform/lef/fakeregfile*.lef]]
flow_source $platform/setRC.tcl

progress "reading $netlist"
read_verilog $netlist
link_design -as_written $top
set io_budget 1
read_sdc -read_dir [file dirname $sdc] $sdc

# Leave the asynchronous clears to the layout, as synthesis does
set clears [get_pins -quiet -hierarchical {*/SETN */RESETN}]
if {[llength $clears] > 0} {
  set_false_path -to $clears
}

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
