rtl/fd_fe_deskew_tap.sv
rtl/fd_fe_deskew.sv
rtl/fd_fe_correct_sample.sv
rtl/fd_fe_correct.sv
rtl/fd_fe_offset_sums.sv
rtl/fd_fe_power_sums.sv
rtl/fd_fe_loop_state.sv
rtl/fd_fe_loops.sv
rtl/fd_fe_input_power.sv
rtl/fd_frontend.sv
