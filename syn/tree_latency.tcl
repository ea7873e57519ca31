# Insertion delay range of the core clock's tree at one corner

proc tree_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes [sta::find_scene $corner] -digits 1
  set text [sta::redirect_string_end]
  if {![regexp {([\d.]+)\s+([\d.]+) latency} $text -> early late]} {
    return {}
  }
  return [list $early $late]
}

# The unit clocks at the current tree: the earliest BC figure as the early
# latency, the latest WC figure as the late one, and the latest BC figure as
# the outputs' late capture edge, as PNR_LATENCY gives them.
proc unit_clock_to_tree {step} {
  set bc [tree_latency BC]
  set wc [tree_latency WC]
  if {$bc eq {} || $wc eq {}} {
    error "$step: clock latency unreadable"
  }
  lassign $bc early capture_late
  set late [lindex $wc 1]
  set_clock_latency -source -early $early [get_clocks {unit_clock unit_capture_clock}]
  set_clock_latency -source -late $late [get_clocks unit_clock]
  set_clock_latency -source -late $capture_late [get_clocks unit_capture_clock]
  puts "$step: unit clock at $early $late, outputs captured at $capture_late (BC $bc, WC $wc)"
}
