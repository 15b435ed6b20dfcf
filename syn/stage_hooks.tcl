# Placement and repair limits

# Give every detailed placement of a stage the displacement of the placement
# step, from a variable of our own because each stage erases the settings of
# the others. Clock tree synthesis and the repairs call detailed_placement with
# its defaults, and between tightly packed macros the nearest free site of a
# new clock buffer or repeater can be farther than 500 sites.
if { [llength [info commands ibs_detailed_placement_plain]] == 0 } {
  rename detailed_placement ibs_detailed_placement_plain
  proc detailed_placement { args } {
    if { [lsearch -exact $args -max_displacement] < 0 } {
      lappend args -max_displacement $::env(IBS_MAX_DISPLACEMENT)
    }
    ibs_detailed_placement_plain {*}$args
  }
}

# Let hold repair insert more buffers than its default share of the design.
# The fake macros load each clock pin with 25 fF, so their clock arrives
# later than that of the registers that write them, and every short path
# from a write register to a macro pin needs hold buffers.
if { [llength [info commands ibs_repair_timing_plain]] == 0 } {
  rename repair_timing ibs_repair_timing_plain
  proc repair_timing { args } {
    if { [lsearch -exact $args -max_buffer_percent] < 0 } {
      lappend args -max_buffer_percent $::env(IBS_MAX_BUFFER_PERCENT)
    }
    ibs_repair_timing_plain {*}$args
  }
}
