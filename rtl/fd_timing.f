rtl/fd_tr_tone.sv
rtl/fd_tr_loop.sv
rtl/fd_tr_input_delay.sv
rtl/fd_tr_farrow_output.sv
rtl/fd_tr_farrow.sv
rtl/fd_tr_repacker_plane.sv
rtl/fd_tr_repacker.sv
rtl/fd_timing.sv
