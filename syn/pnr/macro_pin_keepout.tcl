# Keep signal wires of the layer above a macro's pins off the strip behind them

# A register-file macro has its signal pins in one column along a side edge,
# and between that column and the macro's obstruction lies a thin strip of
# free pin layer that the macro's own supply stripes cross. The router drops
# vias from the layer above onto tracks over that strip and then grows the
# pin layer inward to meet its minimum area, into the stripes. We block the
# layer above over the strip, so every via to a pin lands outside the macro.
# This runs after the power grid, which would otherwise cut its stripes at
# the blockage.

set block [ord::get_db_block]
set tech [ord::get_db_tech]

# Signal pin column and pin layer of a master, in its own coordinates
proc master_pins {master} {
  set x0 ""
  set x1 ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$x0 eq "" || [$box xMin] < $x0} { set x0 [$box xMin] }
        if {$x1 eq "" || [$box xMax] > $x1} { set x1 [$box xMax] }
      }
    }
  }
  return [list $x0 $x1 $layer]
}

# Depth of the free strip: from the pin column to the obstruction of the pin
# layer, on the side the pins face
proc strip_depth {master x0 x1 layer} {
  set width [$master getWidth]
  set depth ""
  foreach box [$master getObstructions] {
    if {[$box getTechLayer] ne $layer} {
      continue
    }
    if {$x1 <= $width / 2} {
      set gap [expr {[$box xMin] - $x1}]
    } else {
      set gap [expr {$x0 - [$box xMax]}]
    }
    if {$gap >= 0 && ($depth eq "" || $gap < $depth)} {
      set depth $gap
    }
  }
  return $depth
}

set blocked {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  lassign [master_pins $master] pin_x0 pin_x1 pin_layer
  if {$pin_x0 eq ""} {
    continue
  }
  set depth [strip_depth $master $pin_x0 $pin_x1 $pin_layer]
  if {$depth eq "" || $depth == 0} {
    continue
  }
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]

  # The pins as placed, which side they face now and the strip behind them
  set box [$inst getBBox]
  set x0 ""
  set x1 ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {$x0 eq "" || [$pin xMin] < $x0} { set x0 [$pin xMin] }
    if {$x1 eq "" || [$pin xMax] > $x1} { set x1 [$pin xMax] }
  }
  if {$x0 - [$box xMin] < [$box xMax] - $x1} {
    set strip [list $x1 [expr {$x1 + $depth}]]
  } else {
    set strip [list [expr {$x0 - $depth}] $x0]
  }
  odb::dbObstruction_create $block $upper [lindex $strip 0] [$box yMin] [lindex $strip 1] [$box yMax]
  lappend blocked [list [$inst getName] [$upper getName]]
}
foreach item $blocked {
  puts "macro_pin_keepout: [lindex $item 1] blocked behind the pins of [lindex $item 0]"
}
puts "macro_pin_keepout: [llength $blocked] macros"
