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
set hold_buffers 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[get_lib_cells -quiet */[$master getName]] ne {}} {
    incr cells
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
      incr hold_buffers
    }
  } else {
    continue
  }
  set area [expr {$area + $size}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "hold_buffers $hold_buffers"
puts $report [format "area %.1f" $area]

# Earliest and latest clock arrival at the flops over all corners, the
# insertion that the chip sees at the block's registers.
set early 1e30
set late -1e30
foreach pin [all_registers -edge_triggered -clock_pins] {
  set master [[ord::get_db] findMaster [get_property [get_property $pin instance] ref_name]]
  if {$master eq "NULL" || [$master isBlock]} {
    continue
  }
  set early [expr {min($early, [get_property $pin arrival_min_rise])}]
  set late [expr {max($late, [get_property $pin arrival_max_rise])}]
}
if {$late < $early} {
  error "no clock arrival at a flop"
}
puts $report [format "insertion_min %.1f" $early]
puts $report [format "insertion_max %.1f" $late]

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
