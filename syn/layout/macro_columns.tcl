# Macro columns with pin channels

source [file join [file dirname [info script]] macro_sides.tcl]

# Count the signal nets that two macros share
proc shared_nets {nets_a nets_b} {
  set count 0
  foreach net $nets_b {
    if {[dict exists $nets_a $net]} {
      incr count
    }
  }
  return $count
}

# Order the macros so that each one follows the macro it shares the most
# signal nets with, such as the two depth banks of one slice of a RAM, which
# take the same write data. Ties keep the name order.
proc order_by_shared_nets {macros} {
  set nets {}
  foreach entry $macros {
    set names {}
    foreach iterm [[lindex $entry 1] getITerms] {
      set net [$iterm getNet]
      if {$net eq "NULL" || [$net getSigType] in {POWER GROUND CLOCK}} {
        continue
      }
      dict set names [$net getName] 1
    }
    dict set nets [lindex $entry 0] $names
  }
  set order [list [lindex $macros 0]]
  set rest [lrange $macros 1 end]
  while {[llength $rest] > 0} {
    set last [dict get $nets [lindex $order end 0]]
    set best 0
    set best_count -1
    set index 0
    foreach entry $rest {
      set count [shared_nets $last [dict keys [dict get $nets [lindex $entry 0]]]]
      if {$count > $best_count} {
        set best $index
        set best_count $count
      }
      incr index
    }
    lappend order [lindex $rest $best]
    set rest [lreplace $rest $best $best]
  }
  return $order
}

# Count the vertical routing tracks per micron on the routing layers
proc vertical_tracks_per_um {block tech dbu} {
  set min_level [[$tech findLayer $::env(MIN_ROUTING_LAYER)] getRoutingLevel]
  set max_level [[$tech findLayer $::env(MAX_ROUTING_LAYER)] getRoutingLevel]
  set tracks 0.0
  set names {}
  foreach layer [$tech getLayers] {
    set level [$layer getRoutingLevel]
    if {$level < $min_level || $level > $max_level || [$layer getDirection] ne "VERTICAL"} {
      continue
    }
    set grid [$block findTrackGrid $layer]
    if {$grid eq "NULL"} {
      continue
    }
    set xs [$grid getGridX]
    set pitch [expr {([lindex $xs 1] - [lindex $xs 0]) / double($dbu)}]
    set tracks [expr {$tracks + 1.0 / $pitch}]
    lappend names [$layer getName]
  }
  return [list $tracks $names]
}

# Place the macros in columns, two columns to a channel with their pin edges
# facing each other, and the backs of the pairs against each other. Each
# master takes columns of its own, the largest masters from the left. The
# macro placer packs such macros with their pin edges 2 to 20 um apart and
# no cells between them, and the vias of the pins then crowd the tracks at
# the edge.
#
# The pins of two facing edges share the same M4 tracks, one pin on every
# third track (0.144 um), so every net of both edges turns onto a vertical
# track in the channel and holds it along the pin edge on its way up or
# down the column. A pair with P signal pins an edge needs 2 P vertical
# tracks side by side. M3, M5 and M7 give 64.2 tracks per um, and half of
# them are counted, because the global router keeps a quarter of every layer
# back and the M5 stripes and the cells in the channel take about another
# quarter. The narrowest channel is then 2 P / 32.1 um: 32.6 um for
# fakeram7_256x256 (523 pins) and 13.1 um for fakeregfile_128x64 (210 pins).
# The width left over in the core is shared equally among the channels.
set column_track_share 0.5

proc place_macro_columns {pin_layer_name} {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set dbu [$block getDbUnitsPerMicron]
  set pin_layer [$tech findLayer $pin_layer_name]
  set core [$block getCoreArea]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr {round($halo_x * $dbu)}]
  set halo_y [expr {round($halo_y * $dbu)}]
  set core_width [expr {[$core xMax] - [$core xMin]}]
  set core_height [expr {[$core yMax] - [$core yMin]}]
  lassign [vertical_tracks_per_um $block $tech $dbu] tracks_per_um track_layers

  # Group the macros by master
  set groups {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
      dict lappend groups [$master getName] [list [$inst getName] $inst]
    }
  }
  if {[dict size $groups] == 0} {
    return
  }

  # Size the columns and the smallest channel of each master
  set plans {}
  set pairs_total 0
  set fixed [expr {2 * $halo_x}]
  foreach name [dict keys $groups] {
    set macros [dict get $groups $name]
    set master [[lindex $macros 0 1] getMaster]
    set width [$master getWidth]
    set height [$master getHeight]
    set sides [macro_pin_side $master $pin_layer]
    if {[dict get $sides side] eq ""} {
      error "macro columns: $name has no $pin_layer_name pins on a vertical edge"
    }
    set pins [dict get $sides pins]
    set count [llength $macros]
    set stack_max [expr {$core_height / ($height + 2 * $halo_y)}]
    if {$stack_max < 1} {
      error "macro columns: the core is lower than one $name with its halo"
    }
    set columns [expr {($count + $stack_max - 1) / $stack_max}]
    set pairs [expr {($columns + 1) / 2}]
    set stack [expr {($count + 2 * $pairs - 1) / (2 * $pairs)}]
    set columns [expr {($count + $stack - 1) / $stack}]
    set channel_um [expr {2.0 * $pins / ($::column_track_share * $tracks_per_um)}]
    set channel [expr {max(round(ceil($channel_um * $dbu)), 4 * $halo_x)}]
    incr pairs_total $pairs
    incr fixed [expr {$pairs * (2 * $width + $channel + 2 * $halo_x)}]
    lappend plans [list $name [expr {$width * $height}] $macros $master $sides $stack $columns \
      $pairs $channel]
  }

  # Share the width left over among the channels
  set spare [expr {$core_width - $fixed}]
  if {$spare < 0} {
    error [format "macro columns: the columns need a core %.2f um wide, %.2f um more than it has" \
      [expr {$fixed / double($dbu)}] [expr {-$spare / double($dbu)}]]
  }
  set extra [expr {$spare / $pairs_total}]
  puts [format "macro columns: %.1f vertical tracks per um on %s, %.2f um spare per channel" \
    $tracks_per_um [join $track_layers " "] [expr {$extra / double($dbu)}]]

  # Put the rows of pins on the tracks of the pin layer
  set grid [$block findTrackGrid $pin_layer]
  set tracks [$grid getGridY]
  set track_origin [lindex $tracks 0]
  set track_pitch [expr {[lindex $tracks 1] - $track_origin}]

  # Lay out the masters from the left, largest first
  set back [expr {2 * $halo_x}]
  set x0 [expr {[$core xMin] + $back}]
  foreach plan [lsort -integer -decreasing -index 1 $plans] {
    lassign $plan name area macros master sides stack columns pairs channel
    set width [$master getWidth]
    set height [$master getHeight]
    set pin_y [dict get $sides pin_y]
    set face_right [expr {[dict get $sides side] eq "left" ? "MY" : "R0"}]
    set face_left [expr {[dict get $sides side] eq "left" ? "R0" : "MY"}]
    set minimum $channel
    set channel [expr {$channel + $extra}]
    set gap_y [expr {($core_height - $stack * $height) / ($stack + 1)}]

    # Fill the first column of a pair upwards and the second downwards, so
    # that neighbours in the order sit above each other or face each other
    set macros [order_by_shared_nets [lsort -dictionary -index 0 $macros]]
    set index 0
    foreach entry $macros {
      set inst [lindex $entry 1]
      set column [expr {$index / $stack}]
      set row [expr {$index % $stack}]
      set pair [expr {$column / 2}]
      set side [expr {$column % 2}]
      if {$side == 1} {
        set row [expr {$stack - 1 - $row}]
      }
      set x [expr {$x0 + $pair * (2 * $width + $channel + $back) + $side * ($width + $channel)}]
      set y [expr {[$core yMin] + ($row + 1) * $gap_y + $row * $height}]
      set y [expr {$y - (($y + $pin_y - $track_origin) % $track_pitch)}]
      $inst setOrient [expr {$side == 0 ? $face_right : $face_left}]
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      incr index
    }
    set x0 [expr {$x0 + $pairs * (2 * $width + $channel + $back)}]
    puts [format "macro columns: %d %s in %d columns of %d, channels %.2f um (at least %.2f um for %d pins an edge)" \
      [llength $macros] $name $columns $stack [expr {$channel / double($dbu)}] \
      [expr {$minimum / double($dbu)}] [dict get $sides pins]]
  }
}

place_macro_columns M4
