// Frame and outcome unit
-F psc_common.f
psc_frame_pkg.sv
psc_reg_fifo_core.sv
psc_reg_fifo.sv
psc_result_queue.sv
psc_frame_park.sv
psc_frame_hold.sv
psc_frame_merge.sv
psc_frame_intake.sv
psc_frame_state.sv
psc_frame_outcome.sv
psc_frame_out.sv
psc_frame_merge_checker.sv
psc_frame_intake_checker.sv
psc_frame_outcome_checker.sv
psc_frame_out_checker.sv
