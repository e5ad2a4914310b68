// Link receiver
-F psc_common.f
psc_crc32.sv
psc_round_timer.sv
psc_link_replay.sv
psc_link_buffer.sv
psc_link_rx.sv
psc_link_rx_checker.sv
