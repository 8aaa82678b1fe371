# Timing repair after CTS and global route may add buffers up to the number
# of instances. The hold budget of the unit ports needs hold buffers on most
# boundary paths of a module with a deep clock tree, such as control, more
# than the resizer's default cap of a fifth of the instances.
rename repair_timing_helper repair_timing_flow
proc repair_timing_helper {args} {
  repair_timing_flow {*}$args -max_buffer_percent 100
}
