[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_formal_union psc_pkg.sv psc_secded_pkg.sv psc_uf_pkg.sv psc_secded_enc.sv psc_secded_dec.sv psc_uf_pipe.sv psc_uf_union.sv psc_formal_union_inv.sv psc_formal_union.sv
prep -top psc_formal_union
async2sync

[files]
../../rtl/psc_pkg.sv
../../rtl/psc_secded_pkg.sv
../../rtl/psc_uf_pkg.sv
../../rtl/psc_secded_enc.sv
../../rtl/psc_secded_dec.sv
../../rtl/psc_uf_pipe.sv
../../rtl/psc_uf_union.sv
psc_formal_union_inv.sv
psc_formal_union.sv
