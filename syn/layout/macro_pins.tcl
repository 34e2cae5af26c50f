# Macro pins on the track grid

source [file join [file dirname [info script]] macro_sides.tcl]

# Move each macro sideways, by less than half a track, so that the outer edge
# of its pins on the horizontal layer lies on a track of the vertical layer
# above. The router reaches such a pin with a via at its outer edge. Off that
# phase it may drop the via just inside the pin, and the via and its area patch
# then reach the macro's own supply stripes, which on fakeregfile_128x64 end
# one spacing from the pins.
proc snap_macro_pins {pin_layer_name track_layer_name} {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set pin_layer [$tech findLayer $pin_layer_name]
  set grid [$block findTrackGrid [$tech findLayer $track_layer_name]]
  set tracks [$grid getGridX]
  set origin [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $origin}]
  set core [$block getCoreArea]
  set moved 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
      continue
    }

    # Find the side of the signal pins in the master
    set pin_side [dict get [macro_pin_side $master $pin_layer] side]
    if {$pin_side eq ""} {
      continue
    }

    # Take the pin edge as the instance is turned
    set bbox [$inst getBBox]
    if {([$inst getOrient] in {MY R180}) == ($pin_side eq "left")} {
      set edge [$bbox xMax]
    } else {
      set edge [$bbox xMin]
    }

    # Shift to the nearest track, or the other way where that leaves the core
    set offset [expr {($edge - $origin) % $pitch}]
    set shift [expr {$offset * 2 <= $pitch ? -$offset : $pitch - $offset}]
    if {[$bbox xMin] + $shift < [$core xMin] || [$bbox xMax] + $shift > [$core xMax]} {
      set shift [expr {$shift < 0 ? $shift + $pitch : $shift - $pitch}]
    }
    if {$shift == 0} {
      continue
    }
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[lindex [$inst getLocation] 0] + $shift}] [lindex [$inst getLocation] 1]
    $inst setPlacementStatus $status
    incr moved
  }
  puts "macro pins: $moved macros moved onto the $track_layer_name tracks"
}

snap_macro_pins M4 M5
