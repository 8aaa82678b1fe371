# Timing repair after CTS and global route may add buffers up to the number
# of instances in one call. The hold budget of the unit ports needs hold
# buffers on most boundary paths of a module with a deep clock tree, such as
# control, more than the resizer's default cap of a fifth of the instances.
# A module whose flops drive its outputs directly, such as a configuration
# copy, needs several buffers per flop, so the repair is called again, with
# the buffers already placed counted as instances, while it stops on that cap.
rename repair_timing_helper repair_timing_flow
proc repair_timing_helper {args} {
  for {set call 1} {$call < 4} {incr call} {
    if {![catch {repair_timing_flow {*}$args -max_buffer_percent 100} message]} {
      return
    }
    if {![string match "*RSZ-0060*" $message] && ![string match "*Max buffer count*" $message]} {
      error $message
    }
    puts "pnr_repair: buffer cap reached in call $call, repairing again"
  }
  repair_timing_flow {*}$args -max_buffer_percent 100
}
