-f rtl/fd_common.f
-f rtl/fd_freq.f
rtl/checkers/fd_freq_checker.sv
dv/tb/unit/tb_freq.sv
