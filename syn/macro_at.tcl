# Place the one macro whose instance name, without its escapes, matches a
# regular expression, at x y (µm) from the lower left corner of the core

proc macro_at {pattern x y orient} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  set x [expr {double([$core xMin]) / $dbu + $x}]
  set y [expr {double([$core yMin]) / $dbu + $y}]
  set found {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]
        && [regexp -- $pattern [string map {\\ {}} [$inst getName]]]} {
      lappend found [$inst getName]
    }
  }
  if {[llength $found] != 1} {
    error "macro_at: $pattern matches [llength $found] instances"
  }
  place_macro -macro_name [lindex $found 0] -location [list $x $y] -orientation $orient
}
