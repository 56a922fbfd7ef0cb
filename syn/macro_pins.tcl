# A via dropped onto a macro pin has an enclosure that reaches within
# spacing of the macro's power rails 24 nm inside the pin, so each signal
# pin gets a routing blockage of its own size on the layer above, and the
# router reaches it along the pin layer from outside the macro.
set block [ord::get_db_block]
set tech [$block getTech]
set blockages 0

proc pin_box_in_die {inst box} {
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set x1 [$box xMin]
  set y1 [$box yMin]
  set x2 [$box xMax]
  set y2 [$box yMax]
  switch [$inst getOrient] {
    R0 {}
    MX {
      lassign [list [expr {$height - $y2}] [expr {$height - $y1}]] y1 y2
    }
    MY {
      lassign [list [expr {$width - $x2}] [expr {$width - $x1}]] x1 x2
    }
    R180 {
      lassign [list [expr {$width - $x2}] [expr {$width - $x1}]] x1 x2
      lassign [list [expr {$height - $y2}] [expr {$height - $y1}]] y1 y2
    }
    default {
      error "macro_pins: [$inst getName] has orientation [$inst getOrient]"
    }
  }
  set bbox [$inst getBBox]
  set x0 [$bbox xMin]
  set y0 [$bbox yMin]
  return [list [expr {$x0 + $x1}] [expr {$y0 + $y1}] [expr {$x0 + $x2}] [expr {$y0 + $y2}]]
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
        if {$above eq "NULL"} {
          error "macro_pins: no routing layer above [$layer getName]"
        }
        lassign [pin_box_in_die $inst $box] x1 y1 x2 y2
        odb::dbObstruction_create $block $above $x1 $y1 $x2 $y2
        incr blockages
      }
    }
  }
}
puts "macro_pins: $blockages pin blockages"
