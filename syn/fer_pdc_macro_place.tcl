# register-file macros in seven columns of three, pins toward the logic

source [file join [file dirname [info script]] macro_common.tcl]

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set macros [block_macros $block]

# The columns follow the link's: pins on the east edge (MY), a 27 um pitch
# that is a multiple of the 5.4 um strap pitch, and channels of 18.64 um whose
# rows stay 14 um wide inside the row halos. Sorted by name, the data RAM
# fills the first columns, the drain's address RAM follows and the read
# response RAM takes the last. The block is centred on the core's height,
# with every y on the 48 nm M4 pitch so that the pins lie on M4 tracks.
set column_pitch 27.0
set first_x 1.168
set rows 3
set row_pitch 35.76
set tallest 33.6

set pitch [expr {round(0.048 * $dbu)}]
set core [$block getCoreArea]
set middle [expr {([$core yMin] + [$core yMax]) / 2.0}]
set height [expr {(($rows - 1) * $row_pitch + $tallest) * $dbu}]
set first_y [expr {round(($middle - $height / 2.0) / $pitch) * $pitch}]

set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set column [expr {$index / $rows}]
  set x [expr {round(($first_x + $column * $column_pitch) * $dbu)}]
  set y [expr {$first_y + round(($index % $rows) * $row_pitch * $dbu)}]
  $inst setOrient MY
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr index
}

block_macro_pins $block $macros
