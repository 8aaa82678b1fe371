rtl/fd_pkg.sv
rtl/fd_math_pkg.sv
rtl/fd_cfg_copy.sv
rtl/fd_event_counter.sv
rtl/fd_compact_levels.sv
rtl/fd_adder_tree_stage.sv
rtl/fd_adder_tree.sv
rtl/fd_trig_rom.sv
rtl/fd_trig.sv
rtl/fd_cordic.sv
rtl/fd_ram_pkg.sv
rtl/fd_ram_1r1w.sv
rtl/fd_ram_1rw.sv
rtl/fd_reset_sync.sv
rtl/fd_prbs_lanes.sv
rtl/fd_frame_mask.sv
