// Window scheduler: package and wrappers, deadline tracker, span planner, tile, queues, seam windows, scheduler, checker
-F psc_common.f
psc_sched_deadline.sv
psc_sched_span.sv
psc_sched_cover.sv
psc_sched_rebuild_arb.sv
psc_sched_tile.sv
psc_reg_fifo_core.sv
psc_reg_fifo.sv
psc_sched_events.sv
psc_seam_rebuild.sv
psc_seam_sched_dispatch.sv
psc_seam_sched_record.sv
psc_seam_sched.sv
psc_win_sched.sv
psc_win_sched_checker.sv
psc_sched_tile_checker.sv
psc_sched_span_checker.sv
psc_seam_sched_checker.sv
psc_sched_rebuild_arb_checker.sv
