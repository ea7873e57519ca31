# psb_wcq macro arrangement: two rows of list RAMs around a middle band

# Each fakeram has its pins on its left edge, so the tall RAMs stand in pairs
# with their pin edges facing a 12 µm channel (the left one mirrored), and
# pairs meet back to back. The state RAMs and the logic sit in the band
# between the rows, which keeps every RAM pin within about 200 µm of it.
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set big_rams {}
foreach ram {data next prev} {
  lappend big_rams {*}[lsort -dictionary [lsearch -all -inline $macros "u_${ram}_ram.*"]]
}
set small_rams [lsort -dictionary [lsearch -all -inline $macros "u_state_ram.*"]]

set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set x0 [expr {double([$core xMin]) / $dbu + 4}]
set y0 [expr {double([$core yMin]) / $dbu + 4}]

# tall RAMs, ten to a row
set big_width 20.33
set big_height 166.6
set channel 12
set band 60
set pair_pitch [expr {2 * $big_width + $channel + 4}]
foreach name $big_rams index [lsearch -all $big_rams *] {
  set row [expr {$index / 10}]
  set pair [expr {($index % 10) / 2}]
  set x [expr {$x0 + $pair * $pair_pitch}]
  if {$index % 2} {
    set x [expr {$x + $big_width + $channel}]
    set orient R0
  } else {
    set orient MY
  }
  set y [expr {$y0 + $row * ($big_height + $band)}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
}

# State RAMs, in facing pairs across the middle band. They are narrower than
# the 5.4 µm pitch of the M5 supply straps, so each one starts 5 µm into a
# strap period to have a strap pair cross its supply pins.
set core_x [expr {double([$core xMin]) / $dbu}]
set strap_pitch 5.4
set small_width 4.18
set row_width [expr {10 / 2 * $pair_pitch - 4}]
set small_span [expr {[llength $small_rams] / 2 * 4 * $strap_pitch}]
set small_x0 [expr {$x0 + ($row_width - $small_span) / 2 - $core_x - 5.0}]
set small_x0 [expr {$core_x + 5.0 + ceil($small_x0 / $strap_pitch) * $strap_pitch}]
set small_y [expr {$y0 + $big_height + 9}]
foreach name $small_rams index [lsearch -all $small_rams *] {
  set x [expr {$small_x0 + $index / 2 * 4 * $strap_pitch}]
  if {$index % 2} {
    set x [expr {$x + 2 * $strap_pitch}]
    set orient R0
  } else {
    set orient MY
  }
  place_macro -macro_name $name -location [list $x $small_y] -orientation $orient
}
