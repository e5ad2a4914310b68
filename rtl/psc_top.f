// Top level: package and wrappers, every unit, the top, then the checkers
psc_pkg.sv
psc_secded_pkg.sv
psc_uf_pkg.sv
psc_peel_pkg.sv
psc_frame_pkg.sv
psc_ram_sp.sv
psc_reset_sync.sv
psc_secded_enc.sv
psc_secded_dec.sv
psc_crc32.sv
psc_round_timer.sv
psc_link_pick.sv
psc_link_slots.sv
psc_link_scan.sv
psc_link_replay.sv
psc_link_buffer.sv
psc_link_frame.sv
psc_link_check.sv
psc_link_rx.sv
psc_cmd_check.sv
psc_layout_table.sv
psc_cmd_ctrl.sv
psc_store_bank.sv
psc_seam_store.sv
psc_win_store.sv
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
psc_seam_reader.sv
psc_seam_decoder.sv
psc_csr_counters.sv
psc_fault_log.sv
psc_health_csr.sv
psc_det_readout.sv
psc_det_row.sv
psc_det_share.sv
psc_det_seam.sv
psc_det_lane_form.sv
psc_det_lane.sv
psc_det_rebuild_form.sv
psc_det_rebuild.sv
psc_det_build.sv
psc_sched_deadline.sv
psc_sched_span.sv
psc_sched_cover.sv
psc_sched_rebuild_arb.sv
psc_sched_tile.sv
psc_sched_events.sv
psc_seam_rebuild.sv
psc_seam_sched_dispatch.sv
psc_seam_sched_record.sv
psc_seam_sched.sv
psc_win_sched.sv
psc_result_queue.sv
psc_frame_park.sv
psc_frame_hold.sv
psc_frame_merge.sv
psc_frame_intake.sv
psc_frame_state.sv
psc_frame_outcome.sv
psc_frame_out.sv
psc_event_merge.sv
psc_top.sv
psc_link_rx_checker.sv
psc_round_timer_checker.sv
psc_cmd_ctrl_checker.sv
psc_win_store_checker.sv
psc_seam_store_checker.sv
psc_seam_reader_checker.sv
psc_health_csr_checker.sv
psc_peel_checker.sv
psc_peel_walk_checker.sv
psc_uf_engine_checker.sv
psc_decode_bind.sv
psc_det_build_checker.sv
psc_win_sched_checker.sv
psc_sched_tile_checker.sv
psc_sched_span_checker.sv
psc_seam_sched_checker.sv
psc_sched_rebuild_arb_checker.sv
psc_frame_merge_checker.sv
psc_frame_intake_checker.sv
psc_frame_outcome_checker.sv
psc_frame_out_checker.sv
psc_top_checker.sv
psc_event_merge_checker.sv
