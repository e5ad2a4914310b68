[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_formal_frame psc_pkg.sv psc_secded_pkg.sv psc_ram_sp.sv psc_frame_pkg.sv psc_reg_fifo_core.sv psc_reg_fifo.sv psc_frame_park.sv psc_frame_hold.sv psc_result_queue.sv psc_frame_merge.sv psc_frame_intake.sv psc_frame_state.sv psc_frame_outcome.sv psc_frame_out.sv psc_formal_frame_inv.sv psc_formal_hold_inv.sv psc_formal_frame.sv
prep -top psc_formal_frame
async2sync

[files]
../../rtl/psc_pkg.sv
../../rtl/psc_secded_pkg.sv
../../rtl/psc_ram_sp.sv
../../rtl/psc_frame_pkg.sv
../../rtl/psc_reg_fifo_core.sv
../../rtl/psc_reg_fifo.sv
../../rtl/psc_frame_park.sv
../../rtl/psc_frame_hold.sv
../../rtl/psc_result_queue.sv
../../rtl/psc_frame_merge.sv
../../rtl/psc_frame_intake.sv
../../rtl/psc_frame_state.sv
../../rtl/psc_frame_outcome.sv
../../rtl/psc_frame_out.sv
psc_formal_frame_inv.sv
psc_formal_hold_inv.sv
psc_formal_frame.sv
