rtl/fd_freq_feedback.sv
rtl/fd_freq_lane.sv
rtl/fd_freq_search_path.sv
rtl/fd_freq_search_rank.sv
rtl/fd_freq_search.sv
rtl/fd_freq_nco.sv
rtl/fd_freq.sv
