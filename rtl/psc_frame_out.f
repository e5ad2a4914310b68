// Frame and outcome unit
-F psc_common.f
psc_result_queue.sv
psc_frame_merge.sv
psc_frame_out.sv
psc_frame_merge_checker.sv
psc_frame_out_checker.sv
