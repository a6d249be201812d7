# Unit constraints at 575 MHz, shared by every layout run

set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports clk]

# A neighbouring unit's flops hang on the same clock tree as this unit's own,
# so every port is timed against the clock as it arrives at one of the unit's
# flops (the reference pin). Before CTS that arrival is the ideal edge. After
# CTS it is the unit's own insertion delay at each corner, so the port budgets
# hold at WC and BC alike. Any flop will do, because a unit's tree keeps its
# sinks within the skew of each other.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq {}} {
  error "constraint.sdc: no flop clock pin to time the ports against"
}

# Setup: each port gets a fifth of the period for the logic of the
# neighbouring unit.
# Hold: the two sides of a unit boundary must not both claim delay that the
# path has once. An output is only required to change after the clock edge
# and an input may change at the edge, so both minimum delays are 0. The
# receiving unit then repairs its own hold time, and the sender's clock-to-Q
# delay is left as margin for skew between the units' trees.
set port_max [expr {0.20 * $clk_period}]
set port_min 0

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock core_clock -reference_pin $reference_pin $inputs
set_input_delay -min $port_min -clock core_clock -reference_pin $reference_pin $inputs
set_output_delay -max $port_max -clock core_clock -reference_pin $reference_pin [all_outputs]
set_output_delay -min $port_min -clock core_clock -reference_pin $reference_pin [all_outputs]

# Inside a unit rst_n is driven by the top's reset synchronizer flop, so it
# keeps its input delays above and recovery and removal are checked like setup
# and hold. Only the synchronizer's own input is asynchronous. It comes from
# outside the clock domain, and its release is resynchronized by the
# synchronizer's flops, so we cut the paths from it.
set async_reset [get_ports -quiet rst_async_n]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}
