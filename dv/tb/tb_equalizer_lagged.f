+incdir+dv/tb/unit
-f rtl/fd_common.f
-f rtl/fd_equalizer.f
rtl/checkers/fd_equalizer_checker.sv
dv/tb/unit/fd_model_dpi_pkg.sv
dv/tb/unit/tb_equalizer_lagged.sv
