# Synthesis of one block on the ASAP7 slow corner
#
# Run as: gatesyn tools/synth.tcl TOP SDC OUT_DIR [ports|core]
# BK_ROOT names the repository and FLOW_HOME the flow with its platforms.
# The mode core leaves the ports untimed, so that a port budget that can't
# be met does not loosen the aim for the logic between registers.

lassign $argv top sdc out_dir mode
if {$mode eq ""} {
  set mode ports
}
set root $env(BK_ROOT)
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set threads 2
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}

proc progress {text} {
  puts "synth: $text"
  flush stdout
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Worst slack of one report_checks -format end, or "none" without a timed path
proc worst_of {path} {
  if {[regexp {slack (-?[0-9.]+)} [read_text $path] -> slack]} {
    return [format %.1f $slack]
  }
  return none
}

file mkdir $out_dir
progress "$top with [file tail $sdc], $mode timed, into $out_dir"

# Cells of the slow corner first, since the first library sets the units
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}[lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]

# Technology and macro views for the wire estimate
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}[lsort [glob $platform/lef/fakeram*.lef $platform/lef/fakeregfile*.lef]]
flow_source $platform/setRC.tcl

# Each module comes from its own file under rtl
read_rtl -top $top -include $root/rtl/include -library_dir $root/rtl $root/rtl/$top.v
set_thread_count $threads

# Build the buffer trees here, so that report_checks times them as layout will
set_layout_estimate -figures {hand_over 0 pin_trees 4}
set_design_rules -same_polarity
set_reset_inputs {rst_n mac_rst_n}
set io_budget [expr {$mode eq "ports"}]
read_sdc -read_dir [file dirname $sdc] $sdc

progress "synthesizing $top"
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Reports
progress "reporting $top"
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 10 -format end > $out_dir/worst10.txt

# Worst setup slack of each clock: all paths, inside the block, and at ports
set macros [get_cells -quiet -filter {is_memory == true} *]
set clocks {}
foreach clock [all_clocks] {
  set name [get_name $clock]
  set ends [concat [all_registers -clock $name] $macros]
  report_checks -to [get_clocks $name] -format end > $out_dir/slack_$name.txt
  report_checks -from $ends -to $ends -format end > $out_dir/slack_${name}_reg.txt
  report_checks -from [all_inputs] -to [get_clocks $name] -format end > $out_dir/slack_${name}_in.txt
  report_checks -from [get_clocks $name] -to [all_outputs] -format end > $out_dir/slack_${name}_out.txt
  lappend clocks $name
}

# Paths from an input straight to an output, which registered boundaries forbid
report_checks -from [all_inputs] -to [all_outputs] -format end > $out_dir/slack_through.txt

# One summary line, read by the make include
set results [read_text $out_dir/results.txt]
regexp {cells ([0-9]+)} $results -> cell_count
regexp {registers ([0-9]+)} $results -> register_count
regexp {area ([0-9.]+)} $results -> area
set macro_count [llength $macros]
set summary [open $out_dir/summary.txt w]
puts -nonewline $summary [format "%-8s %8d %8d %6d %12.1f" $top $cell_count $register_count $macro_count $area]
foreach name {clk mac_clk} {
  if {[lsearch -exact $clocks $name] >= 0} {
    foreach kind {"" _reg _in _out} {
      puts -nonewline $summary [format " %9s" [worst_of $out_dir/slack_$name$kind.txt]]
    }
  } else {
    puts -nonewline $summary [format " %9s %9s %9s %9s" - - - -]
  }
}
puts $summary [format " %9s" [worst_of $out_dir/slack_through.txt]]
close $summary
progress "$top done: [string trim [read_text $out_dir/summary.txt]]"
