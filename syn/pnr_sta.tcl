# SETUP
# Run by the flow's run target after finish. The routed unit is timed with
# the parasitics that the flow extracted, at each corner on its own.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "pnr_sta: no extracted parasitics in $spef"
}
read_spef $spef

set report_file $::env(REPORTS_DIR)/abr_pnr.rpt
set out [open $report_file w]
puts $out "unit $::env(DESIGN_NICKNAME)"

# ROUTING
# A signal net with two or more pins needs wires. Power nets are left out.
set block [ord::get_db_block]
set needed 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr needed
  if {[$net getWire] != "NULL"} {
    incr routed
  }
}
puts $out "nets $needed routed $routed"

# CELLS
# Fill, tap and other cells with no logic are not counted.
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set physical [find_physical_only_masters]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] *
    [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $out [format "cells %d macros %d cell_area %.1f macro_area %.1f core_area %.1f" \
  $cells $macros $cell_area $macro_area $core_area]

# TIMING PER CORNER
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

set paths_file $report_file.paths
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    set ends [lrange [find_timing_paths -path_delay $min_max -scenes $corner \
      -group_path_count 5 -endpoint_path_count 1 -sort_by_slack] 0 4]
    if {[llength $ends] == 0} {
      error "pnr_sta: no timed path for $check at $corner"
    }
    puts $out "corner $corner $check worst [sta::format_time $worst 1] tns [sta::format_time $tns 1]"
    foreach path_end $ends {
      puts $out [format "path %s %s slack %.1f levels %d start %s end %s" $corner $check \
        [get_property $path_end slack] [path_levels $path_end] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
    report_checks -path_delay $min_max -scenes $corner -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 >> $paths_file
  }
}

# MACRO RESET
# The macro reset clears registers that drive macro pins, so its timing runs
# through the registers' clear arcs, which STA leaves out unless told. Where
# a unit has both the port and macros, the paths from the port to the macro
# input pins are timed with those arcs, and finding none fails.
set macro_pins {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "direction == input"] {
      lappend macro_pins $pin
    }
  }
}
if {[llength [get_ports -quiet rst_macro_ni]] > 0 && [llength $macro_pins] > 0} {
  set sta_preset_clear_arcs_enabled 1
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      set ends [find_timing_paths -path_delay $min_max -scenes $corner \
        -from [get_ports rst_macro_ni] -to $macro_pins -group_path_count 1000000 \
        -endpoint_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        close $out
        error "pnr_sta: no timed path from rst_macro_ni to a macro pin at $corner"
      }
      set path_end [lindex $ends 0]
      puts $out [format "macro_reset %s %s endpoints %d slack %.1f end %s" $corner $check \
        [llength $ends] [get_property $path_end slack] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
  set sta_preset_clear_arcs_enabled 0
}

# CLOCK CROSSING
# Where both clocks exist, the paths between them are timed by the bound in
# syn/constraint.sdc. Finding none means they went untimed, which fails.
if {[llength [get_clocks -quiet tck]] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {from to} {tck core_clk core_clk tck} {
      set cross [find_timing_paths -path_delay max -scenes $corner -from [get_clocks $from] \
        -to [get_clocks $to] -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      if {[llength $cross] == 0} {
        close $out
        error "pnr_sta: no timed path from $from to $to at $corner"
      }
      set path_end [lindex $cross 0]
      puts $out [format "crossing %s %s %s endpoints %d slack %.1f start %s end %s" $corner \
        $from $to [llength $cross] [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
close $out
