-f rtl/fd_common.f
-f rtl/fd_demapper.f
rtl/checkers/fd_demapper_checker.sv
dv/tb/unit/tb_demapper.sv
