# UNIT MACROS
# The fakeram7 pins all sit on the left edge, so the tall main macros stand
# in one row facing a routing channel each. The short macros (the tag bank's
# spare rows, the ROMs) sit in a row above them, or at the bottom of a unit
# with no tall macro. Sourced by the flow before its macro placer, which
# leaves placed macros where they are.
set channel 12.0
set halo 2.0

# A unit can set a wider channel (ABR_MACRO_CHANNEL, from syn/config.mk)
if {[info exists ::env(ABR_MACRO_CHANNEL)]} {
  set channel $::env(ABR_MACRO_CHANNEL)
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]

set tall {}
set short {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[ord::dbu_to_microns [$master getHeight]] > 100.0} {
    lappend tall [list [$inst getName] $inst]
  } else {
    lappend short [list [$inst getName] $inst]
  }
}

proc place_row {macros x y channel} {
  set top $y
  foreach entry [lsort -dictionary -index 0 $macros] {
    set inst [lindex $entry 1]
    set master [$inst getMaster]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    set x [expr {$x + [ord::dbu_to_microns [$master getWidth]] + $channel}]
    set top [expr {max($top, $y + [ord::dbu_to_microns [$master getHeight]])}]
  }
  return $top
}

set y [expr {$core_y + $halo}]
if {[llength $tall] > 0} {
  set y [expr {[place_row $tall [expr {$core_x + $channel}] $y $channel] + 2 * $halo}]
}
place_row $short [expr {$core_x + $channel}] $y $channel
