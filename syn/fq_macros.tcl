# psb_fq macro arrangement: tables at the top, RAMs along the bottom

# The completion table (top left) has most of its pins on its bottom edge,
# facing the logic. The die table has pins on every side, so it stands
# mirrored, to bring its clock pin toward the others, with 17 µm around it.
# The in-flight table and the block pool stand in rows along the bottom
# with room between them for their pins. Every macro clock pin then lies
# within about 180 by 70 µm, near the middle of the logic.
source [file join [file dirname [info script]] macro_at.tcl]

# tables
macro_at {^u_place\.u_done$} 5 100 R0
macro_at {^u_place\.u_die$} 120.7 100 MY

# in-flight table, two rows of five
for {set column 0} {$column < 10} {incr column} {
  set x [expr {60 + 20 * ($column % 5)}]
  set y [expr {$column < 5 ? 8 : 48}]
  macro_at "^u_place\\.u_table\\..*g_col\\\[$column\\\]" $x $y R0
}

# block pool
set index 0
foreach row {0 1} {
  foreach column {0 1} {
    macro_at "^u_pool\\.u_blocks\\..*g_row\\\[$row\\\]\\.g_col\\\[$column\\\]" [expr {8 + 12 * $index}] 8 R0
    incr index
  }
}
