// Window scheduler: package and wrappers, deadline tracker, tile, queues, scheduler, checker
-F psc_common.f
psc_sched_deadline.sv
psc_sched_tile.sv
psc_reg_fifo.sv
psc_sched_events.sv
psc_win_sched.sv
psc_win_sched_checker.sv
