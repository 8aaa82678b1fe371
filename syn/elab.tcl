# Elaboration check: read the slice, then fail on any latch, combinational
# loop, undriven or multiply driven net.
set lanes [lindex $argv 0]
set file_list [lindex $argv 1]
set top [expr {[llength $argv] > 2 ? [lindex $argv 2] : "fd_slice"}]

# The RAM wrappers place macros under SYNTHESIS, read here as their models
yosys read_slang -DFD_LANES=$lanes -DSYNTHESIS -f $file_list -f rtl/fd_macros.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -initdrv
