# Clock pin of the performance monitor at the middle of the bottom edge, next
# to the flops that take the inputs
place_pin -pin_name clk -layer M5 -location {65.0 0.0} -pin_size {0.024 0.192} -force_to_die_boundary
