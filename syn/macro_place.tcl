# slot buffer macros in five columns of two, pins toward the logic

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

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

# The signal pins are 24 nm squares on M4 whose far ends lie 24 nm from the
# macro's own supply pins. A via dropped from M5 onto such a pin overhangs it
# and breaks the end-of-line spacing to those supply pins, so M5 and V4 are
# blocked over each pin column and the pins are reached along M4 only.
set margin [expr {round(0.024 * $dbu)}]
foreach entry $macros {
  set inst [lindex $entry 1]
  set box {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {$box eq {}} {
      set box [list [$pin xMin] [$pin yMin] [$pin xMax] [$pin yMax]]
    } else {
      lassign $box x1 y1 x2 y2
      set box [list [expr {min($x1, [$pin xMin])}] [expr {min($y1, [$pin yMin])}] \
        [expr {max($x2, [$pin xMax])}] [expr {max($y2, [$pin yMax])}]]
    }
  }
  lassign $box x1 y1 x2 y2
  foreach layer {V4 M5} {
    odb::dbObstruction_create $block [[ord::get_db_tech] findLayer $layer] \
      [expr {$x1 - $margin}] $y1 [expr {$x2 + $margin}] $y2
  }
}
