[options]
mode bmc
depth 80

[engines]
abc bmc3

[script]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_formal_uf psc_pkg.sv psc_secded_pkg.sv psc_uf_pkg.sv psc_ram_sp.sv psc_secded_enc.sv psc_secded_dec.sv psc_adj_gen.sv psc_seam_adj.sv psc_adj_select.sv psc_uf_pipe.sv psc_uf_queue.sv psc_uf_union.sv psc_uf_defects.sv psc_uf_expand.sv psc_uf_clear.sv psc_uf_reader.sv psc_uf_graph.sv psc_uf_engine.sv psc_reg_fifo_core.sv psc_reg_fifo.sv psc_formal_uf_inv.sv psc_formal_uf.sv
prep -top psc_formal_uf
async2sync
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/psc_pkg.sv
../../rtl/psc_secded_pkg.sv
../../rtl/psc_uf_pkg.sv
../../rtl/psc_ram_sp.sv
../../rtl/psc_secded_enc.sv
../../rtl/psc_secded_dec.sv
../../rtl/psc_adj_gen.sv
../../rtl/psc_seam_adj.sv
../../rtl/psc_adj_select.sv
../../rtl/psc_uf_pipe.sv
../../rtl/psc_uf_queue.sv
../../rtl/psc_uf_union.sv
../../rtl/psc_uf_defects.sv
../../rtl/psc_uf_expand.sv
../../rtl/psc_uf_clear.sv
../../rtl/psc_uf_reader.sv
../../rtl/psc_uf_graph.sv
../../rtl/psc_uf_engine.sv
../../rtl/psc_reg_fifo_core.sv
../../rtl/psc_reg_fifo.sv
psc_formal_uf_inv.sv
psc_formal_uf.sv
