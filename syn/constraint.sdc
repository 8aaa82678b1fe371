# One clock at 333.3 MHz, constrained at 2.99 ns for the gearbox margin (ASAP7 works in ps)
current_design $::env(DESIGN_NAME)

set clk_period 2990
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 30 [get_clocks clk]

# Port delays
# Unit boundaries are registered, so ports get a fifth of the period either side.
# Both sides of a boundary budget the same 150 ps for hold: a receiver assumes
# that its inputs change no earlier than 150 ps after the edge, and the output
# minimum of -150 ps makes every driver guarantee it.
set data_inputs [all_inputs -no_clocks]
set boundary_hold 150
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $data_inputs
set_input_delay -min $boundary_hold -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min [expr {-$boundary_hold}] -clock clk [all_outputs]

# Port drive and load
# An output sees the receiver's port buffer and the wire between the units,
# taken as four buffer inputs (BUFx2 is 0.5 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset
# rst_n (and the performance monitor's datapath_rst_n) comes from a flop of
# fd_reset_sync in the slice, so it takes the port delays above and its
# release is timed by the recovery and removal checks. The untimed path from
# the chip pin to the synchronizers' clear pins lies in fd_slice, which no
# layout run contains, so no false path is set here.
