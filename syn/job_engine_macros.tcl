# Job engine macro row

# Place the five beat-buffer macros in one row across the middle of the core,
# pins to the left, 16 um apart. Left to the macro placer they sit in a corner
# between two die edges full of pins, with 4 um channels for their own pins,
# and global routing overflows there.
set gap 16.0

# Collect the macros in column order
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] != 5} {
  error "job_engine_macros.tcl: expected 5 macros, found [llength $macros]"
}

# Centre the row in the core
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr {double([$master getWidth]) / $micron}]
set height [expr {double([$master getHeight]) / $micron}]
set row_width [expr {5 * $width + 4 * $gap}]
set core_x [expr {double([$core xMin] + [$core xMax]) / 2 / $micron}]
set core_y [expr {double([$core yMin] + [$core yMax]) / 2 / $micron}]
set x [expr {$core_x - $row_width / 2}]
set y [expr {$core_y - $height / 2}]

# Place each macro
foreach name $macros {
  puts "job_engine_macros.tcl: [format {%s at %.3f %.3f} $name $x $y]"
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set x [expr {$x + $width + $gap}]
}
