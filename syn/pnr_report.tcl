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

# The unit clock's two latencies cover both corners at once. We also time
# each corner with the unit clock at that corner's own insertion delay
# range, which is what a balanced tree at the top gives, because a block
# whose tree is deeper than the unit clock's late figure would otherwise
# pass input setup and output hold optimistically.
if {[llength [get_clocks -quiet unit_clock]] > 0} {
  foreach corner $::env(CORNERS) {
    set scene [sta::find_scene $corner]
    sta::redirect_string_begin
    report_clock_latency -clocks core_clock -scenes $scene -digits 1
    set text [sta::redirect_string_end]
    if {![regexp {([\d.]+)\s+([\d.]+) latency} $text -> early late]} {
      puts $rpt "$corner clock latency unreadable"
      continue
    }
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
