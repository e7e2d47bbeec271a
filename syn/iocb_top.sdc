# ASAP7 time is in picoseconds.
set clk_name clk
set clk_port_name clk
set clk_period 2222

# CLOCK
# A unit without a clock port (the address map) is timed from a virtual
# clock of the same period, so its port budgets stay the same.
set clk_port [get_ports -quiet $clk_port_name]
if {[llength $clk_port] > 0} {
  create_clock -name $clk_name -period $clk_period $clk_port
} else {
  create_clock -name $clk_name -period $clk_period
}

# INTERFACE BUDGETS
# The minimum input delay is the earliest time at which a flop of another
# unit can change the input, and reset is launched by a flop like the data.
# That flop sits behind its own clock tree. The units are to be assembled
# under one balanced tree, so the launching tree is taken to be as deep as
# the capturing unit's own: the delay is the earliest WC insertion delay of
# the unit's tree (UNIT_CLOCK_TREE_LATENCY, set per unit in syn/config.mk)
# plus 50 ps of clock-to-output time. A clock latency on the real clock would
# not do this, because it delays the capturing flops by the same amount.
set tree_latency 100
if {[info exists ::env(UNIT_CLOCK_TREE_LATENCY)]} {
  set tree_latency $::env(UNIT_CLOCK_TREE_LATENCY)
}
set min_input_delay [expr {$tree_latency + 50}]

# The figure is a WC one and holds at BC too, where the trees are about half
# as deep. The BC hold check of the inputs is therefore looser than under one
# tree by about half the insertion delay, and the assembled block must be
# checked again at BC.
set_input_delay -clock $clk_name -max 600 [all_inputs -no_clocks]
set_input_delay -clock $clk_name -min $min_input_delay [all_inputs -no_clocks]
set_output_delay -clock $clk_name -max 600 [all_outputs]
set_output_delay -clock $clk_name -min 50 [all_outputs]

# RESET
# The reset net is unbuffered in the synthesized netlist, so its fanout of
# every control flop would dominate the synthesis report. The synthesis
# report sets RESET_UNTIMED and leaves it out. Layout buffers the net and
# times it like the other inputs.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0 && [info exists ::env(RESET_UNTIMED)]} {
  set_false_path -from $reset_port
}
