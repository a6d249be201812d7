# Sign-off figures of a finished unit for check.py

# The flow sources this after its final report, with the routed design and its
# extracted parasitics loaded. The unrouted count is written last, and check.py
# takes a report without it as cut short, so an error here fails the run.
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

# Paths that are not timed have no slack to report, so unclocked registers,
# ports without a delay and combinational loops fail the run. check_setup
# returns 0 and prints its warnings when it finds any. Its unconstrained
# endpoint check is left out, because it also lists pins driven by constants.
# A clean result is written too, so that check.py can tell it from a report
# of an older script that never ran the check.
sta::redirect_string_begin
set timed [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -multiple_clock -loops -generated_clocks]
set warnings [sta::redirect_string_end]
if {$timed} {
  puts $summary "check_setup clean"
} else {
  set lines {}
  foreach line [split $warnings "\n"] {
    if {[string trim $line] ne ""} {
      lappend lines [string trim $line]
    }
  }
  if {[llength $lines] == 0} {
    set lines [list "found problems and printed none"]
  }
  foreach line $lines {
    puts $summary "check_setup $line"
  }
}

# Drivers with loads and no extracted parasitics. STA times such a net as if
# it had no wire at all, so a net missing from the SPEF would pass optimistic.
# Clock tree dummy loads drive nothing and are left out.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set section ""
set missing {}
foreach line [split $annotation "\n"] {
  if {[regexp {^Found \d+ (unannotated|partially unannotated) drivers\.$} $line -> section]} {
    continue
  }
  set name [string trim $line]
  if {$name eq ""} {
    continue
  }
  if {$section eq ""} {
    error "signoff.tcl: unparsed parasitic annotation line: $line"
  }
  if {[get_pins -quiet $name] ne ""} {
    set net [get_nets -quiet -of_objects [get_pins $name]]
  } elseif {[get_ports -quiet $name] ne ""} {
    set net [get_nets -quiet $name]
  } else {
    error "signoff.tcl: no driver $name"
  }
  set loads 0
  if {$net ne ""} {
    set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
    incr loads [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]
  }
  if {$section eq "partially unannotated" || $loads > 0} {
    lappend missing $name
    puts $summary "no parasitics at $name"
  }
}
puts $summary "no parasitics [llength $missing]"

# Nets with two or more pins and no wire. Clock and reset nets count too,
# only the power grid is routed as special wires.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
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
