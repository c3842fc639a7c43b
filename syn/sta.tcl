# Pre-placement timing of the synthesized netlist at the slow corner.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

set report $::env(CTDC_REPORT)
report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} -digits 1 > $report.paths
set wns [sta::worst_slack_cmd max]
set tns [sta::total_negative_slack_cmd max]
set fh [open $report w]
puts $fh "clock_period_ps 2222"
puts $fh "worst_setup_slack_ps [format %.1f $wns]"
puts $fh "total_negative_slack_ps [format %.1f $tns]"
puts $fh "design_area_um2 [format %.1f [rsz::design_area]]"
puts $fh "instances [llength [get_cells -hierarchical *]]"
close $fh
