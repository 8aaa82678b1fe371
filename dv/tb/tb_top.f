+incdir+dv/tb/top
-f rtl/fd_slice.f
dv/tb/top/tb_top.sv
