# Timing repair after CTS and global route may add up to ten buffers per
# instance. The hold budget of the unit ports needs hold buffers on most
# boundary paths of a module with a deep clock tree, such as control, more
# than the resizer's default cap of a fifth of the instances, and a module of
# a few flops per port, such as a configuration copy, needs several buffers
# per flop.
rename repair_timing_helper repair_timing_flow
proc repair_timing_helper {args} {
  repair_timing_flow {*}$args -max_buffer_percent 1000
}
