# Lets hold repair insert buffers past repair_timing's default cap of 20% of the instances. With
# the 50 ps hold uncertainty the memory unit needed more than one buffer per instance.
rename repair_timing_helper ctdc_repair_timing_capped
proc repair_timing_helper {args} {
  ctdc_repair_timing_capped {*}$args -max_buffer_percent 300
}
