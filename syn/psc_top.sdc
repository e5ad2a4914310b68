# Pescara-QEC timing constraints

# Clock of 480 MHz, in picoseconds
create_clock -name clk -period 2083 [get_ports clk_i]

# Port groups
set link_inputs [get_ports {syn_tvalid_i syn_tdata_i* syn_tlast_i replay_tready_i}]
set link_outputs [get_ports {syn_tready_o replay_tvalid_o replay_tdata_o*}]
set control_inputs [get_ports {cmd_tvalid_i cmd_tdata_i* res_tready_i csr_*_i*}]
set control_outputs [get_ports {cmd_tready_o res_tvalid_o res_tdata_o* csr_*_o*}]
set hold_output [get_ports hold_logical_clock_o]

# Maximum delays: the neighbouring block's register and the wire to our first register take
# a fifth of the period on each side. The readout front end sits next to the block, the control
# processor further away on the same clock, so its budget is larger.
set_input_delay -max 400 -clock clk $link_inputs
set_output_delay -max 400 -clock clk $link_outputs
set_input_delay -max 500 -clock clk $control_inputs
set_output_delay -max 500 -clock clk $control_outputs
set_output_delay -max 500 -clock clk $hold_output

# Minimum delays: a neighbouring register's fastest clock-to-output time with no wire, so that
# hold is checked against the earliest change of an input
set_input_delay -min 20 -clock clk $link_inputs
set_input_delay -min 20 -clock clk $control_inputs

# The capturing register outside needs its hold time after the edge
set_output_delay -min -15 -clock clk $link_outputs
set_output_delay -min -15 -clock clk $control_outputs
set_output_delay -min -15 -clock clk $hold_output

# The reset input enters only the asynchronous clear of the reset synchronizer, whose output
# is released on a clock edge. The synchronized reset is a timed path, so its recovery and
# removal checks at every register stay in force.
set_false_path -from [get_ports rst_ni]
