// Decode core file list
psc_pkg.sv
psc_secded_pkg.sv
psc_uf_pkg.sv
psc_peel_pkg.sv
psc_ram_sp.sv
psc_secded_enc.sv
psc_secded_dec.sv
psc_adj_gen.sv
psc_seam_adj.sv
psc_adj_select.sv
psc_uf_pipe.sv
psc_uf_queue.sv
psc_uf_union.sv
psc_uf_defects.sv
psc_uf_expand.sv
psc_uf_clear.sv
psc_uf_reader.sv
psc_uf_graph.sv
psc_uf_engine.sv
psc_reg_fifo_core.sv
psc_reg_fifo.sv
psc_peel_queue.sv
psc_peel_walk.sv
psc_peel_pop.sv
psc_peel.sv
psc_tile_decoder.sv
psc_peel_checker.sv
psc_peel_walk_checker.sv
psc_uf_engine_checker.sv
psc_decode_bind.sv
