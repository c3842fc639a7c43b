set design $::env(DESIGN_NAME)
current_design $design

# 450 MHz core clock, ASAP7 units are picoseconds
set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

if {$design eq "ctdc_top"} {
  # Every top port is registered inside the block, so the outside gets most of the cycle.
  set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
  set input_budget 0.6
  set output_budget 0.6
} else {
  # A unit port is launched or captured by a register of a neighbouring unit, so each unit
  # boundary splits the cycle evenly between the two sides. The unit's rst_ni comes from the
  # top's reset synchronizer and is released synchronously, so its recovery and removal are
  # timed like any other input.
  set data_inputs [all_inputs -no_clocks]
  set input_budget 0.5
  set output_budget 0.5
}

# PORT DELAYS
set_input_delay -max [expr {$clock_period * $input_budget}] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr {$clock_period * $output_budget}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# The top's reset input goes straight into the synchronizer, whose flops are reset
# asynchronously, so no path from it has a timing relation to the clock.
if {$design eq "ctdc_top"} {
  set_input_delay -max 0 -clock core_clock [get_ports rst_ni]
  set_input_delay -min 0 -clock core_clock [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
}
