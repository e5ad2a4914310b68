# Pescara-QEC timing constraints of one unit synthesized alone

# Clock of 480 MHz, in picoseconds
create_clock -name clk -period 2083 [get_ports clk_i]

# Port budgets, as at the top. A unit's reset input is the synchronized reset of the top, which
# leaves a register on a clock edge, so it takes the input budget and its recovery and removal
# checks are timed.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay 400 -clock clk $data_inputs
set_output_delay 400 -clock clk [all_outputs]
