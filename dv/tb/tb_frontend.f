-f rtl/fd_common.f
-f rtl/fd_frontend.f
dv/tb/unit/fd_model_dpi_pkg.sv
dv/tb/unit/tb_frontend.sv
rtl/checkers/fd_frontend_checker.sv
