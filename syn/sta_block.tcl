# Timing of esm_top with the unit models

# Read the libraries, the unit models and the top netlist
foreach library $env(STA_LIBS) {
  read_liberty $library
}
read_verilog $env(STA_NETLIST)
link_design esm_top
read_sdc $env(STA_SDC)
set out $env(STA_OUT)

# Report the worst slacks and the worst paths
puts "sta: timing esm_top into $out"
report_worst_slack -max > $out/slack.txt
report_worst_slack -min >> $out/slack.txt
report_tns -max >> $out/slack.txt
report_checks -path_delay max -group_path_count 10 -fields {capacitance slew fanout} > $out/paths.txt
report_checks -path_delay min -group_path_count 10 > $out/hold_paths.txt
check_setup -verbose > $out/check_setup.txt

# List the worst path to each endpoint
set channel [open $out/endpoints.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count $env(STA_PATHS) -endpoint_path_count 1] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $channel "$start $end [get_property $path_end slack]"
}
close $channel
puts [exec cat $out/slack.txt]
