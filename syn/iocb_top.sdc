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
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports -quiet rst_n]]

# The minimum input delay covers the clock tree of the launching unit as well
# as its clock-to-output time. Every unit input comes from a flop of another
# unit behind a tree of about the same insertion delay, while the delay is
# taken from the ideal edge here and the capturing flops see their own tree.
# With 50 ps, hold repair at the clock tree step ran out of buffers on the
# front end and the fabric port.
set_input_delay -clock $clk_name -max 600 $data_inputs
set_input_delay -clock $clk_name -min 150 $data_inputs
set_output_delay -clock $clk_name -max 600 [all_outputs]
set_output_delay -clock $clk_name -min 50 [all_outputs]

# RESET
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_input_delay -clock $clk_name -max 600 $reset_port
  set_input_delay -clock $clk_name -min 50 $reset_port

  # The reset net is unbuffered in the synthesized netlist, so its fanout of
  # every control flop would dominate the synthesis report. The synthesis
  # report sets RESET_UNTIMED and leaves it out. Layout buffers the net and
  # times it like the other inputs.
  if {[info exists ::env(RESET_UNTIMED)]} {
    set_false_path -from $reset_port
  }
}
