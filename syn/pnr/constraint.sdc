# Unit constraints at 575 MHz, shared by every layout run

set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports clk]

# The ports are timed against a virtual copy of the clock. A neighbouring
# unit's flops hang on the same clock tree, so the virtual clock carries a
# source latency equal to a typical insertion delay of a unit's tree (sd_loop
# measured 173 to 208 ps at the slow corner). Without it every port path is
# short by the whole insertion delay after CTS, and hold repair fills the
# inputs with delay buffers. A virtual clock's latency must be a source latency
# because the flow drops network latency once clocks are propagated.
set io_latency 200
create_clock -name io_clock -period $clk_period
set_clock_latency -source $io_latency [get_clocks io_clock]

# Each port gets a fifth of the period for the logic of the neighbouring unit.
# The minimum delay stands for the shortest launch from a neighbour's flop, so
# hold is checked at the ports at both corners.
set port_max [expr {0.20 * $clk_period}]
set port_min [expr {0.05 * $clk_period}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock io_clock $inputs
set_input_delay -min $port_min -clock io_clock $inputs
set_output_delay -max $port_max -clock io_clock [all_outputs]
set_output_delay -min $port_min -clock io_clock [all_outputs]

# Inside a unit rst_n is driven by the top's reset synchronizer flop, so it
# keeps its input delays above and recovery and removal are checked like setup
# and hold. Only the synchronizer's own input is asynchronous. It comes from
# outside the clock domain, and its release is resynchronized by the
# synchronizer's flops, so we cut the paths from it.
set async_reset [get_ports -quiet rst_async_n]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}
