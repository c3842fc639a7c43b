current_design ctdc_top

# 450 MHz core clock, ASAP7 units are picoseconds
set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Every port is registered inside the block, so the outside gets most of the cycle.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max [expr {$clock_period * 0.6}] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr {$clock_period * 0.6}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# The reset input goes straight into the synchronizer, whose flops are reset asynchronously.
set_false_path -from [get_ports rst_ni]
