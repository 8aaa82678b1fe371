+incdir+dv/tb/unit
-f rtl/fd_common.f
-f rtl/fd_cdc.f
dv/tb/unit/fd_model_dpi_pkg.sv
dv/tb/unit/tb_cdc.sv
rtl/checkers/fd_cdc_checker.sv
