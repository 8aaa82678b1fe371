# OpenROAD setup check of one synthesized module at the slow corner.
# Environment: DESIGN_NAME, SYNTH_NETLIST, SYNTH_LEFS, SYNTH_LIBS, SYNTH_OUT,
# SYNTH_BUFFER.
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(DESIGN_NAME)

set clk_period 2990
set out $::env(SYNTH_OUT)

# Same clock and port delays as the layout constraints. A module without a
# clock port is timed from and to a virtual clock of the same period.
set clk_port [get_ports -quiet clk]
if {[llength $clk_port] > 0} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_clock_uncertainty 30 [get_clocks clk]
if {[llength $inputs] > 0} {
  set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $inputs
}
if {[llength $outputs] > 0} {
  set_output_delay -max [expr {$clk_period * 0.2}] -clock clk $outputs
}

# Only data pins are timed here. The reset nets stay unbuffered until
# placement, so rst_n is a false path before it and the layout runs time its
# release.
set rst_port [get_ports -quiet rst_n]
if {[llength $rst_port] > 0} {
  set_false_path -from $rst_port
}

# Clock pins of black-box children, now ports, are not data, and their reset
# pins are left out for the same reason
set child_pins [get_ports -quiet {*.clk *.rst_n}]
if {[llength $child_pins] > 0} {
  set_false_path -to $child_pins
}

# Every child input pin has its own output port here, added by the driver
# behind a buffer on the pin's net and loaded with the capacitance that the
# child's own cells put on that pin. The fanout into many lane modules then
# shows after buffering, at one endpoint per pin.
if {[info exists ::env(SYNTH_PIN_LOADS)] && [file exists $::env(SYNTH_PIN_LOADS)]} {
  set handle [open $::env(SYNTH_PIN_LOADS)]
  array set by_load {}
  foreach line [split [read $handle] "\n"] {
    if {[llength $line] == 4 && [lindex $line 0] eq "port"} {
      lappend by_load([format %.1f [lindex $line 2]]) [lindex $line 1]
    }
  }
  close $handle
  # Names are looked up in one table, because a pattern per name scans
  # every port of a module with 50,000 of them
  set output_ports [dict create]
  foreach port [all_outputs] {
    dict set output_ports [get_full_name $port] $port
  }
  set loaded 0
  foreach load [array names by_load] {
    set ports {}
    foreach name $by_load($load) {
      lappend ports [dict get $output_ports $name]
    }
    set_load -pin_load $load $ports
    incr loaded [llength $ports]
  }
  puts "synth: loads on $loaded child pins"
}

# Load of every input on this module's own cells, followed through the
# buffers and inverters of synthesis, for the parents' timing runs
proc leaf_load {net} {
  set total 0.0
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {[string match synth_pin_buffer* [get_full_name $cell]]} {
      continue
    }
    if {[regexp {^(BUF|INV|HB)} [get_property $cell ref_name]]} {
      foreach output [get_pins -quiet -of_objects $cell] {
        if {[get_property $output direction] eq "output"} {
          set total [expr {$total + [leaf_load [get_nets -of_objects $output]]}]
        }
      }
    } else {
      set total [expr {$total + [get_property [$pin liberty_port] capacitance]}]
    }
  }
  return $total
}
set nets [dict create]
foreach net [get_nets -quiet *] {
  dict set nets [get_full_name $net] $net
}
set cell_loads [open $out/cell_loads.txt w]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "rst_n"} {
    continue
  }
  if {[dict exists $nets $name]} {
    puts $cell_loads "load $name [leaf_load [dict get $nets $name]]"
  } else {
    puts $cell_loads "unfound $name"
  }
}
close $cell_loads

# Synthesis leaves enables and selects of thousands of loads unbuffered.
# Gain-based buffering stands in for the buffer trees of placement, so the
# paths below are logic depth, not fanout. It can take hours on some
# modules, so the driver may time them without it (SYNTH_BUFFER=0).
if {![info exists ::env(SYNTH_BUFFER)] || $::env(SYNTH_BUFFER)} {
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  # The core only has to hold the tallest macro, since nothing is placed.
  # A module of a few cells, such as the FFT's stage chain, would get a core
  # too small for one row at that utilization, so it gets a fixed core.
  set block [ord::get_db_block]
  set cell_area 0.0
  foreach instance [$block getInsts] {
    set master [$instance getMaster]
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
  }
  set cell_area [expr {$cell_area / pow([$block getDbUnitsPerMicron], 2)}]
  if {$cell_area < 50.0} {
    initialize_floorplan -die_area {0 0 60 60} -core_area {2 2 58 58} -site asap7sc7p5t
  } else {
    initialize_floorplan -utilization 2 -site asap7sc7p5t -aspect_ratio 1 -core_space 1
  }
  repair_design -pre_placement -buffer_gain 4
}

# Worst endpoints, one line each, read by the report script
set summary [open $out/paths.txt w]
set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $summary "path [get_property $path slack] $start $end"
}
puts $summary "endpoints [llength $paths]"
close $summary

report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1 > $out/timing.rpt
report_tns -digits 1 >> $out/timing.rpt
