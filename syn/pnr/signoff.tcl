# Worst slack per corner and unrouted nets of the finished unit, read by check.py.
# The flow sources this after its final report, with the routed design and its
# extracted parasitics loaded.
set summary [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set paths_report $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths_report w]

# worst setup and hold path per corner, recovery and removal included
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $summary "$corner $check no paths"
      continue
    }
    set worst [lindex $paths 0]
    set slack [sta::format_time [$worst slack] 2]
    puts $summary "$corner $check $slack [get_full_name [$worst pin]]"
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -fields {slew cap fanout} >> $paths_report
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts $summary "unrouted net [$net getName]"
  }
}
puts $summary "unrouted $unrouted"
close $summary
