# figures of the finished layout, one "name value" line each

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# nets with two or more pins and those of them with wire
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report "nets $nets"
puts $report "routed_nets $routed"

# cells with a timing model, macros apart, and their area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[get_lib_cells -quiet */[$master getName]] ne {}} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + $size}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# slack in ps at each corner, on the extracted parasitics
foreach corner $::env(CORNERS) {
  foreach {check path} {setup max hold min} {
    set worst [worst_slack -corner $corner -$path]
    set total [total_negative_slack -corner $corner -$path]
    puts $report [format "%s_wns %s %.1f" $check $corner [expr {min($worst, 0.0)}]]
    puts $report [format "%s_worst_slack %s %.1f" $check $corner $worst]
    puts $report [format "%s_tns %s %.1f" $check $corner $total]
  }
}
close $report
