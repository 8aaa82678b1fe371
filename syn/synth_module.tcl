# Yosys synthesis of one module for ASAP7 with its fd_ children as black boxes.
# Arguments: lanes, file list, top, output folder, settings file and, to stop
# after listing the children, the word children. The settings file sets
# slang_args (parameter overrides and black boxes), cell_libs, macro_libs and
# dont_use.
set lanes [lindex $argv 0]
set file_list [lindex $argv 1]
set top [lindex $argv 2]
set out [lindex $argv 3]
source [lindex $argv 4]

set clock_ps 2990

# Macros as cells, so the RAM wrappers can name them
foreach lib $macro_libs {
  yosys read_liberty -lib $lib
}

# The carrier output loops run past slang's default unroll limit at 128 lanes
yosys read_slang -DFD_LANES=$lanes -DSYNTHESIS -f $file_list --top $top --unroll-limit=1000000 \
  {*}$slang_args
yosys hierarchy -check -top $top

# Children and their parameters, read by the driver
yosys select $top/t:fd_*
yosys write_rtlil -selected $out/children.il
yosys select -clear
if {[lindex $argv 5] eq "children"} {
  return
}

# Flop copies that split a large fanout are named *_replica_q. Split them to
# single bits and keep them, or opt_merge folds every copy back into one flop.
yosys proc
yosys splitcells w:*_replica_q %ci1 w:*_replica_q %d
yosys setattr -set keep 1 w:*_replica_q %ci1 w:*_replica_q %d

# Generic synthesis
yosys synth -top $top -run begin:fine
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast

# ASAP7 mapping at the slow corner
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
yosys dfflegalize -cell {$_DFF_P_} 01 -cell {$_DFF_PN0_} 01 -cell {$_DFF_PN1_} 01 -cell {$_DFFSR_PNN_} 01
# Flops take the name of the register they hold, for the timing reports
yosys rename -wire -suffix _reg {t:$_DFF*}
yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt_clean
# Fanout is capped in ABC, because unbuffered enables and selects of several
# thousand loads would swamp the pre-layout timing.
set abc_script "+strash;&get -n;&dch -f;&nf {D};&put;buffer -N 16;upsize {D};dnsize {D};stime -p"
yosys abc -D $clock_ps -script $abc_script {*}$lib_args {*}$dont_use_args
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys splitnets -ports
yosys opt_clean -purge

set stat_args $lib_args
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}
yosys tee -q -o $out/stat.txt stat {*}$stat_args -top $top
yosys write_verilog -noattr -noexpr $out/netlist.v

# Child pins and the module ports on one map, with a number per net bit.
# Expose keeps one port for pins on the same signal, so the driver reads the
# child pins from here to load each of them in the timing run.
yosys select $top/t:fd_* $top/x:*
yosys write_json -selected $out/children.json
yosys select -clear

# Child pins become ports, so paths into and out of a child are timed to
# its registered boundary with the same port delays as the module own ports.
yosys expose -evert $top/t:fd_*
yosys splitnets -ports
yosys opt_clean -purge

# Ports that touch no cell only pass a bus between children or ports. They
# hold no logic to time, and a parent such as fd_eq_gradient has 640,000 of
# them, which stalls OpenROAD, so they are dropped from the timing netlist.
yosys select -set used $top/t:* %x1 w:* %i
yosys delete -port $top/x:* @used %d
yosys opt_clean -purge
yosys write_verilog -noattr -noexpr $out/timing.v
