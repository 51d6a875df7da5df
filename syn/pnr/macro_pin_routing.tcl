# =============================================================================
# macro_pin_routing.tcl : routing room beside the RAM macro pin edges
# =============================================================================

# The RAM macros have their signal pins on M4 along one edge, one on every
# other track. Global routes through the strip beside that edge on the vertical
# layers take the tracks that the pin wires need to leave it, so the strip
# keeps 40 % of its M3 and M5 capacity. The strip is as wide as the macro halo
# of config.mk, which the flow does not pass to this step.

set strip_width      2.0
set strip_layers     {M3 M5}
set strip_adjustment 0.6

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set strips 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set inst_left [$box xMin]
  set inst_right [$box xMax]

  # Pin extent on each side
  set edges {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] <= $inst_left} {
      set side left
    } elseif {[$pin xMax] >= $inst_right} {
      set side right
    } else {
      continue
    }
    if {[dict exists $edges $side]} {
      lassign [dict get $edges $side] low high
      dict set edges $side [list [expr {min($low, [$pin yMin])}] [expr {max($high, [$pin yMax])}]]
    } else {
      dict set edges $side [list [$pin yMin] [$pin yMax]]
    }
  }

  # Strip beside each pin edge, kept inside the die
  dict for {side span} $edges {
    lassign $span low high
    if {$side eq "left"} {
      set x1 [expr {max([$die xMin], $inst_left - $strip_width * $micron)}]
      set x2 $inst_left
    } else {
      set x1 $inst_right
      set x2 [expr {min([$die xMax], $inst_right + $strip_width * $micron)}]
    }
    if {$x2 <= $x1} {
      continue
    }
    set region [list [expr {double($x1) / $micron}] [expr {double($low) / $micron}] \
                     [expr {double($x2) / $micron}] [expr {double($high) / $micron}]]
    foreach layer $strip_layers {
      set_global_routing_region_adjustment $region -layer $layer -adjustment $strip_adjustment
    }
    incr strips
  }
}

puts "macro pin strips $strips"
