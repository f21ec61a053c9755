# move each macro by less than one M5 pitch, so that an M5 track runs along its pin edge
# The register file pins sit at the macro edge between M4 supply rails that begin 48 nm inside it. With
# a track just inside the edge the router put its vias there, and their M4 patches onto the rails.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]
set pitch [expr {[lindex $tracks 1] - [lindex $tracks 0]}]
set first [lindex $tracks 0]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set pin_x 0
  set pins 0
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_x [expr {$pin_x + [[$iterm getBBox] xCenter]}]
      incr pins
    }
  }
  if {$pins == 0} {
    continue
  }

  # pin edge to the nearest track
  if {$pin_x / $pins < ([$box xMin] + [$box xMax]) / 2} {
    set edge [$box xMin]
  } else {
    set edge [$box xMax]
  }
  set shift [expr {($first - $edge) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }

  # a placed macro is locked, and only a free one can move
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "align_macros: [$inst getName] moved by [expr {double($shift) / $units}] um"
}
