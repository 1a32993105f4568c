# PIN TRACKS
# The register files have 24 nm M4 pins 24 nm in front of their own rails.
# Where an M5 track crosses a pin near its outer end, the router grows the via
# landing into the rails to meet the M4 minimum area, which shorts. Each macro
# is therefore moved by at most half a track so that its pins lie midway between
# two M5 tracks and on an M4 track, and the M5 track just inside the pin edge is
# blocked over the macro.
set block [ord::get_db_block]

proc pac_track_residue {position pattern} {
  lassign $pattern origin count step
  return [expr {($position - $origin) % $step}]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue

  # First signal pin
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} continue
    set mpin [lindex [[$iterm getMTerm] getMPins] 0]
    set pin_layer [[lindex [$mpin getGeometry] 0] getTechLayer]
    set pin_box [$iterm getBBox]
    break
  }
  if {$pin_box eq "" || [$pin_layer getDirection] ne "HORIZONTAL"} continue
  set upper_layer [[$pin_layer getUpperLayer] getUpperLayer]
  set x_pattern [[$block findTrackGrid $upper_layer] getGridPatternX 0]
  set y_pattern [[$block findTrackGrid $pin_layer] getGridPatternY 0]
  set x_step [lindex $x_pattern 2]
  set y_step [lindex $y_pattern 2]

  # Shift to the nearest position
  set x_center [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set y_center [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set dx [expr {$x_step / 2 - [pac_track_residue $x_center $x_pattern]}]
  set dy [expr {-[pac_track_residue $y_center $y_pattern]}]
  if {$dy < -$y_step / 2} {
    incr dy $y_step
  }

  # Move, keeping the lock of the macro placer
  if {$dx != 0 || $dy != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    puts "macro pin tracks: [$inst getName] moved by $dx $dy"
  }

  # Block the upper track inside the pin edge
  set macro_box [$inst getBBox]
  if {[$pin_box xMin] + $dx == [$macro_box xMin]} {
    set inner_edge [expr {[$pin_box xMax] + $dx}]
    set x_low $inner_edge
    set x_high [expr {$inner_edge + $x_step / 2}]
  } else {
    set inner_edge [expr {[$pin_box xMin] + $dx}]
    set x_low [expr {$inner_edge - $x_step / 2}]
    set x_high $inner_edge
  }
  odb::dbObstruction_create $block $upper_layer $x_low [$macro_box yMin] $x_high [$macro_box yMax]
}
