# Synthesis blackboxes the blocks placed as macros by name, and their
# instances keep the parameters of the RTL, which the netlist reader of the
# layout tools does not take. The macros are built at those same values, so
# the parameters are dropped.
foreach block $::env(SYNTH_BLACKBOXES) {
  set names {}
  set text [tee -q -s result.string dump t:$block]
  foreach {match name} [regexp -all -inline {parameter \\(\S+)} $text] {
    lappend names $name
  }
  set unset {}
  foreach name [lsort -unique $names] {
    lappend unset -unset $name
  }
  if {[llength $unset] > 0} {
    setparam {*}$unset t:$block
  }
}
