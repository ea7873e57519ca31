# psb_fq macro arrangement: tables along the top, RAMs in one group below

# Each macro stands one halo from the core edge, and the RAMs stand closer
# than two halos to each other, so no row is left in a strip that the clock
# tree can reach only around a macro. In the first run with the macros
# placed by hand, flops in a strip above the completion table got their clock
# through a channel from a buffer 120 to 150 µm away, 373 ps late at BC.
# The completion table has most of its pins on its bottom edge, facing the
# logic, and the die table (pins on every side) is mirrored to bring its
# clock pin toward the others.
source [file join [file dirname [info script]] macro_at.tcl]

set halo 6
set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

# tables, at the sizes of their masters
lassign [macro_size {^u_place\.u_done$}] done_width done_height
lassign [macro_size {^u_place\.u_die$}] die_width die_height
macro_at {^u_place\.u_done$} $halo [expr {$core_height - $halo - $done_height}] R0
macro_at {^u_place\.u_die$} [expr {$core_width - $halo - $die_width}] \
  [expr {$core_height - $halo - $die_height}] MY

# block pool, then the in-flight table in two rows of five
set index 0
foreach row {0 1} {
  foreach column {0 1} {
    macro_at "^u_pool\\.u_blocks\\..*g_row\\\[$row\\\]\\.g_col\\\[$column\\\]" \
      [expr {$halo + 12 * $index}] $halo R0
    incr index
  }
}
for {set column 0} {$column < 10} {incr column} {
  set x [expr {54 + 20 * ($column % 5)}]
  set y [expr {$column < 5 ? $halo : $halo + 40}]
  macro_at "^u_place\\.u_table\\..*g_col\\\[$column\\\]" $x $y R0
}
