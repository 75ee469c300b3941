# Hold repair budget of unit layouts

# Let timing repair insert more buffers than the flow's default of a fifth of
# the instances. The unit ports are timed against the ideal clock, so every
# input path needs hold buffers worth the whole clock insertion delay, and a
# small unit behind many ports otherwise stops with RSZ-0060.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
