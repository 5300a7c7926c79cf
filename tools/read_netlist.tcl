# Netlist of a synthesis run, read for timing
#
# Sourced by paths.tcl and inputs.tcl once netlist, top and sdc are set. It
# reads the libraries, wire estimate and constraints that synth.tcl uses.

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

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

# Leave the asynchronous clears to the layout, which buffers the resets, as synthesis does
set clears [get_pins -quiet -hierarchical {*/SETN */RESETN}]
if {[llength $clears] > 0} {
  set_false_path -to $clears
}
