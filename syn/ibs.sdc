# Ironbridge-Sort timing constraints

# Core clock, 450 MHz in picoseconds. The flow passes the period to ABC only
# when it is set in a variable of exactly this name.
set clk_period 2222
create_clock -name core_clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# The block that drives an input launches it on its own clock tree, about as
# deep as this one (280 ps at WC after clock tree synthesis of ibs_key_norm).
# Input delays are therefore referred to a virtual clock with that source
# latency, so that the minimum input delay includes it and hold repair does
# not pad every input path. The same figure stands in for the core clock
# tree until the tree is built and propagated.
#
# Outputs stay on core_clk. The tree is shorter at the BC corner, and a fixed
# latency on the capturing side would make hold repair pad every output path.
set clock_insertion 280
create_clock -name port_clk -period $clk_period
set_clock_latency -source $clock_insertion [get_clocks port_clk]
set_clock_latency $clock_insertion [get_clocks core_clk]
set_clock_uncertainty 50 [get_clocks port_clk]

# Port budgets
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.02 * $clk_period}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -clock port_clk -max $input_max $data_inputs
set_input_delay -clock port_clk -min $input_min $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
