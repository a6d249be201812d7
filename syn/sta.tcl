# Slow-corner timing of the synthesized netlist, data pins only
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*nldm*.lib*] {
  read_liberty $lib
}
foreach macro {fakeram_256x128 fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
               fakeram7_256x256 fakeram7_256x34} {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $::env(SD_NETLIST)
link_design [expr {[info exists ::env(SD_TOP)] ? $::env(SD_TOP) : "sd_top"}]
read_sdc $::env(SD_ROOT)/syn/constraint.sdc

# The reset tree is not built before placement, so recovery and removal
# checks are left to the layout run.
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout}
report_worst_slack -max -digits 1
report_tns -digits 1
puts "cells [llength [get_cells -hierarchical *]]"
puts "flops [llength [get_cells -hierarchical -filter {ref_name =~ *DFF*}]]"
puts "macros [llength [get_cells -hierarchical -filter {ref_name =~ fake*}]]"
