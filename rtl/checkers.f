rtl/checkers/fd_apb_checker.sv
rtl/checkers/fd_carrier_checker.sv
rtl/checkers/fd_cdc_checker.sv
rtl/checkers/fd_ctrl_checker.sv
rtl/checkers/fd_ctrl_acq_checker.sv
rtl/checkers/fd_ctrl_acq_commit_checker.sv
rtl/checkers/fd_demapper_checker.sv
rtl/checkers/fd_equalizer_checker.sv
rtl/checkers/fd_framesync_checker.sv
rtl/checkers/fd_freq_checker.sv
rtl/checkers/fd_freq_search_rank_checker.sv
rtl/checkers/fd_framesync_offset_checker.sv
rtl/checkers/fd_frontend_checker.sv
rtl/checkers/fd_timing_checker.sv
rtl/checkers/fd_perfmon_checker.sv
rtl/checkers/fd_carrier_cover_checker.sv
rtl/checkers/fd_ctrl_cover_checker.sv
rtl/checkers/fd_ctrl_acq_cover_checker.sv
rtl/checkers/fd_timing_cover_checker.sv
rtl/checkers/fd_perfmon_cover_checker.sv
rtl/checkers/fd_freq_cover_checker.sv
