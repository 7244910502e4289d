# CLOCKS
# ASAP7 Liberty times are in picoseconds. The same file constrains the whole
# chip and each layout unit, so every clock and port group is created only
# where its ports exist.
set core_period 2500
set tck_period  20000

proc existing_ports {names} {
  set found {}
  foreach name $names {
    foreach port [get_ports -quiet $name] {
      lappend found $port
    }
  }
  return $found
}

set clock_ports {}
if {[llength [existing_ports clk_i]] > 0} {
  create_clock -name core_clk -period $core_period [get_ports clk_i]
  lappend clock_ports clk_i
}
if {[llength [existing_ports tck_i]] > 0} {
  create_clock -name tck -period $tck_period [get_ports tck_i]
  lappend clock_ports tck_i
}

# CLOCK CROSSING
# The TAP bridge passes only its request and answer levels through
# synchronizers. The request fields go from TCK registers straight into core
# logic, and the answer data and error flags from core registers straight into
# TCK logic, so they must settle before the level is seen on the other side.
# The request level takes at least two core edges, so its data gets one core
# period. The answer level takes at least two TCK edges, so its data gets one
# TCK period. Every path between the clocks, synchronizer inputs included,
# gets that bound without clock latency. The clocks have no phase relation,
# so hold is not checked between them.
if {[llength $clock_ports] == 2} {
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks tck] -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $tck_period -from [get_clocks core_clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks tck]
}

# PORT GROUPS
# TAP pins are timed on TCK. Every other port is timed on the core clock, the
# chip's own ports and the inner ports of a unit alike.
set tap_inputs  [existing_ports {trst_ni tms_i tdi_i}]
set tap_outputs [existing_ports {tdo_o tdo_en_o}]
set core_inputs [delete_from_list [all_inputs] [concat [existing_ports $clock_ports] $tap_inputs]]
set core_outputs [delete_from_list [all_outputs] $tap_outputs]

# CORE PORTS
# A unit's port gets the share of the period that the chip's ports get, so a
# path from an input straight to an output is left 40% of the period.
set core_in_max  [expr {0.30 * $core_period}]
set core_in_min  40
set core_out_max [expr {0.30 * $core_period}]
set core_out_min -40

if {[llength $core_inputs] > 0} {
  set_input_delay -clock core_clk -max $core_in_max $core_inputs
  set_input_delay -clock core_clk -min $core_in_min $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock core_clk -max $core_out_max $core_outputs
  set_output_delay -clock core_clk -min $core_out_min $core_outputs
}

# Resets carry the same delays. Their recovery and removal are checked once
# placement has built the reset tree.

# The self-test strap is static and is read through a synchronizer, so it
# carries no timing.
set strap [existing_ports selftest_strap_i]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}

# TAP PORTS
set tap_in_max  [expr {0.20 * $tck_period}]
set tap_in_min  200
set tap_out_max [expr {0.20 * $tck_period}]
set tap_out_min -200

# The tester or the previous device drives TMS, TDI and TRST on the falling
# edge of TCK.
if {[llength $tap_inputs] > 0} {
  set_input_delay -clock tck -clock_fall -max $tap_in_max $tap_inputs
  set_input_delay -clock tck -clock_fall -min $tap_in_min $tap_inputs
}

# TDO is driven from the falling edge of TCK and sampled by the next device
# on the rising edge, which leaves it half a period.
if {[llength $tap_outputs] > 0} {
  set_output_delay -clock tck -max $tap_out_max $tap_outputs
  set_output_delay -clock tck -min $tap_out_min $tap_outputs
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
