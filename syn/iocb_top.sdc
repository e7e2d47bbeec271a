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
# Every port delay is taken from the clock arrival at one flop of this unit,
# the first by name, not from the ideal edge. A unit input is launched, and a
# unit output captured, by a flop of another unit behind a clock tree, and the
# units are to be assembled under one balanced tree, so that flop is clocked
# about when this unit's own flops are. The reference follows the unit's tree
# at WC and at BC alike, and the other flops differ from it by the skew of
# the tree, which hold repair covers. Skew between the trees of two units is
# not seen here, so the assembly must keep it small. Before the clock tree is
# built the arrival is the ideal edge.
set reference_flops {}
foreach cell [all_registers -edge_triggered -cells] {
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend reference_flops [get_full_name $cell]
  }
}
set port_reference {}
if {[llength $reference_flops] > 0 && [llength $clk_port] > 0} {
  set port_reference [list -reference_pin [get_pins [lindex [lsort $reference_flops] 0]/CLK]]
}

# Ports that reach the block pins keep the block budget of 600 ps in and
# out. The other ports take the budgets that syn/interunit.tcl derives from
# the units-kept mid netlist, so that the two units on a path between units
# leave each other at least the wire and skew allowance. A unit input assumes
# its data holds until 50 ps after the edge, the clock-to-output time of the
# launching flop and its buffer, a little under that of the library's flops
# at BC. Every unit output must therefore hold until 50 ps after the edge,
# which OpenSTA writes as a minimum output delay of -50 ps. Reset is launched
# by a flop like the data and gets the same delays.
set inputs [all_inputs -no_clocks]
set_input_delay -clock $clk_name {*}$port_reference -max 600 $inputs
set_output_delay -clock $clk_name {*}$port_reference -max 600 [all_outputs]

# UNIT BUDGETS
# A port that the unit no longer has is skipped, so that a unit whose RTL
# has changed since the budgets were made can still be synthesized.
set repo_dir [expr {[info exists ::env(REPO_DIR)] ? $::env(REPO_DIR) : "[file dirname [info script]]/.."}]
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : [current_design]}]
set budget_file $repo_dir/syn/budgets/$design.sdc
if {[file exists $budget_file]} {
  source $budget_file
  foreach {delay ports} $input_budgets {
    set found [get_ports -quiet $ports]
    if {[llength $found] > 0} {
      set_input_delay -clock $clk_name {*}$port_reference -max $delay $found
    }
  }
  foreach {delay ports} $output_budgets {
    set found [get_ports -quiet $ports]
    if {[llength $found] > 0} {
      set_output_delay -clock $clk_name {*}$port_reference -max $delay $found
    }
  }
}

set_input_delay -clock $clk_name {*}$port_reference -min 50 -add_delay $inputs
set_output_delay -clock $clk_name {*}$port_reference -min -50 -add_delay [all_outputs]

# WIRING BETWEEN UNITS
# Every port stands for a net of 100 um between units, 17.3 fF of wire and
# one gate input, driven by the buffer the flow puts on a port.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 18 [all_outputs]

# RESET
# The reset net is unbuffered in the synthesized netlist, so its fanout of
# every control flop would dominate the synthesis report. The synthesis
# report sets RESET_UNTIMED and leaves it out. Layout buffers the net and
# times it like the other inputs.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0 && [info exists ::env(RESET_UNTIMED)]} {
  set_false_path -from $reset_port
}
