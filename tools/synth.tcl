# Settings come from the Makefile: SYNTH_TOP, SYNTH_DIR, SYNTH_LIST, SYNTH_PARAMS,
# SYNTH_SDC, SYNTH_LIBS, SYNTH_DONT_USE and THREADS.
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_DIR)

# sources from a file list whose paths count from its own folder
proc read_list {list} {
  set folder [file dirname $list]
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    } elseif {[string match "+incdir+*" $line]} {
      read_rtl -include [file join $folder [string range $line 8 end]]
    } elseif {[string match "-F *" $line] || [string match "-f *" $line]} {
      read_list [file join $folder [string trim [string range $line 3 end]]]
    } else {
      read_rtl [file join $folder $line]
    }
  }
  close $handle
}

set_thread_count $::env(THREADS)
set_flatten_separator /
set_design_rules -same_polarity
read_liberty -dont_use $::env(SYNTH_DONT_USE) $::env(SYNTH_LIBS)
foreach parameter $::env(SYNTH_PARAMS) {
  read_rtl -parameter $parameter
}
read_rtl -top $top -define FER_NO_ASSERT
read_list $::env(SYNTH_LIST)
link_design $top
read_sdc $::env(SYNTH_SDC)

synthesize -stages $out/stages
write_netlist $out/$top.v

# summary
report_results
set area 0.0
set macros 0
set cells [get_cells *]
foreach cell $cells {
  set lib_cell [get_lib_cells -of_objects $cell]
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match "fakeregfile*" [get_property $cell ref_name]]} {
    incr macros
  }
}
set summary [open $out/summary.txt w]
puts $summary "cells [llength $cells]"
puts $summary "macros $macros"
puts $summary "area [format %.1f $area]"
puts $summary "worst_setup_slack [format %.1f [worst_slack -max]]"

# input ports grouped by bus name, each with the worst slack of its paths
set inputs {}
foreach port [all_inputs -no_clocks] {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" group
  dict lappend inputs $group $port
}
foreach group [lsort [dict keys $inputs]] {
  set worst 1e30
  foreach port [dict get $inputs $group] {
    set slack [get_property $port slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  if {$worst >= 1e29} {
    puts $summary "input_slack $group untimed"
  } else {
    puts $summary "input_slack $group [format %.1f $worst]"
  }
}
close $summary

# worst paths by unit, taken from the flattened register names
set units {}
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  if {[string first / $name] > 0} {
    dict incr units [lindex [split $name /] 0]
  }
}
puts "=== unit (whole design)"
report_checks -path_count 1
foreach unit [lsort [dict keys $units]] {
  puts "=== unit $unit ([dict get $units $unit] registers)"
  report_checks -to [get_cells $unit/*] -path_count 5 -format end
  report_checks -to [get_cells $unit/*] -path_count 1
}

# worst path from each input port group
foreach group [lsort [dict keys $inputs]] {
  puts "=== input $group ([llength [dict get $inputs $group]] ports)"
  report_checks -from [dict get $inputs $group] -path_count 1
}
puts "=== end"
