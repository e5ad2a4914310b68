# Pescara-QEC timing constraints

# Clock of 480 MHz, in picoseconds
create_clock -name clk -period 2083 [get_ports clk_i]

# Port budgets
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay 400 -clock clk $data_inputs
set_output_delay 400 -clock clk [all_outputs]

# Before placement the reset tree is one unbuffered net to every register, so its recovery
# paths say nothing yet. Layout buffers the synchronized reset and times it there.
set_false_path -from [get_ports rst_ni]
set_false_path -through [get_nets rst_n]
