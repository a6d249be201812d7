# Slow-corner timing of the synthesized netlist, data pins only
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*SS*nldm*.lib*] {
  if {![string match *SRAM* $lib]} {
    read_liberty $lib
  }
}
foreach macro {fakeram_256x128 fakeram_256x64 fakeram7_64x256 fakeregfile_128x64} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $::env(SD_NETLIST)
link_design sd_top
read_sdc $::env(SD_ROOT)/syn/constraint.sdc

report_checks -path_delay max -group_path_count 10 -format full_clock_expanded
puts "worst slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts "total negative slack [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
puts "cells [llength [get_cells -hierarchical *]]"
