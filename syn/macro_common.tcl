# the register-file macros of the block, as name and instance, sorted by name
proc block_macros {block} {
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros [list [$inst getName] $inst]
    }
  }
  return [lsort -dictionary -index 0 $macros]
}

# The signal pins are 24 nm squares on M4 whose far ends lie 24 nm from the
# macro's own supply pins. A via dropped from M5 onto such a pin overhangs it
# and breaks the end-of-line spacing to those supply pins, so M5 and V4 are
# blocked over each pin column and the pins are reached along M4 only.
proc block_macro_pins {block macros} {
  set dbu [$block getDefUnits]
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
}
