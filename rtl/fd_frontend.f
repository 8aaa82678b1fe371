rtl/fd_fe_deskew_tap.sv
rtl/fd_fe_deskew.sv
rtl/fd_fe_correct_sample.sv
rtl/fd_fe_correct.sv
rtl/fd_fe_loops.sv
rtl/fd_frontend.sv
