# Pre-layout timing by unit

puts "== reading libraries and netlist"
foreach lib $::env(IBS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(IBS_NETLIST)
link_design $::env(IBS_TOP)
read_sdc $::env(IBS_SDC)

# The synchronous reset reaches every control register through one net that
# is only buffered at placement, so its paths are left to the layout flow.
set_false_path -from [get_ports rst_n]

set paths_per_unit $::env(IBS_PATHS)

# Name the unit of a pin by the first level of its instance name
proc unit_of {name} {
  set slash [string last "/" $name]
  if {$slash < 0} {
    return "ports"
  }
  set instance [string trimleft [string range $name 0 [expr {$slash - 1}]] "\\"]
  set dot [string first "." $instance]
  if {$dot < 0} {
    return "top"
  }
  return [string range $instance 0 [expr {$dot - 1}]]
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

puts "== collecting the worst path to every endpoint"
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
puts "endpoints timed: [llength $path_ends]"

set units {}
foreach path_end $path_ends {
  set end_name [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end_name]
  if {![dict exists $units $unit]} {
    dict set units $unit {}
  }
  set kept [dict get $units $unit]
  if {[llength $kept] < $paths_per_unit} {
    dict lappend units $unit $path_end
  }
}

puts "== worst setup paths by unit (endpoint unit, slack in ps)"
puts [format "%-14s %9s %6s  %s" unit slack depth "start -> end"]
foreach unit [lsort [dict keys $units]] {
  foreach path_end [dict get $units $unit] {
    set slack [get_property $path_end slack]
    set start_name [get_full_name [get_property $path_end startpoint]]
    set end_name [get_full_name [get_property $path_end endpoint]]
    puts [format "%-14s %9.1f %6d  %s -> %s" $unit $slack [logic_depth $path_end] \
      $start_name $end_name]
  }
}

puts "== failing endpoints by unit"
set failing {}
foreach path_end $path_ends {
  if {[get_property $path_end slack] >= 0} {
    break
  }
  dict incr failing [unit_of [get_full_name [get_property $path_end endpoint]]]
}
foreach unit [lsort [dict keys $failing]] {
  puts [format "%-14s %6d" $unit [dict get $failing $unit]]
}

puts "== worst path in full"
report_checks -path_delay max -format full -digits 1

puts [format "total negative slack %.1f ps" [total_negative_slack -max]]
puts [format "worst setup slack %.1f ps" [worst_slack -max]]
