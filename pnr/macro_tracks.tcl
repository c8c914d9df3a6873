# Macro pins between tracks

# Move each macro sideways, by less than a track, so that its edge pins lie midway between two tracks of the layer
# above them. A via that lands on a track in the middle of a fakeregfile_128x64 pin reaches past the pin's inner
# edge with its M4 cover and comes within spacing of the macro's own M4 power stripes, which start 0.024 um inside.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set moved 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [$master getName] ni $::env(OFF_TRACK_MACROS)} {
    continue
  }
  set box [$inst getBBox]

  # Find the column of pins on a left or right edge
  set center ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin] || [$pin xMax] == [$box xMax]} {
      set center [expr {([$pin xMin] + [$pin xMax]) / 2}]
      set mpin [lindex [[$iterm getMTerm] getMPins] 0]
      set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
      break
    }
  }
  if {$center eq ""} {
    continue
  }

  # Take the tracks of the routing layer above the pins
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  if {$upper eq "NULL" || [$upper getDirection] ne "VERTICAL"} {
    continue
  }
  set tracks [[$block findTrackGrid $upper] getGridX]
  set origin [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $origin}]

  # Shift the pin column to the middle between two tracks
  set phase [expr {($center - $origin) % $pitch}]
  set shift [expr {$pitch / 2 - $phase}]
  if {$shift == 0} {
    continue
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}

puts "macro_tracks: moved $moved macros off the tracks above their pins"
