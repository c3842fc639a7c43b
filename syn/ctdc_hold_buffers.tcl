# Hold repair with the PDK's hold buffers, up to one buffer per instance.
# The platform marks every xp67 cell dont-use, the HB hold buffers among them, so hold repair
# would chain BUFx2 cells of about 12 ps each, and the acquisition memory unit needed more of
# them than it has instances. The HB cells are released for the repair alone.
rename repair_timing_helper ctdc_repair_timing_capped
proc repair_timing_helper {args} {
  set hold_cells [get_lib_cells */HB*xp67_ASAP7_75t_R]
  unset_dont_use $hold_cells
  ctdc_repair_timing_capped {*}$args -max_buffer_percent 100
  set_dont_use $hold_cells
}
