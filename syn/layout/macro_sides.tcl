# Pin sides of macro masters

# Find the vertical edge of the unturned master that holds its signal pins on
# pin_layer, and return a dict of side (left, right or empty when no such pin
# touches a vertical edge), pins (the signal pins on that edge) and pin_y (the
# centre height of the first pin shape on the layer, empty without one). Where
# shapes touch both edges, the last one found decides the side.
proc macro_pin_side {master pin_layer} {
  set width [$master getWidth]
  set side ""
  set pin_y ""
  set left 0
  set right 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set on_left 0
    set on_right 0
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne $pin_layer} {
          continue
        }
        if {[$box xMin] == 0} {
          set side left
          set on_left 1
        } elseif {[$box xMax] == $width} {
          set side right
          set on_right 1
        }
        if {$pin_y eq ""} {
          set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
        }
      }
    }
    incr left $on_left
    incr right $on_right
  }
  set pins [expr {$side eq "left" ? $left : ($side eq "right" ? $right : 0)}]
  return [dict create side $side pins $pins pin_y $pin_y]
}
