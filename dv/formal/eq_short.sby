# k-induction of the equalizer's short gradient queue at LANES = 8

[options]
mode prove
depth 24
multiclock off

[engines]
smtbmc bitwuzla

[script]
# The lanes, taps, guard and centroid are read as black boxes and cut, because
# no queue flag or tag depends on them. The DD delay line is cut as well, so
# its DD bit is free and a long gradient may be formed on any error. The
# window delay is read as its array and mapped to flops, so that only its tag
# bits remain.
read_slang -U SYNTHESIS -DFD_LANES=8 -DFD_FORMAL -G LONG_QUEUE=0 --blackboxed-module fd_eq_lane --blackboxed-module fd_eq_error --blackboxed-module fd_eq_power --blackboxed-module fd_eq_gradient_tap --blackboxed-module fd_eq_gradient_sum --blackboxed-module fd_eq_taps --blackboxed-module fd_eq_centroid --blackboxed-module fd_eq_guard fd_pkg.sv fd_math_pkg.sv fd_adder_tree_stage.sv fd_adder_tree.sv fd_cfg_copy.sv fd_ram_pkg.sv fd_ram_1r1w.sv fd_equalizer_pkg.sv fd_eq_lane_tap.sv fd_eq_lane_sum.sv fd_eq_lane.sv fd_eq_error.sv fd_eq_power.sv fd_eq_gradient_tap.sv fd_eq_gradient_sum.sv fd_eq_gradient.sv fd_eq_taps.sv fd_eq_centroid.sv fd_eq_guard_lane.sv fd_eq_guard.sv fd_eq_config.sv fd_eq_queues.sv fd_equalizer.sv fd_macro_regfile_model.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fd_eq_queue_formal.sv --top fd_eq_queue_formal
prep -top fd_eq_queue_formal
cutpoint -blackbox
cutpoint fd_eq_queue_formal/dut.delay_line_read
flatten
opt_clean -purge
opt -fast
memory_map
opt_clean -purge
opt -fast
opt_clean -purge

[files]
../../rtl/fd_pkg.sv
../../rtl/fd_math_pkg.sv
../../rtl/fd_adder_tree_stage.sv
../../rtl/fd_adder_tree.sv
../../rtl/fd_cfg_copy.sv
../../rtl/fd_ram_pkg.sv
../../rtl/fd_ram_1r1w.sv
../../rtl/fd_equalizer_pkg.sv
../../rtl/fd_eq_lane_tap.sv
../../rtl/fd_eq_lane_sum.sv
../../rtl/fd_eq_lane.sv
../../rtl/fd_eq_error.sv
../../rtl/fd_eq_power.sv
../../rtl/fd_eq_gradient_tap.sv
../../rtl/fd_eq_gradient_sum.sv
../../rtl/fd_eq_gradient.sv
../../rtl/fd_eq_taps.sv
../../rtl/fd_eq_centroid.sv
../../rtl/fd_eq_guard_lane.sv
../../rtl/fd_eq_guard.sv
../../rtl/fd_eq_config.sv
../../rtl/fd_eq_queues.sv
../../rtl/fd_equalizer.sv
../../rtl/macros/fd_macro_regfile_model.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
fd_eq_queue_formal.sv
