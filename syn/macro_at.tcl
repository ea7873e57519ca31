# Macros named by a regular expression that matches the instance name,
# without its escapes, of exactly one macro

# the instance
proc macro_find {pattern} {
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock]
        && [regexp -- $pattern [string map {\\ {}} [$inst getName]]]} {
      lappend found $inst
    }
  }
  if {[llength $found] != 1} {
    error "macro_find: $pattern matches [llength $found] instances"
  }
  return [lindex $found 0]
}

# width and height of the macro's master (µm)
proc macro_size {pattern} {
  set master [[macro_find $pattern] getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] \
    [expr {double([$master getHeight]) / $dbu}]]
}

# place it at x y (µm) from the lower left corner of the core
proc macro_at {pattern x y orient} {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  set x [expr {double([$core xMin]) / $dbu + $x}]
  set y [expr {double([$core yMin]) / $dbu + $y}]
  place_macro -macro_name [[macro_find $pattern] getName] -location [list $x $y] \
    -orientation $orient
}
