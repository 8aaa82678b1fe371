rtl/fd_freq_feedback.sv
rtl/fd_freq_lane.sv
rtl/fd_freq.sv
