# Timing of the synthesized netlist before placement, or of the routed layout at both corners.
source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(CTDC_STAGE)
set report $::env(CTDC_REPORT)
set setup_corner WC
set hold_corner BC
set figures {}

proc add_figure {name value} {
  global figures
  if {![string is double -strict $value]} {
    error "figure $name is not a number: '$value'"
  }
  if {[string is integer -strict $value]} {
    lappend figures $name $value
  } else {
    lappend figures $name [format %.1f $value]
  }
}

# Worst slack and the sum of negative endpoint slacks over one class of paths.
proc add_class {name delay corner from to {with_tns 1}} {
  set worst [find_timing_paths -path_delay $delay -corner $corner -from $from -to $to \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    error "no $delay paths from $name"
  }
  set wns [get_property [lindex $worst 0] slack]
  foreach path [lrange $worst 1 end] {
    set wns [expr {min($wns, [get_property $path slack])}]
  }
  add_figure ${name}_wns_ps $wns
  if {!$with_tns} {
    return $wns
  }
  set failing [find_timing_paths -path_delay $delay -corner $corner -from $from -to $to \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path $failing {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  add_figure ${name}_tns_ps $tns
  return $wns
}

if {$stage ni {synth final}} {
  error "unknown stage $stage"
}

if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Resets are not buffered before placement, so only data pins are timed.
  set sta_recovery_removal_checks_enabled 0

  # CLOCK
  add_figure clock_period_ps [get_property [get_clocks core_clock] period]

  # SETUP
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set reg_clocks [all_registers -clock_pins]
  set reg_data [all_registers -data_pins]

  set wns [worst_slack -max -corner $setup_corner]
  add_figure setup_wns_ps $wns
  add_figure setup_tns_ps [total_negative_slack -max -corner $setup_corner]
  set class_wns {}
  lappend class_wns [add_class reg2reg max $setup_corner $reg_clocks $reg_data]
  lappend class_wns [add_class in2reg max $setup_corner $inputs $reg_data]
  lappend class_wns [add_class reg2out max $setup_corner $reg_clocks $outputs]

  # Every port is registered, so a path from an input to an output is a design error.
  set feedthrough [find_timing_paths -path_delay max -corner $setup_corner -from $inputs \
    -to $outputs -group_path_count 1000]
  add_figure in2out_paths [llength $feedthrough]
  if {[tcl::mathfunc::min {*}$class_wns] > $wns + 0.05} {
    error "the worst setup path is in none of the path classes"
  }

  report_checks -path_delay max -corner $setup_corner -group_path_count 20 -endpoint_path_count 1 \
    -fields {slew cap fanout} -digits 1 > $report.paths

  # HOLD
  # Before the clock tree the clocks are ideal and hold carries the same 50 ps uncertainty as
  # setup, so a flop that feeds a flop directly fails here. These figures are for information,
  # because hold is repaired after clock tree synthesis.
  add_figure hold_wns_ps [worst_slack -min -corner $hold_corner]
  add_figure hold_tns_ps [total_negative_slack -min -corner $hold_corner]
  add_class reg2reg_hold min $hold_corner $reg_clocks $reg_data 0

  # CELLS AND AREA
  set stat_file $::env(REPORTS_DIR)/synth_stat.txt
  set fh [open $stat_file r]
  set stat [read $fh]
  close $fh
  set top $::env(DESIGN_NAME)
  set hierarchy [string first "=== design hierarchy ===" $stat]
  if {$hierarchy >= 0} {
    set stat [string range $stat $hierarchy end]
  }
  if {![regexp -line {^\s*([0-9]+)\s+\S+\s+cells\s*$} $stat -> cells]} {
    error "no cell count in $stat_file"
  }
  if {![regexp "Chip area for (?:top )?module '\\\\?$top': (\[0-9.\]+)" $stat -> area]} {
    error "no area of $top in $stat_file"
  }
  add_figure cells $cells
  add_figure area_um2 $area
  add_figure macros [llength [get_cells -hierarchical -filter {ref_name =~ fake*}]]
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef

  # CLOCK
  add_figure clock_period_ps [get_property [get_clocks core_clock] period]

  # SLACK PER CORNER
  # Setup and recovery are max checks, hold and removal are min checks.
  foreach corner {WC BC} {
    set lower [string tolower $corner]
    add_figure setup_wns_${lower}_ps [worst_slack -max -corner $corner]
    add_figure setup_tns_${lower}_ps [total_negative_slack -max -corner $corner]
    add_figure hold_wns_${lower}_ps [worst_slack -min -corner $corner]
    add_figure hold_tns_${lower}_ps [total_negative_slack -min -corner $corner]
    report_checks -path_delay max -corner $corner -group_path_count 10 -endpoint_path_count 1 \
      -fields {slew cap fanout} -digits 1 > $report.setup_$lower
    report_checks -path_delay min -corner $corner -group_path_count 10 -endpoint_path_count 1 \
      -fields {slew cap fanout} -digits 1 > $report.hold_$lower
  }

  # ROUTING
  # A signal net with two or more pins needs wires, and a net without them is unrouted.
  set routed 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    } else {
      incr routed
    }
  }
  add_figure nets_routed $routed
  add_figure nets_unrouted $unrouted
}

set fh [open $report w]
foreach {name value} $figures {
  puts $fh "$name $value"
}
close $fh
