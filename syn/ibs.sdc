# Ironbridge-Sort timing constraints

# Core clock, 450 MHz in picoseconds. The flow passes the period to ABC only
# when it is set in a variable of exactly this name.
set clk_period 2222
create_clock -name core_clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.02 * $clk_period}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# Pick the clock pin of one flip-flop, the first by name
proc port_reference_pin {} {
  set pins [dict create]
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match "DFF*" [get_property $cell ref_name]]} {
      dict set pins [get_full_name $pin] $pin
    }
  }
  if {[dict size $pins] == 0} {
    error "ibs.sdc: no flip-flop to refer the port delays to"
  }
  return [dict get $pins [lindex [lsort [dict keys $pins]] 0]]
}

# The block on the other side of a port runs on a clock tree as deep as this
# one at every corner. Port delays are therefore counted from the clock at a
# flip-flop of this block, which follows the corner once the tree is
# propagated, so the minimum delays are the hold margins and an input-to-output
# path keeps the period less both maximum delays and the uncertainty.
set reference [port_reference_pin]
set_input_delay -clock core_clk -reference_pin $reference -max $input_max $data_inputs
set_input_delay -clock core_clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock core_clk -reference_pin $reference -max $output_max [all_outputs]
set_output_delay -clock core_clk -reference_pin $reference -min $output_min [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
