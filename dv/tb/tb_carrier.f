+incdir+dv/tb/unit
-f rtl/fd_common.f
-f rtl/fd_carrier.f
rtl/checkers/fd_carrier_checker.sv
rtl/checkers/fd_carrier_cover_checker.sv
dv/tb/unit/fd_model_dpi_pkg.sv
dv/tb/unit/tb_carrier.sv
