# Synthesis of one top module at the slow corner
#
# Words, each name=value: top, out, sdc, lists (file lists), params
# (name=value pairs joined by commas), cells and macros (Liberty files),
# dont_use (cell patterns), keep (modules built once and kept as modules),
# figures (name value pairs of the layout estimate), threads, effort, paths.

array set opt {
  top ""
  out ""
  sdc ""
  lists ""
  params ""
  cells ""
  macros ""
  dont_use ""
  keep ""
  figures ""
  threads 1
  effort medium
  paths 10
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value] || ![info exists opt($key)]} {
    puts stderr "synth: unknown word $word"
    exit 3
  }
  set opt($key) $value
}
foreach key {top out sdc lists cells} {
  if {$opt($key) eq ""} {
    puts stderr "synth: $key is not given"
    exit 3
  }
}

# Read the file lists
set sources {}
set include_dirs {}
foreach list_file $opt(lists) {
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [split [string range $line 8 end] "+"] {
        if {$dir ne ""} {
          lappend include_dirs $dir
        }
      }
    } else {
      lappend sources $line
    }
  }
  close $channel
}

# Read the libraries, standard cells first for their units
set_thread_count $opt(threads)
read_liberty {*}$opt(cells) {*}$opt(macros)
if {$opt(dont_use) ne ""} {
  set_dont_use $opt(dont_use)
}

# Name the sources and the top
set read_words [list -top $opt(top)]
foreach dir $include_dirs {
  lappend read_words -include $dir
}
foreach pair [split $opt(params) ","] {
  if {$pair ne ""} {
    lappend read_words -parameter $pair
  }
}
read_rtl {*}$read_words {*}$sources

# Build each kept module once, so that a large block fits in memory
if {$opt(keep) ne ""} {
  set_keep_hierarchy -ports {*}$opt(keep)
}

# Registers keep their polarity, so that equivalence checks can pair them
set_design_rules -same_polarity
read_sdc $opt(sdc)

# Set the layout estimate, for example to keep buffer trees in the netlist
if {$opt(figures) ne ""} {
  set_layout_estimate -figures $opt(figures)
}

# Build and report
synthesize -effort $opt(effort)
file mkdir $opt(out)
report_results > $opt(out)/results.txt
report_worst_slack -max > $opt(out)/worst_slack.txt
report_checks -path_count $opt(paths) -format end > $opt(out)/endpoints.txt
report_checks -path_count $opt(paths) > $opt(out)/paths.txt
report_estimate -path_count 4 > $opt(out)/estimate.txt
report_cell_usage > $opt(out)/cells.txt
report_memories > $opt(out)/memories.txt
write_netlist $opt(out)/netlist.v
