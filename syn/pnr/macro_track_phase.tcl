# =============================================================================
# macro_track_phase.tcl : RAM macro pin edges set against the M3 tracks
# =============================================================================

# The RAM macro pins are 24 nm deep on M4 at one edge. Where an M3 track runs
# through that depth, the router drew the pin wires into the macro obstruction
# and beside the ends of its M4 supply pins (run 7: 364 violations at two L2 tag
# macros). Every macro is therefore moved by less than half a track, so that the
# nearest M3 track lies 5 nm outside its pin edge and the next one behind the pins.

set track_layer M3
set track_outside 0.005

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $track_layer]]
set track_xs [$grid getGridX]
set track_origin [lindex $track_xs 0]
set track_pitch [expr {[lindex $track_xs 1] - $track_origin}]
set outside [expr {round($track_outside * $micron)}]
set core [$block getCoreArea]
set moved 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]

  # Pin edge of the macro
  set edge ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] <= $left} {
      set edge $left
      set out -1
      break
    }
    if {[$pin xMax] >= $right} {
      set edge $right
      set out 1
      break
    }
  }
  if {$edge eq ""} {
    continue
  }

  # Nearest shift that puts a track at the outside distance
  set target [expr {$edge + $out * $outside}]
  set offset [expr {($target - $track_origin) % $track_pitch}]
  set shift_down [expr {-$offset}]
  set shift_up [expr {$track_pitch - $offset}]
  set shift [expr {abs($shift_down) <= $shift_up ? $shift_down : $shift_up}]
  if {$left + $shift < [$core xMin]} {
    set shift $shift_up
  } elseif {$right + $shift > [$core xMax]} {
    set shift $shift_down
  }
  if {$shift == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}

puts "macros moved to the $track_layer tracks: $moved"
