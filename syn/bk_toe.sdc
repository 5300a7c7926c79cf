# Balchik-TOE timing constraints, ASAP7 (ps)
#
# The same file times the top and each unit alone. Ports that a unit lacks
# are skipped. A port of the top (the streams, the register port, the
# interrupt and the 25GMII) gives the logic outside 60 percent of the period
# each way. Between two units the period is split three ways: the driving
# unit's output is at its port by 30 percent of the period, the wire between
# the units takes 10 percent, and the receiving unit's input arrives at
# 40 percent. Every port changes no earlier than 50 ps after the edge, so
# outputs are held that long and inputs may count on it.

set core_period 1739
set mac_period 2560
set port_share 0.6
set unit_output_share 0.3
set unit_wire_share 0.1
set unit_input_share [expr {$unit_output_share + $unit_wire_share}]
set port_hold 50

# A run that times the logic between registers alone sets io_budget to 0
if {![info exists io_budget]} {
  set io_budget 1
}

set has_mac [expr {[llength [get_ports -quiet mac_clk]] > 0}]

# Only the top carries both the register port and the 25GMII, and only the
# top holds the reset synchronizers
set is_top [expr {[llength [get_ports -quiet s_axil_*]] > 0 && [llength [get_ports -quiet xgmii_*]] > 0}]

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
if {$has_mac} {
  create_clock -name mac_clk -period $mac_period [get_ports mac_clk]
}

# Leave room for skew and jitter until the clock tree is built
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Clock crossings
# The domains meet only in the Gray-coded FIFOs and synchronizers. Each
# crossing is held to the core period, without clock latency, so that a Gray
# pointer settles before the next edge of either clock. Hold is not checked
# across them because the phase between the clocks is free.
if {$has_mac} {
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks mac_clk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks mac_clk] -to [get_clocks clk] $core_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks mac_clk]
  set_false_path -hold -from [get_clocks mac_clk] -to [get_clocks clk]
}

# Sort the ports by domain
set core_inputs {}
set unit_inputs {}
set mac_inputs {}
set core_outputs {}
set unit_outputs {}
set mac_outputs {}
set reset_inputs {}
set top_port_names {^(s_ord_|m_rsp_|s_axil_|irq$)}
foreach port [all_inputs] {
  set name [get_name $port]
  if {[regexp {^(clk|mac_clk)$} $name]} {
    continue
  } elseif {[regexp {^(rst_n|mac_rst_n)$} $name]} {
    lappend reset_inputs $port
  } elseif {[string match xgmii_* $name]} {
    lappend mac_inputs $port
  } elseif {[regexp $top_port_names $name]} {
    lappend core_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  set name [get_name $port]
  if {[string match xgmii_* $name]} {
    lappend mac_outputs $port
  } elseif {[regexp $top_port_names $name]} {
    lappend core_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# Core ports of the top: the logic outside gets 60 percent of the period each way
if {!$io_budget} {
  set core_inputs {}
  set unit_inputs {}
  set core_outputs {}
  set unit_outputs {}
  set mac_inputs {}
  set mac_outputs {}
}
if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$port_share * $core_period}] $core_inputs
  set_input_delay -clock clk -min $port_hold $core_inputs
}

if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk -max [expr {$port_share * $core_period}] $core_outputs
  set_output_delay -clock clk -min [expr {-$port_hold}] $core_outputs
}

# Ports between units: outputs by 30 percent, inputs at 40 percent
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$unit_input_share * $core_period}] $unit_inputs
  set_input_delay -clock clk -min $port_hold $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk -max [expr {(1.0 - $unit_output_share) * $core_period}] $unit_outputs
  set_output_delay -clock clk -min [expr {-$port_hold}] $unit_outputs
}

# 25GMII ports toward the PCS, registered on both sides
if {$has_mac && [llength $mac_inputs] > 0} {
  set_input_delay -clock mac_clk -max [expr {0.5 * $mac_period}] $mac_inputs
  set_input_delay -clock mac_clk -min $port_hold $mac_inputs
}
if {$has_mac && [llength $mac_outputs] > 0} {
  set_output_delay -clock mac_clk -max [expr {0.5 * $mac_period}] $mac_outputs
  set_output_delay -clock mac_clk -min [expr {-$port_hold}] $mac_outputs
}

# Port drive and load
set data_inputs [concat $core_inputs $unit_inputs $mac_inputs $reset_inputs]
if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
}
set_load 2 [all_outputs]

# Limit fan-out, so that the address nets of tiled macros get their buffer
# trees in synthesis and are timed as layout will build them
set_max_fanout 20 [current_design]

# Resets
# At the top each reset is asynchronous and released through a synchronizer
# in its domain. A unit alone gets the synchronized release of its domain's
# reset, which arrives like a unit input and is timed to every clear pin
# (recovery and removal). The other domain's reset reaches a unit only
# through a synchronizer, so it is not timed against that domain's clock.
if {$is_top || !$io_budget} {
  if {[llength $reset_inputs] > 0} {
    set_false_path -from $reset_inputs
  }
} else {
  foreach port $reset_inputs {
    set domain clk
    set other mac_clk
    set period $core_period
    if {[get_name $port] eq "mac_rst_n"} {
      set domain mac_clk
      set other clk
      set period $mac_period
    }
    set_input_delay -clock $domain -max [expr {$unit_input_share * $period}] $port
    set_input_delay -clock $domain -min $port_hold $port
    if {[llength [get_clocks -quiet $other]] > 0} {
      set_false_path -from $port -to [get_clocks $other]
    }
  }
}
