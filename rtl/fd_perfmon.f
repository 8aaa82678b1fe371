rtl/fd_perfmon_pkg.sv
rtl/fd_perfmon_pilot.sv
rtl/fd_perfmon_live.sv
rtl/fd_perfmon_capture.sv
rtl/fd_perfmon_regs.sv
rtl/fd_perfmon.sv
