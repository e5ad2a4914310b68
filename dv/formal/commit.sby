[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_formal_commit psc_pkg.sv psc_reg_fifo_core.sv psc_reg_fifo.sv psc_sched_cover.sv psc_sched_deadline.sv psc_sched_span.sv psc_sched_tile.sv psc_formal_commit_inv.sv psc_formal_commit.sv
prep -top psc_formal_commit
async2sync

[files]
../../rtl/psc_pkg.sv
../../rtl/psc_reg_fifo_core.sv
../../rtl/psc_reg_fifo.sv
../../rtl/psc_sched_cover.sv
../../rtl/psc_sched_deadline.sv
../../rtl/psc_sched_span.sv
../../rtl/psc_sched_tile.sv
psc_formal_commit_inv.sv
psc_formal_commit.sv
