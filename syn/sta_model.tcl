# Timing model of a synthesized unit

# Read the libraries and the unit netlist
foreach library $env(STA_LIBS) {
  read_liberty $library
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

# Report the unit against its port budgets
puts "sta: $env(STA_TOP) against [file tail $env(STA_SDC)]"
report_worst_slack -max
report_worst_slack -min

# Write the model, a cell named after the unit
write_timing_model -library_name $env(STA_TOP)_model -cell_name $env(STA_TOP) $env(STA_OUT)
puts "sta: wrote $env(STA_OUT)"
