// Link receiver
-F psc_common.f
psc_crc32.sv
psc_reg_fifo_core.sv
psc_reg_fifo.sv
psc_round_timer.sv
psc_link_pick.sv
psc_link_slots.sv
psc_link_scan.sv
psc_link_replay.sv
psc_link_buffer.sv
psc_link_frame.sv
psc_link_check.sv
psc_link_rx.sv
psc_link_rx_checker.sv
psc_round_timer_checker.sv
