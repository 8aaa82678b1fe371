rtl/fd_twiddle_rom.sv
rtl/fd_fft_butterfly.sv
rtl/fd_fft_stage.sv
rtl/fd_fft.sv
rtl/fd_cdc_overlap.sv
rtl/fd_cdc_output.sv
rtl/fd_cdc_coeff_gen.sv
rtl/fd_cdc_bin.sv
rtl/fd_cdc_scan_pkg.sv
rtl/fd_cdc_tone_bin.sv
rtl/fd_cdc_tone.sv
rtl/fd_cdc_scan_path.sv
rtl/fd_cdc_scan_score.sv
rtl/fd_cdc_scan.sv
rtl/fd_cdc.sv
