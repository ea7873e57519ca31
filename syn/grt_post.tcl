# Unit clock at the tree on global routing parasitics, then timing repair

source [file join [file dirname [info script]] tree_latency.tcl]

# Placement parasitics put the earliest clock of psb_resume at 253.6 ps at
# BC, where its routed trees started at 126.5 and 155.5 ps, so the figures set
# in clock tree synthesis are updated once more here, and repair runs again
# before the route guides are written anew. The SDC written after this hook
# carries them into detailed routing.
#
# Where the flow's own repair in global routing is skipped
# (PNR_GRT_REROUTE_<module>), repair runs here only, at the updated figures,
# and the block is routed again from the start. The flow's incremental route
# after its repair, at the figures of clock tree synthesis, had taken more
# than 30 minutes in psb_fq_small where a whole route takes one.
if {[llength [get_clocks -quiet unit_clock]] > 0} {
  unit_clock_to_tree grt_post
  # the last repair before detailed routing (PNR_GRT_HOLD_MARGIN_<module>)
  set ::env(HOLD_SLACK_MARGIN) $::env(PNR_GRT_HOLD_MARGIN)

  if {$::env(SKIP_INCREMENTAL_REPAIR)} {
    repair_design_helper
    repair_timing_helper
    log_cmd detailed_placement
    log_cmd global_route {*}$::env(GLOBAL_ROUTE_ARGS) \
      -congestion_report_file $::env(REPORTS_DIR)/congestion_post_unit_clock.rpt
  } else {
    log_cmd global_route -start_incremental
    repair_timing_helper
    log_cmd detailed_placement
    log_cmd global_route -end_incremental \
      -congestion_report_file $::env(REPORTS_DIR)/congestion_post_unit_clock.rpt
  }
  check_placement -verbose
  log_cmd estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
}
