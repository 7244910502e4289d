# SETUP
# Run by the flow's run target, which exports the library lists and folders.
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Recovery and removal are left out because the reset tree is not buffered
# until placement, so only data pins of registers and macros and the outputs
# are timed here.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(REPORTS_DIR)/abr_sta.rpt

# UNIT NAMES
# A unit is named by the instance path down to its first u_ instance, with
# generate indices dropped (g_lane.g_slot.u_analyzer). Ports and top-level
# registers belong to abr_top. The memory side, the run control, the
# scheduler with its lanes and the TAP side mostly wire units together, so the
# name goes on to the instance below them (u_memories.g_tag.u_collar).
set wrappers {u_memories u_run_ctrl u_test_lanes u_tap_unit}

proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[get_property $pin is_port]} {
    return "abr_top"
  }
  set unit {}
  foreach part [split [regsub -all {\\} $name {}] {/.}] {
    regsub {\[[0-9]+\]$} $part {} part
    lappend unit $part
    if {[string match u_* $part] && [lsearch -exact $::wrappers $part] < 0} {
      return [join $unit .]
    }
  }
  return "abr_top"
}

proc path_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] == "output"} {
      incr levels
    }
  }
  return [expr {$levels > 0 ? $levels - 1 : 0}]
}

# SETUP AT THE SLOW CORNER
# Synthesis leaves high-fanout nets unbuffered, and placement buffers them.
# The same buffering is done here in memory, without wires, so that the
# paths show logic depth rather than missing buffer trees.
set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement

# Path ends are freed by the next report, so their figures are taken first.
array set worst {}
array set failing {}
array set unit_tns {}
set worst_slack inf
set wns 0.0
set tns 0.0
set ends [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count 1000000 -endpoint_path_count 1]
set endpoints [llength $ends]
set worst_paths {}
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set endpoint [get_property $path_end endpoint]
  set unit [unit_of $endpoint]
  if {[llength $worst_paths] < 5} {
    lappend worst_paths [list $slack [path_levels $path_end] $unit \
      [get_full_name [get_property $path_end startpoint]] [get_full_name $endpoint]]
  }
  if {![info exists worst($unit)]} {
    set worst($unit) [list $slack [path_levels $path_end] \
      [get_full_name [get_property $path_end startpoint]] [get_full_name $endpoint] $endpoint]
    set failing($unit) 0
    set unit_tns($unit) 0.0
  }
  if {$slack < 0} {
    incr failing($unit)
    set unit_tns($unit) [expr {$unit_tns($unit) + $slack}]
    set tns [expr {$tns + $slack}]
  }
  set worst_slack [expr {min($worst_slack, $slack)}]
  set wns [expr {min($wns, $slack)}]
}
unset ends

set out [open $report_file w]
puts $out "corner WC"
puts $out "clock core_clk period [format %.0f [get_property [get_clocks core_clk] period]]"
puts $out "worst [format %.1f $worst_slack]"
puts $out "wns [format %.1f $wns]"
puts $out "tns [format %.1f $tns]"
puts $out "endpoints $endpoints"

# Worst path per unit, by the unit of its endpoint
foreach unit [lsort [array names worst]] {
  lassign $worst($unit) slack levels start end
  puts $out [format "unit %s slack %.1f failing %d tns %.1f levels %d start %s end %s" \
    $unit $slack $failing($unit) $unit_tns($unit) $levels $start $end]
}

# Five worst paths over the whole design, worst first
foreach path $worst_paths {
  lassign $path slack levels unit start end
  puts $out [format "path slack %.1f levels %d unit %s start %s end %s" \
    $slack $levels $unit $start $end]
}

# CLOCK CROSSING
# Where both clocks exist, the paths between them are timed by the bound in
# syn/constraint.sdc. Finding none means they went untimed, which fails.
if {[llength [get_clocks -quiet tck]] > 0} {
  foreach {from to} {tck core_clk core_clk tck} {
    set cross [find_timing_paths -path_delay max -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $cross] == 0} {
      close $out
      error "sta: no timed path from $from to $to"
    }
    set path_end [lindex $cross 0]
    puts $out [format "crossing %s %s endpoints %d slack %.1f start %s end %s" $from $to \
      [llength $cross] [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
close $out

# Full paths for the worst ten endpoints and the worst endpoint of each unit
set paths_file $report_file.paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $paths_file
foreach unit [lsort [array names worst]] {
  report_checks -path_delay max -to [lindex $worst($unit) 4] \
    -fields {fanout} -digits 1 >> $paths_file
}
