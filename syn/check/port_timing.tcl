# Port timing on a stand-in netlist

set lib_dir $::env(IBS_LIB_DIR)
set budget_in_out [expr {2222 - 2 * 0.30 * 2222 - 50}]
set uncertainty 50
set tolerance 5.0
set failures 0

# Read both corners
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  read_liberty -corner $corner $lib_dir/asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz
  read_liberty -corner $corner $lib_dir/asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib
}
read_verilog $::env(IBS_STANDIN)
link_design ibs_port_standin
read_sdc $::env(IBS_SDC)
set_propagated_clock [get_clocks core_clk]

# Return the worst path of one kind
proc worst_path {corner kind args} {
  set path_ends [find_timing_paths -corner $corner -path_delay $kind {*}$args]
  if {[llength $path_ends] != 1} {
    error "no $kind path at $corner for $args"
  }
  return [lindex $path_ends 0]
}

proc first_arrival {path_end} {
  return [get_property [lindex [get_property $path_end points] 0] arrival]
}

proc required {path_end} {
  return [sta::time_sta_ui [$path_end data_required_time]]
}

# Compare a measured figure with its budget
proc judge {corner name measured expected} {
  global failures tolerance
  set verdict PASS
  if {abs($measured - $expected) > $tolerance} {
    set verdict FAIL
    incr failures
  }
  puts [format "%-4s %-2s %-40s %8.1f ps, budget %8.1f ps" $verdict $corner $name $measured $expected]
}

foreach corner {WC BC} {
  puts "== corner $corner"

  # Input hold against the clock at the flip-flop
  set path [worst_path $corner min -from [get_ports din] -to [get_pins capture/D]]
  set insertion [sta::time_sta_ui [$path target_clk_delay]]
  puts [format "clock at the flip-flop %.1f ps" $insertion]
  judge $corner "input minimum delay" [expr {[first_arrival $path] - $insertion}] [expr {0.05 * 2222}]
  puts [format "     input hold slack %.1f ps" [get_property $path slack]]

  # Output hold against the clock at the flip-flop. The hold requirement is the
  # clock plus the uncertainty less the minimum output delay.
  set path [worst_path $corner min -from [get_pins capture/CLK] -to [get_ports dout]]
  judge $corner "output minimum delay" [expr {$insertion + $uncertainty - [required $path]}] [expr {0.02 * 2222}]
  puts [format "     output hold slack %.1f ps" [get_property $path slack]]

  # Input-to-output budget
  set path [worst_path $corner max -from [get_ports pass_in] -to [get_ports pass_out]]
  judge $corner "input-to-output budget" [expr {[required $path] - [first_arrival $path]}] $budget_in_out
  puts [format "     feedthrough setup slack %.1f ps" [get_property $path slack]]
}

if {$failures > 0} {
  puts "FAIL port timing: $failures figures off budget"
  exit 1
}
puts "PASS port timing"
