# Pescara-QEC timing constraints of one unit synthesized alone

# Clock of 480 MHz, in picoseconds
create_clock -name clk -period 2083 [get_ports clk_i]

# Port budgets, as at the top
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay 400 -clock clk $data_inputs
set_output_delay 400 -clock clk [all_outputs]

# A unit has no synchronized reset net; its reset input is false until layout buffers it
set_false_path -from [get_ports rst_ni]
