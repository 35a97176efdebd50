# slot buffer macros in five columns of two, pins toward the logic

source [file join [file dirname [info script]] macro_common.tcl]

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set macros [block_macros $block]

# The pins sit on the east edge (MY), on M4 tracks because every y below is a
# multiple of the 48 nm M4 pitch. Each column is followed by a channel of
# 18.64 um whose rows stay 14 um wide inside the row halos, since shorter rows
# beside a macro get no tap cells. The 27 um pitch is a multiple of the 5.4 um
# strap pitch, so every pin column lies midway between two pairs of M5 straps
# and no strap vias land beside the pins.
set column_pitch 27.0
set first_x 1.168
set row_y {82.08 117.84}
set rows [llength $row_y]

set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set column [expr {$index / $rows}]
  set x [expr {$first_x + $column * $column_pitch}]
  set y [lindex $row_y [expr {$index % $rows}]]
  $inst setOrient MY
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM
  incr index
}

block_macro_pins $block $macros
