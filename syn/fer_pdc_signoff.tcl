source [file join [file dirname [info script]] signoff.tcl]

# worst recovery and removal slack of the reset at the flops, per corner
set report [open $::env(REPORTS_DIR)/6_signoff.rpt a]
foreach corner $::env(CORNERS) {
  foreach {check path} {recovery max removal min} {
    set worst {}
    foreach path_end [find_timing_paths -path_delay $path -corner $corner \
        -group_path_count 1 -path_group asynchronous] {
      if {[$path_end check_role] ne $check} {
        error "the worst asynchronous $path path at $corner is a [$path_end check_role] check"
      }
      set worst [sta::time_sta_ui [$path_end slack]]
    }
    if {$worst eq {}} {
      error "no $check check of the reset at $corner"
    }
    puts $report [format "%s_worst_slack %s %.1f" $check $corner $worst]
  }
}
close $report
