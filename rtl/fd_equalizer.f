rtl/fd_equalizer_pkg.sv
rtl/fd_eq_lane_tap.sv
rtl/fd_eq_lane_sum.sv
rtl/fd_eq_lane.sv
rtl/fd_eq_error.sv
rtl/fd_eq_power.sv
rtl/fd_eq_gradient_tap.sv
rtl/fd_eq_gradient_sum.sv
rtl/fd_eq_gradient.sv
rtl/fd_eq_taps.sv
rtl/fd_eq_centroid.sv
rtl/fd_eq_guard_lane.sv
rtl/fd_eq_guard.sv
rtl/fd_eq_config.sv
rtl/fd_eq_queues.sv
rtl/fd_equalizer.sv
