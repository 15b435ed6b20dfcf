# Pre-layout timing by unit

# Copy the netlist without the parameter lists of black-box instances. Yosys
# writes them, and the OpenSTA Verilog reader stops at them with a syntax error.
proc drop_parameter_lists {source target} {
  set in [open $source r]
  set out [open $target w]
  set dropped 0
  set cell ""
  while {[gets $in line] >= 0} {
    if {$cell ne ""} {
      if {[regexp {^\s*\) (.*)$} $line -> rest]} {
        puts $out "$cell $rest"
        set cell ""
      }
    } elseif {[regexp {^(\s*\S+) #\($} $line -> cell]} {
      incr dropped
    } else {
      puts $out $line
    }
  }
  close $in
  close $out
  return $dropped
}

puts "== reading libraries and netlist"
foreach lib $::env(IBS_LIBS) {
  read_liberty $lib
}
set netlist "[file rootname [file tail $::env(IBS_NETLIST)]]_sta.v"
puts "parameter lists dropped: [drop_parameter_lists $::env(IBS_NETLIST) $netlist]"
read_verilog $netlist
link_design $::env(IBS_TOP)
read_sdc $::env(IBS_SDC)

# Cut the reset paths inside the units. A unit's reset reaches thousands of
# flip-flops on one net that is buffered only at placement, and the layout of
# the unit times it from its rst_n port with the input delay of the SDC. In
# ibs_top the port register and its copies in ibs_reset_fanout stay timed.
if {$::env(IBS_TOP) eq "ibs_top"} {
  set unit_resets [get_pins -quiet */rst_n]
  if {[llength $unit_resets] == 0} {
    error "no unit rst_n pin found, the cut needs the kept hierarchy"
  }
  set reset_names {}
  foreach pin $unit_resets {
    lappend reset_names [get_full_name $pin]
  }
  puts "reset paths cut at [llength $unit_resets] unit pins: [lsort $reset_names]"
  set_false_path -through $unit_resets
} else {
  set_false_path -from [get_ports rst_n]
}

set paths_per_unit $::env(IBS_PATHS)

# Name the unit of a pin by the first level of its instance name. A kept
# module is separated by "/" and a flattened one by ".", so both are split.
# The tree is split one level further, into its cells and leaf units.
proc unit_of {name} {
  set slash [string last "/" $name]
  if {$slash < 0} {
    return "ports"
  }
  set instance [string map {"\\" ""} [string range $name 0 [expr {$slash - 1}]]]
  set parts [split [string map {"/" "."} $instance] "."]
  if {[llength $parts] < 2} {
    return "top"
  }
  set unit [lindex $parts 0]
  if {$unit eq "u_tree" && [llength $parts] > 2} {
    append unit "." [lindex $parts 1]
  }
  return $unit
}

# Count the cells between the launching and the capturing register
proc logic_depth {path_end} {
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {!$first && [$pin is_driver] && ![$pin is_top_level_port]} {
      incr depth
    }
    set first 0
  }
  return $depth
}

# Find the slowest gate of a path. Before placement a gate that drives a net
# into many macro pins is far slower than any logic, because nothing is buffered.
proc slowest_gate {path_end} {
  set slowest 0.0
  set previous ""
  foreach point [get_property $path_end points] {
    set arrival [get_property $point arrival]
    if {$previous ne "" && [[get_property $point pin] is_driver]} {
      set slowest [expr {max($slowest, $arrival - $previous)}]
    }
    set previous $arrival
  }
  return $slowest
}
set load_bound_ps 400.0

# Tell port paths from register-to-register paths
proc is_port_path {path_end} {
  set start_pin [get_property $path_end startpoint]
  set end_pin [get_property $path_end endpoint]
  return [expr {[$start_pin is_top_level_port] || [$end_pin is_top_level_port]}]
}

puts "== collecting the worst path to every endpoint"
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
puts "endpoints timed: [llength $path_ends]"

# Sort the paths by kind and by unit, the unit of an output path being its start
set kept {register {} port {}}
set failing {register {} port {}}
set load_bound {register {} port {}}
set worst {register {} port {}}
foreach path_end $path_ends {
  set kind [expr {[is_port_path $path_end] ? "port" : "register"}]
  set end_pin [get_property $path_end endpoint]
  if {[$end_pin is_top_level_port]} {
    set unit [unit_of [get_full_name [get_property $path_end startpoint]]]
  } else {
    set unit [unit_of [get_full_name $end_pin]]
  }
  set slack [get_property $path_end slack]
  if {![dict exists $worst $kind $unit]} {
    dict set worst $kind $unit $slack
    dict set kept $kind $unit {}
  }
  if {[llength [dict get $kept $kind $unit]] < $paths_per_unit} {
    dict set kept $kind $unit [concat [dict get $kept $kind $unit] [list $path_end]]
  }
  if {$slack < 0} {
    dict set failing $kind $unit [expr {[dict exists $failing $kind $unit] ? \
      [dict get $failing $kind $unit] + 1 : 1}]
    if {[slowest_gate $path_end] > $load_bound_ps} {
      dict set load_bound $kind $unit [expr {[dict exists $load_bound $kind $unit] ? \
        [dict get $load_bound $kind $unit] + 1 : 1}]
    }
  }
}

# Print the worst paths of each kind by unit
foreach {kind title} {register "register to register" port "port paths"} {
  puts "== worst setup paths by unit, $title (slack in ps)"
  puts [format "%-20s %9s %6s %8s  %s" unit slack depth slowest "start -> end"]
  foreach unit [lsort [dict keys [dict get $kept $kind]]] {
    foreach path_end [dict get $kept $kind $unit] {
      set start_name [get_full_name [get_property $path_end startpoint]]
      set end_name [get_full_name [get_property $path_end endpoint]]
      puts [format "%-20s %9.1f %6d %8.1f  %s -> %s" $unit [get_property $path_end slack] \
        [logic_depth $path_end] [slowest_gate $path_end] $start_name $end_name]
    }
  }
}

# Summarize each unit
puts "== worst setup slack and failing endpoints by unit"
puts "(load-bound: failing paths with a gate slower than $load_bound_ps ps)"
puts [format "%-20s %12s %8s %10s %12s %8s" unit "reg slack" failing load-bound "port slack" failing]
set units [lsort -unique [concat [dict keys [dict get $worst register]] \
  [dict keys [dict get $worst port]]]]
foreach unit $units {
  set row [list $unit]
  foreach kind {register port} {
    if {[dict exists $worst $kind $unit]} {
      lappend row [format "%.1f" [dict get $worst $kind $unit]]
    } else {
      lappend row "-"
    }
    lappend row [expr {[dict exists $failing $kind $unit] ? [dict get $failing $kind $unit] : 0}]
    if {$kind eq "register"} {
      lappend row [expr {[dict exists $load_bound $kind $unit] ? [dict get $load_bound $kind $unit] : 0}]
    }
  }
  puts [format "%-20s %12s %8s %10s %12s %8s" {*}$row]
}

# The worst path to an endpoint can start at an input port and hide the register
# paths into the same endpoint, so the worst path from a flip-flop to anything but
# an output port is searched on its own
puts "== worst register-to-register path"
set register_worst ""
set register_paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $register_paths {
  if {![[get_property $path_end endpoint] is_top_level_port]} {
    set register_worst $path_end
    break
  }
}
if {$register_worst eq "" && [llength $register_paths] >= 1000} {
  puts "worst register slack unknown, the 1000 worst paths from flip-flops all end at outputs"
} elseif {$register_worst eq ""} {
  puts "worst register slack none, no path from a flip-flop ends at a register"
} else {
  puts [format "worst register slack %.1f ps, depth %d, slowest %.1f ps, %s -> %s" \
    [get_property $register_worst slack] [logic_depth $register_worst] \
    [slowest_gate $register_worst] [get_full_name [get_property $register_worst startpoint]] \
    [get_full_name [get_property $register_worst endpoint]]]
}

report_checks -path_delay max -format full -digits 1

puts [format "total negative slack %.1f ps" [total_negative_slack -max]]
puts [format "worst setup slack %.1f ps" [worst_slack -max]]
