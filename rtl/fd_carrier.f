rtl/fd_carrier_pkg.sv
rtl/fd_compact.sv
rtl/fd_carrier_refs.sv
rtl/fd_carrier_queue.sv
rtl/fd_carrier_phase.sv
rtl/fd_carrier_lane.sv
rtl/fd_carrier.sv
