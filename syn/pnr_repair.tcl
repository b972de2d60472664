# Hold repair at the data pins of the RAM macros, whose hold time is 50 ps,
# needs more buffers than the flow's default cap of 20% of the instances.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow -max_buffer_percent 60 {*}$args
}
