+incdir+dv/tb/unit
-f rtl/fd_common.f
-f rtl/fd_timing.f
dv/tb/unit/fd_model_dpi_pkg.sv
dv/tb/unit/tb_timing.sv
rtl/checkers/fd_timing_checker.sv
rtl/checkers/fd_timing_cover_checker.sv
