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
set ::register_pattern {^(DFF|ASYNC_DFF|DHL|DLL|SDF|ICG)|^fakeregfile}
set cells 0
set macros 0
set hold_buffers {}
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[get_lib_cells -quiet */[$master getName]] ne {}} {
    incr cells
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
      lappend hold_buffers $inst
    }
  } else {
    continue
  }
  set area [expr {$area + $size}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "hold_buffers [llength $hold_buffers]"
puts $report [format "area %.1f" $area]

# Kinds of start behind a net, through logic: 1 an input port, 2 a register.
proc fanin_kind {net} {
  global fanin_memo
  if {[info exists fanin_memo($net)]} {
    return $fanin_memo($net)
  }
  set fanin_memo($net) 0
  set kind 0
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      set kind [expr {$kind | 1}]
    }
  }
  foreach iterm [$net getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    if {[regexp $::register_pattern [[$inst getMaster] getName]]} {
      set kind [expr {$kind | 2}]
      continue
    }
    foreach input [$inst getITerms] {
      if {[$input isInputSignal] && [$input getNet] ne "NULL"} {
        set kind [expr {$kind | [fanin_kind [$input getNet]]}]
      }
    }
  }
  set fanin_memo($net) $kind
  return $kind
}

# whether a net reaches an output port through logic
proc reaches_output {net} {
  global fanout_memo
  if {[info exists fanout_memo($net)]} {
    return $fanout_memo($net)
  }
  set fanout_memo($net) 0
  set found 0
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "OUTPUT"} {
      set found 1
    }
  }
  foreach iterm [$net getITerms] {
    if {$found} {
      break
    }
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    if {[regexp $::register_pattern [[$inst getMaster] getName]]} {
      continue
    }
    foreach output [$inst getITerms] {
      if {[$output isOutputSignal] && [$output getNet] ne "NULL" && [reaches_output [$output getNet]]} {
        set found 1
        break
      }
    }
  }
  set fanout_memo($net) $found
  return $found
}

# A hold buffer counts for the inputs when an input port lies behind it,
# else for the outputs when it reaches an output port, else it sits between
# registers. Input paths take the most padding, so a buffer that serves an
# input and a register is counted for the input.
interp recursionlimit {} 200000
set on_inputs 0
set on_outputs 0
set on_registers 0
foreach inst $hold_buffers {
  set in_net NULL
  set out_net NULL
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal]} {
      set in_net [$iterm getNet]
    } elseif {[$iterm isOutputSignal]} {
      set out_net [$iterm getNet]
    }
  }
  if {$in_net eq "NULL" || $out_net eq "NULL"} {
    error "hold buffer [$inst getName] is not connected"
  }
  if {[fanin_kind $in_net] & 1} {
    incr on_inputs
  } elseif {[reaches_output $out_net]} {
    incr on_outputs
  } else {
    incr on_registers
  }
}
puts $report "hold_buffers_inputs $on_inputs"
puts $report "hold_buffers_outputs $on_outputs"
puts $report "hold_buffers_registers $on_registers"

# Earliest and latest clock arrival at the flops over all corners, the
# insertion that the chip sees at the block's registers, and the same for the
# flops and the macros at each corner.
set flop_pins {}
set macro_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set master [[ord::get_db] findMaster [get_property [get_property $pin instance] ref_name]]
  if {$master eq "NULL"} {
    continue
  } elseif {[$master isBlock]} {
    lappend macro_pins $pin
  } else {
    lappend flop_pins $pin
  }
}
if {$flop_pins eq {} || $macro_pins eq {}} {
  error "no clock pin of a flop or a macro"
}
set early 1e30
set late -1e30
foreach pin $flop_pins {
  set early [expr {min($early, [get_property $pin arrival_min_rise])}]
  set late [expr {max($late, [get_property $pin arrival_max_rise])}]
}
puts $report [format "insertion_min %.1f" $early]
puts $report [format "insertion_max %.1f" $late]

# rising arrival at a clock pin at one corner, as the early and late times
proc clock_arrival {pin corner} {
  sta::redirect_string_begin
  report_arrival -scene $corner $pin
  set text [sta::redirect_string_end]
  if {![regexp {\(\S+ \^\) r ([-0-9.]+):([-0-9.]+)} $text -> early late]} {
    error "cannot read the clock arrival at [get_full_name $pin]: $text"
  }
  return [list $early $late]
}

foreach corner $::env(CORNERS) {
  foreach {kind pins} [list flop $flop_pins macro $macro_pins] {
    set early 1e30
    set late -1e30
    foreach pin $pins {
      lassign [clock_arrival $pin $corner] pin_early pin_late
      set early [expr {min($early, $pin_early)}]
      set late [expr {max($late, $pin_late)}]
    }
    puts $report [format "%s_insertion_min %s %.1f" $kind $corner $early]
    puts $report [format "%s_insertion_max %s %.1f" $kind $corner $late]
  }
}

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
