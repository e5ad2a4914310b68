# Pescara-QEC timing constraints of one unit alone

# Clock of 480 MHz, in picoseconds
create_clock -name clk -period 2083 [get_ports clk_i]

# Every input but the clock, the reset included. A unit's reset input is the synchronized reset
# of the top, which leaves a register on a clock edge, so it takes the input budget and its
# recovery and removal checks are timed.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# Maximum delays: the other unit's register and the wire to ours take a fifth of the period on
# each side, the budget of the link ports at the top and tighter than that of its control ports
set_input_delay -max 400 -clock clk $data_inputs
set_output_delay -max 400 -clock clk [all_outputs]

# Minimum delays as at the top: the other unit's fastest clock-to-output time with no wire, and
# the hold time of its capturing register
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -min -15 -clock clk [all_outputs]
