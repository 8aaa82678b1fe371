rtl/fd_framesync_pkg.sv
rtl/fd_framesync_offset.sv
rtl/fd_framesync_flywheel.sv
rtl/fd_framesync_window.sv
rtl/fd_framesync.sv
