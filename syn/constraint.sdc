# One clock at 333.3 MHz, constrained at 2.99 ns for the gearbox margin (ASAP7 works in ps)
current_design $::env(DESIGN_NAME)

set clk_period 2990
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 30 [get_clocks clk]

# Unit boundaries are registered, so ports get a fifth of the period either side.
# An input comes from a flop of a neighbouring unit on the same clock tree, so
# its earliest change is that tree's latency plus clock to output, taken as
# 150 ps. A minimum of 0 asks for hold buffers on every input path.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $data_inputs
set_input_delay -min 150 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The reset pin is released through the synchronizer two cycles after its edge
set_false_path -from [get_ports rst_n]
