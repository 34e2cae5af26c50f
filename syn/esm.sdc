# Estragon-MIMO timing constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

# Clock at 491.52 MHz
set clock_period 2034
create_clock -name clk -period $clock_period [get_ports clk]

# Ports are timed against a virtual clock of the same period, which stands for
# the clock at the registers of the neighbouring units. Synthesis takes both
# clocks as ideal. The layout gives the virtual clock the latency of the tree,
# because the neighbours see that latency too, and the hold check of a port is
# otherwise short by the whole tree.
create_clock -name clk_ports -period $clock_period

# Port groups
set reset_port [get_ports rst_n]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_port]
set data_outputs [all_outputs]

# Split each cycle that crosses a port evenly between the driving and the
# receiving side. Two units that meet inside esm_top then fit one period
# together, and esm_top gives its neighbours the same budget.
set port_max_delay [expr {$clock_period / 2}]

# The fastest clock-to-output of an ASAP7 register at the fast corner is
# about 34 ps. Inputs may change that early, and outputs must hold as long.
set port_min_delay 30

# Data inputs
set_input_delay -clock clk_ports -max $port_max_delay $data_inputs
set_input_delay -clock clk_ports -min $port_min_delay $data_inputs

# Data outputs
set_output_delay -clock clk_ports -max $port_max_delay $data_outputs
set_output_delay -clock clk_ports -min [expr {-$port_min_delay}] $data_outputs

# The hard reset is asynchronous and is released through the reset
# synchronizer, so its port is not timed against the clock. Inside a unit
# that is synthesized alone the port stands for the synchronizer output,
# whose recovery and removal are timed in esm_top once the reset tree is
# built. The delays are given so that every port has a minimum and a maximum.
set_input_delay -clock clk_ports -max $port_max_delay $reset_port
set_input_delay -clock clk_ports -min $port_min_delay $reset_port
set_false_path -from $reset_port

# Port drive and load, a small buffer on each side
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 $data_outputs
