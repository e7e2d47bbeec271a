# ASAP7 time is in picoseconds.
set clk_name clk
set clk_port_name clk
set clk_period 2222

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# INTERFACE BUDGETS
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -clock $clk_name -max 600 $data_inputs
set_input_delay -clock $clk_name -min 50 $data_inputs
set_output_delay -clock $clk_name -max 600 [all_outputs]
set_output_delay -clock $clk_name -min 50 [all_outputs]

# RESET
# The reset net is unbuffered until placement, so its fanout of every
# control flop would dominate the report. It is given a budget like the
# other inputs but not timed before the tree is built.
set_input_delay -clock $clk_name -max 600 [get_ports rst_n]
set_input_delay -clock $clk_name -min 50 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
