-f rtl/fd_common.f
-f rtl/fd_framesync.f
rtl/checkers/fd_framesync_checker.sv
dv/tb/unit/tb_framesync.sv
