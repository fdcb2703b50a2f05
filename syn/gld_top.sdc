# Gilding-EVB timing constraints, for the top level and for each unit laid out alone

set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# The neighbouring logic (link PHY, timing receiver, serializer, APB master, or
# another unit of this block) gets 2.5 ns of each cycle, so an input arrives at
# most 2.5 ns after the edge and an output must be valid 2.5 ns before the
# next one. That logic holds its outputs for at least 0.5 ns after the edge,
# so an input changes no earlier than 0.5 ns. It also needs 0.5 ns of hold on
# what we send it. The hold check at an output asks for an arrival at or after
# minus the minimum output delay, so that delay is the negative of the hold.
set port_delay_max 2.5
set port_hold_in 0.5
set port_hold_out 0.5

set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_delay_max -clock clk $timed_inputs
set_input_delay -min $port_hold_in -clock clk $timed_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min [expr {-$port_hold_out}] -clock clk [all_outputs]

# Resets
# rst_n keeps the port budget. At the top level it reaches only the two flops
# of the reset synchronizer, and a unit laid out alone gets it from that
# synchronizer, so in both cases its release is a timed event. Before placement
# the synchronized reset is one unbuffered net to every register and its
# recovery check says nothing, so synthesis sets before_placement and we time
# data pins only. The layout flow buffers the net during placement and times
# recovery and removal from then on.
if {[info exists before_placement] && $before_placement} {
  set_false_path -to [all_registers -async_pins]
}
