set design $::env(DESIGN_NAME)
current_design $design

# 450 MHz core clock, ASAP7 units are picoseconds
set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]
# Hold keeps the setup allowance although launch and capture share an edge. Jitter drops out
# of it, but no derate covers on-chip variation between the two branches of the tree.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 50 [get_clocks core_clock]

set flops [get_cells -hierarchical -filter "ref_name =~ DFF*"]
if {[llength $flops] == 0} {
  error "no flop in $design to take the input delays from"
}
# In the chip one clock tree is balanced over every block and unit, so the register that drives
# an input, and the one that captures an output, is clocked when this design's registers are.
# Port delays are therefore taken from the propagated clock at one of the design's own flops.
# The earliest input change after that clock is the driver's clock-to-Q at the fast corner,
# about 35 ps; the wire is not counted. The far side's hold is its own input minimum. Timed from
# the ideal clock instead, an output of the acquisition controller lost its 850 ps insertion
# delay from the setup budget, more than the flop-to-pin path leaves.
set clock_ref [list -reference_pin [get_pins [get_full_name [lindex $flops 0]]/CLK]]
set input_min 35
set output_min 0

if {$design in {ctdc_top ctdc_trig_top ctdc_acq_top ctdc_dec_top}} {
  # Every top port is registered inside the block, so the outside gets most of the cycle.
  set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
  set input_max [expr {$clock_period * 0.6}]
  set output_max [expr {$clock_period * 0.6}]
} else {
  # A unit port is driven by a register of a neighbouring unit or drives one, so the far side
  # of the port needs only clock-to-Q or setup and the wire between units, for which we set
  # aside 20% of the cycle. Paths through two units are timed end to end in the whole design.
  # The unit's rst_ni comes from the top's reset synchronizer and is released synchronously,
  # so its recovery and removal are timed like any other input.
  set data_inputs [all_inputs -no_clocks]
  set input_max [expr {$clock_period * 0.2}]
  set output_max [expr {$clock_period * 0.2}]
}

# PORT DELAYS
set_input_delay -max $input_max -clock core_clock {*}$clock_ref $data_inputs
set_input_delay -min $input_min -clock core_clock {*}$clock_ref $data_inputs
set_output_delay -max $output_max -clock core_clock {*}$clock_ref [all_outputs]
set_output_delay -min $output_min -clock core_clock {*}$clock_ref [all_outputs]

# The top's reset input goes straight into the synchronizer, whose flops are reset
# asynchronously, so no path from it has a timing relation to the clock.
if {$design in {ctdc_top ctdc_trig_top ctdc_acq_top ctdc_dec_top}} {
  set_input_delay -max 0 -clock core_clock [get_ports rst_ni]
  set_input_delay -min 0 -clock core_clock [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
}
