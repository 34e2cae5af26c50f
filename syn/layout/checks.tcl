# Layout checks of a routed block

set checks_file [file join $::env(REPORTS_DIR) layout_checks.rpt]
set checks [open $checks_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
puts $checks "design $::env(DESIGN_NAME)"

# Count signal nets of two or more pins that have no wire
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
    if {$open_nets <= 10} {
      puts $checks "open net [$net getName]"
    }
  }
}
puts $checks "signal_nets $signal_nets"
puts $checks "open_nets $open_nets"

# Count cells and macros
set macros {}
set logic_cells {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros $inst
  } elseif {[$master getType] eq "CORE"} {
    lappend logic_cells $inst
  }
}
puts $checks "cells [llength $logic_cells]"
puts $checks "macros [llength $macros]"
set core [$block getCoreArea]
puts $checks [format "core_um %.2f %.2f" \
  [expr {([$core xMax] - [$core xMin]) / double($dbu)}] \
  [expr {([$core yMax] - [$core yMin]) / double($dbu)}]]

# Measure the clearance of macros from logic cells and from each other
set halo_x [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $dbu)}]
set halo_y [expr {round([lindex $::env(MACRO_PLACE_HALO) 1] * $dbu)}]
proc box_gap {a b} {
  set gap_x [expr {max([$a xMin] - [$b xMax], [$b xMin] - [$a xMax])}]
  set gap_y [expr {max([$a yMin] - [$b yMax], [$b yMin] - [$a yMax])}]
  return [list $gap_x $gap_y]
}
proc inside_halo {gaps halo_x halo_y} {
  lassign $gaps gap_x gap_y
  return [expr {$gap_x < $halo_x && $gap_y < $halo_y}]
}
set halo_faults 0
set macro_boxes {}
foreach macro $macros {
  lappend macro_boxes [$macro getBBox]
}

# The halo keeps logic cells out, and the closest pair of macros is reported
set macro_gap ""
set rest $macro_boxes
foreach box_a $macro_boxes {
  set rest [lrange $rest 1 end]
  foreach box_b $rest {
    set gap [tcl::mathfunc::max {*}[box_gap $box_a $box_b]]
    if {$macro_gap eq "" || $gap < $macro_gap} {
      set macro_gap $gap
    }
  }
}
if {[llength $macro_boxes] > 0} {
  foreach cell $logic_cells {
    set cell_box [$cell getBBox]
    foreach box $macro_boxes {
      if {[inside_halo [box_gap $cell_box $box] $halo_x $halo_y]} {
        incr halo_faults
        if {$halo_faults <= 10} {
          puts $checks "halo fault [$cell getName]"
        }
      }
    }
  }
}
if {$macro_gap eq ""} {
  puts $checks "macro_gap_um none"
} else {
  puts $checks [format "macro_gap_um %.2f" [expr {$macro_gap / double($dbu)}]]
}
puts $checks "macro_halo_um $::env(MACRO_PLACE_HALO)"
puts $checks "halo_faults $halo_faults"

# Let the layout tool hand over the port clock, where it keeps one of its own
if {[info exists ::env(PRE_LAYOUT_CHECKS_TCL)]} {
  source $::env(PRE_LAYOUT_CHECKS_TCL)
}

# Measure the rising edge of clk at the register clock pins of one corner, as
# the soonest and the latest arrival
proc tree_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -corner $corner -digits 2
  set text [sta::redirect_string_end]
  set section [string first "rise -> rise" $text]
  if {$section < 0} {
    error "checks: no rising edge in the clock latency report of $corner"
  }
  foreach line [split [string range $text $section end] "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> early late]} {
      return [list $early $late]
    }
  }
  error "checks: no latency line in the clock latency report of $corner"
}

# Read back the source latency of clk_ports that the constraints now hold
proc port_latency {} {
  set sdc_file [file join $::env(REPORTS_DIR) layout_port_clock.sdc]
  write_sdc $sdc_file
  set sdc [open $sdc_file r]
  set latency {}
  foreach line [split [read $sdc] "\n"] {
    if {[regexp {^set_clock_latency -source (?:-(early|late) )?(-?[0-9.]+) \[get_clocks \{clk_ports\}\]} \
      $line -> edge value]} {
      foreach side [expr {$edge eq "" ? {early late} : $edge}] {
        dict set latency $side $value
      }
    }
  }
  close $sdc
  file delete $sdc_file
  return $latency
}

# Time each corner with the port clock at the latency of that corner's own tree.
# The neighbouring units share the tree and the corner, so the soonest arrival
# is the early and the latest the late latency of the port clock.
set port_clock [get_clocks clk_ports]
foreach corner $::env(CORNERS) {
  lassign [tree_latency $corner] early late
  unset_clock_latency -source $port_clock
  set_clock_latency -source -early $early $port_clock
  set_clock_latency -source -late $late $port_clock
  puts $checks "port_clock_$corner $early $late"
  foreach {kind path_delay} {setup max hold min} {
    report_checks -corner $corner -path_delay $path_delay -group_path_count 1 \
      -sort_by_slack -format full_clock_expanded \
      > [file join $::env(REPORTS_DIR) layout_${kind}_${corner}.rpt]
  }

  # Fail where the port clock did not keep the latency through the reports
  set held [port_latency]
  foreach {edge value} [list early $early late $late] {
    if {![dict exists $held $edge] || abs([dict get $held $edge] - $value) > 0.01} {
      close $checks
      error "checks: clk_ports lost its $edge latency of $value ps at $corner"
    }
  }
}

close $checks
