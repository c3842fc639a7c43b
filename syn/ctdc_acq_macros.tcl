# INSTANCES
# Finds the one macro whose name ends in the given path, with or without the unit prefix.
proc ctdc_macro {path} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set name [string map {\\ {}} [$inst getName]]
    set tail [string range $name end-[string length $path] end]
    if {$name eq $path || $tail eq "/$path"} {
      lappend found [$inst getName]
    }
  }
  if {[llength $found] != 1} {
    error "macro $path: [llength $found] instances match"
  }
  return [lindex $found 0]
}

proc ctdc_place {path x y orient} {
  place_macro -macro_name [ctdc_macro $path] -location [list $x $y] -orientation $orient
}

# COLUMNS
# The SRAM and register-file pins sit on the left edge on M4, so a macro left of its channel of
# cells is mirrored (MY) and one right of it is not (R0). Origins are on a 2.16 um grid in y,
# where the M4 tracks meet the pins and the cell rows line up, and on the cell site in x. The die
# and core areas in syn/config.mk are sized around these columns.
proc ctdc_place_banks {shape ys left right left_orient right_orient} {
  foreach bank {0 1} y $ys {
    ctdc_place "gen_ch\[0\].gen_bank\[$bank\].u_bank/gen_$shape.u_macro" $left $y $left_orient
    ctdc_place "gen_ch\[1\].gen_bank\[$bank\].u_bank/gen_$shape.u_macro" $right $y $right_orient
  }
}

set mem_rows {2.16 88.56}
set delay_rows {2.16 51.84}
set side "u_side/gen_macro\[0\].gen_128x64.u_macro"
set header0 "u_header/gen_macro\[0\].gen_64x64.u_macro"
set header1 "u_header/gen_macro\[1\].gen_64x64.u_macro"

switch $::env(DESIGN_NAME) {
  ctdc_acq_top {
    # Acquisition banks on the outer edges and delay banks back to back in the middle, so each
    # channel of cells has one channel's acquisition banks on one side and its delay banks on
    # the other.
    ctdc_place_banks 256x256 $mem_rows 2.16 187.92 MY R0
    ctdc_place_banks 64x256 $delay_rows 77.76 112.32 R0 MY
    ctdc_place $side 77.76 101.52 R0
    ctdc_place $header0 137.16 101.52 MY
    ctdc_place $header1 137.16 131.76 MY
  }
  ctdc_acq_mem {
    # The right column stands 37 um clear of the header column. At 17.6 um the router could not
    # clear the spot where the bank's address and upper write-data pins faced the header edge
    # below the top port pins.
    ctdc_place_banks 256x256 $mem_rows 2.16 108.00 MY R0
    ctdc_place $header0 62.64 114.48 R0
    ctdc_place $header1 62.64 144.72 R0
  }
  ctdc_acq_delay {
    ctdc_place_banks 64x256 $delay_rows 2.16 86.40 MY R0
    ctdc_place $side 60.48 32.40 R0
  }
  default {
    error "no macro placement for $::env(DESIGN_NAME)"
  }
}
