# psb_bchdec macro arrangement: clock pins of every macro near one point

# A macro block has its clock pin near the top of its left edge. The Chien
# block (top left, turned) and the Berlekamp-Massey block (top right,
# mirrored) bring theirs to the corners that face each other across a
# channel of 25 µm, and the syndrome block and the three chunk buffers stand
# below that channel, spaced for their pins. The logic fills the band along
# the bottom and the channel, and the clock tree reaches every macro from
# there with short wires.
source [file join [file dirname [info script]] macro_at.tcl]

# blocks
macro_at {^u_chien$} 5 74.1 R180
macro_at {^u_bm$} 173.9 107.9 MX
macro_at {^u_syn$} 195 35 R0

# chunk buffers, pins on their left edge
foreach row {0 1 2} {
  macro_at "^u_buffer\\..*g_row\\\[$row\\\]" [expr {105 + 24 * $row}] 15 R0
}
