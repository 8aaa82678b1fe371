# Macro placement of the performance monitor's capture RAM
# The four banks of a column share their write data, so they sit together in
# a 2 x 2 cluster, and the six clusters fill the top of the die above the
# standard cells. Each cluster is mirrored so that its four clock pins meet at
# its centre and its signal pins face the channel between its two columns.
# One short leaf net then clocks a cluster. With the macro placer's spread
# the macro tree averaged 285 um of wire to a macro, and the register tree,
# balanced to it, clocked the input flops far too late for their hold budget.
set macro_width 16.72
set macro_height 21.6
set pin_channel 6.0
set clock_gap 2.0
set cluster_gap 3.0
set block_x 2.85
set block_y 61.6

set cluster_width [expr {2 * $macro_width + $pin_channel}]
set cluster_height [expr {2 * $macro_height + $clock_gap}]

foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> bank column]} {
    error "fd_perfmon_macros: unexpected macro $name"
  }

  # Cluster of the column, three across and two high
  set x [expr {$block_x + ($column % 3) * ($cluster_width + $cluster_gap)}]
  set y [expr {$block_y + ($column / 3) * ($cluster_height + $cluster_gap)}]

  # Bank within the cluster, with the clock pin (top left at R0) turned inwards
  switch $bank {
    0 { set orient MY }
    1 {
      set orient R0
      set x [expr {$x + $macro_width + $pin_channel}]
    }
    2 {
      set orient R180
      set y [expr {$y + $macro_height + $clock_gap}]
    }
    3 {
      set orient MX
      set x [expr {$x + $macro_width + $pin_channel}]
      set y [expr {$y + $macro_height + $clock_gap}]
    }
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
}
