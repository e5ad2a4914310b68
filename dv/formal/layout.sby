[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_formal_layout psc_pkg.sv psc_layout_table.sv psc_formal_layout_inv.sv psc_formal_layout.sv
prep -top psc_formal_layout
async2sync

[files]
../../rtl/psc_pkg.sv
../../rtl/psc_layout_table.sv
psc_formal_layout_inv.sv
psc_formal_layout.sv
