# Lets hold repair insert buffers past repair_timing's default cap of 20% of the instances.
rename repair_timing_helper ctdc_repair_timing_capped
proc repair_timing_helper {args} {
  ctdc_repair_timing_capped {*}$args -max_buffer_percent 100
}
