# Hierarchical ASAP7 gate netlist of one unit, or of the slice's top level
# with its units as black boxes, for the gate-level tests and the cell counts
# of the layout plan. The whole slice in one run needs more memory than the
# machine can spare, so the gate-level script joins the parts.
# Arguments: lanes, top module, output folder, liberty folder (cell and macro
# libraries unpacked by the gate-level script), then the modules to leave as
# black boxes and the top's parameter overrides (NAME=VALUE). The netlist and
# cell counts are named after the top and its overrides.
set lanes [lindex $argv 0]
set top [lindex $argv 1]
set out [lindex $argv 2]
set lib_dir [lindex $argv 3]
set black_boxes {}
set overrides {}
set name $top
foreach arg [lrange $argv 4 end] {
  if {[string first = $arg] >= 0} {
    lappend overrides $arg
    append name _[string map {= {}} $arg]
  } else {
    lappend black_boxes $arg
  }
}
set clock_ps 2990

set cell_libs [lsort [glob $lib_dir/cells/*.lib]]
set macro_libs [lsort [glob $lib_dir/macros/*.lib]]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Macros as cells, so the RAM wrappers can name them
foreach lib $macro_libs {
  yosys read_liberty -lib $lib
}

set slang_args {}
foreach module $black_boxes {
  lappend slang_args --blackboxed-module $module
}
foreach override $overrides {
  lappend slang_args -G $override
}
yosys read_slang -DFD_LANES=$lanes -DSYNTHESIS -f rtl/fd_slice.f --top $top \
  --unroll-limit=1000000 --keep-hierarchy {*}$slang_args
yosys hierarchy -check -top $top

# Flop copies that split a fanout stay apart, as in make synth
yosys proc
yosys splitcells w:*_replica_q %ci1 w:*_replica_q %d
yosys setattr -set keep 1 w:*_replica_q %ci1 w:*_replica_q %d

# Generic synthesis, hierarchy kept
yosys synth -top $top -run begin:fine
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast

# ASAP7 RVT mapping
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
yosys dfflegalize -cell {$_DFF_P_} 01 -cell {$_DFF_PN0_} 01 -cell {$_DFF_PN1_} 01 -cell {$_DFFSR_PNN_} 01
yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt_clean
yosys abc -D $clock_ps {*}$lib_args {*}$dont_use_args
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys opt_clean -purge

# Cell counts, children counted in their parents
set stat_args $lib_args
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}
yosys tee -q -o $out/$name.stat.json stat -json {*}$stat_args -top $top
yosys write_verilog -noattr -noexpr $out/$name.v
