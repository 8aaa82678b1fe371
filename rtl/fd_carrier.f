rtl/fd_carrier_pkg.sv
rtl/fd_compact.sv
rtl/fd_carrier_refs.sv
rtl/fd_carrier_queue.sv
rtl/fd_carrier_phase.sv
rtl/fd_carrier_derotate.sv
rtl/fd_carrier_lane.sv
rtl/fd_carrier_search_lane.sv
rtl/fd_carrier_window_sum.sv
rtl/fd_carrier_window.sv
rtl/fd_carrier_select.sv
rtl/fd_carrier_search_count.sv
rtl/fd_carrier_ml_product.sv
rtl/fd_carrier_unwrap.sv
rtl/fd_carrier_shift.sv
rtl/fd_carrier_delay.sv
rtl/fd_carrier_ml_decide.sv
rtl/fd_carrier_front_info.sv
rtl/fd_carrier_front_anchor.sv
rtl/fd_carrier_front.sv
rtl/fd_carrier_output_lane.sv
rtl/fd_carrier_back_record.sv
rtl/fd_carrier_back_records.sv
rtl/fd_carrier_back.sv
rtl/fd_carrier_frame.sv
rtl/fd_carrier_line.sv
rtl/fd_carrier_tags.sv
rtl/fd_carrier.sv
