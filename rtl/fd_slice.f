-f rtl/fd_common.f
-f rtl/fd_ctrl.f
-f rtl/fd_frontend.f
-f rtl/fd_cdc.f
-f rtl/fd_timing.f
-f rtl/fd_equalizer.f
-f rtl/fd_freq.f
-f rtl/fd_framesync.f
-f rtl/fd_carrier.f
-f rtl/fd_demapper.f
-f rtl/fd_perfmon.f
rtl/fd_slice.sv
