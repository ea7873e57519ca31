# Sign-off figures of a routed block, run by the flow after its final report

set rpt [open $::env(REPORTS_DIR)/6_pnr_signoff.rpt w]

# worst setup and hold path at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes [sta::find_scene $corner] \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $rpt "$corner $check none"
      continue
    }
    set path_end [lindex $ends 0]
    puts $rpt "$corner $check slack [sta::format_time [$path_end slack] 1]"
  }
  report_checks -path_delay max -scenes [sta::find_scene $corner] -fields {fanout} -digits 1 \
    > $::env(REPORTS_DIR)/6_pnr_setup_$corner.rpt
  report_checks -path_delay min -scenes [sta::find_scene $corner] -fields {fanout} -digits 1 \
    > $::env(REPORTS_DIR)/6_pnr_hold_$corner.rpt
}

# the bounded route of the power-good lines, where the block has them
set pwr_good [get_ports -quiet i_pwr_good*]
if {[llength $pwr_good] > 0} {
  foreach corner $::env(CORNERS) {
    report_checks -path_delay max -from $pwr_good -scenes [sta::find_scene $corner] \
      -group_path_count 2 -endpoint_path_count 1 -digits 1 \
      > $::env(REPORTS_DIR)/6_pnr_pwr_good_$corner.rpt
  }
}

# Signal nets with two or more pins and no wire are unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $rpt "unrouted nets $unrouted"

# core area, standard cells and macros
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
puts $rpt [format "core area %.1f" [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts $rpt "macros $macros"

# Sign-off timing. At the top the flops across a unit port sit behind the
# same balanced tree as ours, so each corner is timed once more with the unit
# clocks at the insertion delay range of this block's routed tree at that
# corner. These four slacks decide the result, and the ones above are what
# repair aimed at.
if {[llength [get_clocks -quiet unit_clock]] > 0} {
  source [file join [file dirname [info script]] tree_latency.tcl]
  foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    set range [tree_latency $corner]
    if {$range eq {}} {
      puts $rpt "$corner clock latency unreadable"
      continue
    }
    lassign $range early late
    set unit_clocks [get_clocks -quiet {unit_clock unit_capture_clock}]
    set_clock_latency -source -early $early $unit_clocks
    set_clock_latency -source -late $late $unit_clocks
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -scenes $scene \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        puts $rpt "$corner $check at own latency none"
        continue
      }
      set slack [sta::format_time [[lindex $ends 0] slack] 1]
      puts $rpt "$corner $check slack at own latency $early $late $slack"
    }
  }
}
close $rpt
