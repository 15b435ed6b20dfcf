# Elaboration checks on the whole design
yosys hierarchy -check -top ibs_top
yosys proc

# Fail on a net driven by two kept modules, as synthesis does
yosys check -assert
yosys flatten
yosys opt_clean

# Fail on latches, loops, undriven or multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
