rtl/fd_demapper_pkg.sv
rtl/fd_demapper_noise.sv
rtl/fd_demapper_gain.sv
rtl/fd_demapper_rank.sv
rtl/fd_demapper_lane.sv
rtl/fd_demapper_pack.sv
rtl/fd_demapper_align.sv
rtl/fd_demapper_scale.sv
rtl/fd_demapper_output.sv
rtl/fd_demapper.sv
