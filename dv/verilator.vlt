`verilator_config

// Units and lane-level modules are kept as their own classes, so a one-line
// change in one of them recompiles only that class's files. The FFT
// butterflies are left to inline because every twiddle would make a class of
// its own. Carrier recovery's lane, window and CORDIC instances, inlined, made
// half of the top level's C++, and as classes they also simulate faster.
no_inline -module "fd_ctrl"
no_inline -module "fd_frontend"
no_inline -module "fd_cdc"
no_inline -module "fd_timing"
no_inline -module "fd_equalizer"
no_inline -module "fd_freq"
no_inline -module "fd_framesync"
no_inline -module "fd_carrier"
no_inline -module "fd_demapper"
no_inline -module "fd_eq_lane"
no_inline -module "fd_eq_gradient_lane"
no_inline -module "fd_eq_guard_lane"
no_inline -module "fd_cdc_bin"
no_inline -module "fd_cdc_tone_bin"
no_inline -module "fd_carrier_lane"
no_inline -module "fd_demapper_lane"
no_inline -module "fd_freq_lane"
no_inline -module "fd_carrier_search_lane"
no_inline -module "fd_carrier_select"
no_inline -module "fd_carrier_ml_product"
no_inline -module "fd_carrier_ml_decide"
no_inline -module "fd_carrier_output_lane"
no_inline -module "fd_carrier_window"
no_inline -module "fd_carrier_window_sum"
no_inline -module "fd_carrier_back_records"
no_inline -module "fd_carrier_unwrap"
no_inline -module "fd_cordic"
no_inline -module "fd_framesync_offset"

// Line coverage is counted in the RTL only, which keeps the testbenches' C++
// small. The cover points of the bound checkers are kept.
coverage_off -file "dv/*"
coverage_off -file "rtl/checkers/*"
