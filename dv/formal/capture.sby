# Unbounded proof of the capture RAM port and data reads at LANES = 8
[tasks]
prove

[options]
prove: mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -DFD_LANES=8 -DFD_FORMAL fd_pkg.sv fd_math_pkg.sv fd_adder_tree_stage.sv fd_adder_tree.sv fd_ram_pkg.sv fd_ram_1rw.sv fd_perfmon_pkg.sv fd_perfmon_pilot.sv fd_perfmon_live.sv fd_perfmon_capture.sv fd_perfmon_regs.sv fd_perfmon.sv fd_macro_sram_model.sv fd_macro_regfile_model.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fd_capture_formal.sv --top fd_capture_formal
prep -top fd_capture_formal
flatten
opt_clean -purge

[files]
../../rtl/fd_pkg.sv
../../rtl/fd_math_pkg.sv
../../rtl/fd_adder_tree_stage.sv
../../rtl/fd_adder_tree.sv
../../rtl/fd_ram_pkg.sv
../../rtl/fd_ram_1rw.sv
../../rtl/fd_perfmon_pkg.sv
../../rtl/fd_perfmon_pilot.sv
../../rtl/fd_perfmon_live.sv
../../rtl/fd_perfmon_capture.sv
../../rtl/fd_perfmon_regs.sv
../../rtl/fd_perfmon.sv
fd_capture_formal.sv
../../rtl/macros/fd_macro_sram_model.sv
../../rtl/macros/fd_macro_regfile_model.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
