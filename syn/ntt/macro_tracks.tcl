# Shift each macro along x so that the nearest M5 track runs 2 nm outside
# its signal pin edge. Where an M5 track crossed the 24 nm pins, the router
# put a via on the pin, and its M4 enclosure came within 0.024 um of the
# macro's own wide M4 supply straps: in gv_ntt_xpose alone 138 of 147 route
# violations lay at the two macros placed that way.

set block [ord::get_db_block]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
set tracks [$grid getGridX]
set origin [lindex $tracks 0]
set step [expr {[lindex $tracks 1] - $origin}]
set clearance 2

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Pin edge of the signal pins, on the side that faces the cells
  set box [$inst getBBox]
  set pin_low ""
  set pin_high ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND} || [llength [[$iterm getMTerm] getMPins]] == 0} {
      continue
    }
    set rect [$iterm getBBox]
    if {$pin_low eq "" || [$rect xMin] < $pin_low} {
      set pin_low [$rect xMin]
    }
    if {$pin_high eq "" || [$rect xMax] > $pin_high} {
      set pin_high [$rect xMax]
    }
  }
  if {$pin_low eq ""} {
    continue
  }

  # The next track lies clearance beyond the outer edge of the pins.
  if {$pin_low - [$box xMin] < [$box xMax] - $pin_high} {
    set wanted [expr {$pin_low - $clearance}]
  } else {
    set wanted [expr {$pin_high + $clearance}]
  }
  set offset [expr {($wanted - $origin) % $step}]
  set shift [expr {$offset > $step / 2 ? $step - $offset : -$offset}]

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts [format "macro_tracks: %s moved %d nm" [$inst getName] $shift]
}
