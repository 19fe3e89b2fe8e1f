set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {kind side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $kind $worst $total]
  }
}

# ROUTED NETS
# A signal net with two or more pins counts as routed when it has wires.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report "nets $nets routed $routed unrouted [expr {$nets - $routed}]"

# AREA
set block [ord::get_db_block]
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "cells %d area %.1f core %.1f utilization %.1f" $cells $area $core_area \
  [expr {100.0 * $area / $core_area}]]
close $report
