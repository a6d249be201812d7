# Cell functions from the ASAP7 Liberty in place of the cell models
yosys -import

foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_SS*nldm*.lib*] {
  read_liberty -ignore_miss_func $lib
}

# RAM macros stay black boxes and are simulated with the fake models
foreach model [glob -nocomplain $::env(SD_ROOT)/dv/netlist/fake*.v] {
  read_verilog -lib $model
}

read_verilog $::env(NETLIST_IN)
hierarchy -check -top $::env(NETLIST_TOP)
flatten
opt_clean -purge
write_verilog -noattr $::env(NETLIST_OUT)
