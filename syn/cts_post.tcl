# Unit clock at the tree that clock tree synthesis built, then timing repair

source [file join [file dirname [info script]] tree_latency.tcl]

# The latencies of PNR_LATENCY are an estimate from an earlier run, and repair
# aimed at them would buy hold against a tree that this run did not build.
# The unit clock takes this tree's figures before the repair that the step
# skips (SKIP_CTS_REPAIR_TIMING).
if {[llength [get_clocks -quiet unit_clock]] > 0} {
  unit_clock_to_tree cts_post
}

repair_timing_helper

if {[catch {detailed_placement} message]} {
  save_progress 4_1_error
  error "Detailed placement failed after repair: $message"
}
check_placement -verbose
