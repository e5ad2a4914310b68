// Checker binding of the decode core

// Simulation only: synthesis reads the decode core without its checker
`ifndef SYNTHESIS
bind psc_tile_decoder psc_uf_engine_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_valid(sched_dec_job_valid_i),
    .job_ready(sched_dec_job_ready_o),
    .store_req_valid(dec_store_req_valid_o),
    .store_req_ready(store_dec_req_ready_i),
    .store_req(dec_store_req_o),
    .store_rsp_valid(store_dec_rsp_valid_i),
    .done_valid(dec_sched_done_valid_o),
    .done_ready(sched_dec_done_ready_i),
    .done(dec_sched_done_o),
    .commit_valid(dec_commit_valid_o),
    .commit_ready(commit_dec_ready_i),
    .commit(dec_commit_o),
    .trace_valid(dec_trace_valid_o),
    .trace_ready(trace_dec_ready_i),
    .trace(dec_trace_o),
    .carry(dec_carry_o),
    .seam_xor_valid(dec_seam_xor_valid_o),
    .seam_xor_ready(seam_dec_xor_ready_i),
    .seam_xor(dec_seam_xor_o),
    .status_valid(status_valid),
    .status(status),
    .peel_start(peel_start),
    .peel_abort(peel_abort),
    .peel_done(peel_done),
    .peel_uncorrectable(peel_uncorrectable),
    .peel_req_valid(req_valid),
    .peel_req_we(req_we),
    .peel_req_addr(req_addr),
    .defect_valid(defect_valid),
    .defect_ready(defect_ready),
    .defect_node(defect_node),
    .defect_end(defect_end),
    .phase({u_engine.g_graph[1].u_graph.phase_q, u_engine.g_graph[0].u_graph.phase_q}),
    .table_req({u_engine.g_graph[1].u_graph.table_req_o, u_engine.g_graph[0].u_graph.table_req_o}),
    .table_we({u_engine.g_graph[1].u_graph.table_we_o, u_engine.g_graph[0].u_graph.table_we_o}),
    .table_addr({
      u_engine.g_graph[1].u_graph.table_addr_o, u_engine.g_graph[0].u_graph.table_addr_o
    }),
    .table_wdata({
      u_engine.g_graph[1].u_graph.table_wdata_o, u_engine.g_graph[0].u_graph.table_wdata_o
    }),
    .touch_valid({
      u_engine.g_graph[1].u_graph.touch_valid, u_engine.g_graph[0].u_graph.touch_valid
    }),
    .touch_addr({u_engine.g_graph[1].u_graph.touch_addr, u_engine.g_graph[0].u_graph.touch_addr}),
    .touched_overflow({
      u_engine.g_graph[1].u_graph.touched_overflow, u_engine.g_graph[0].u_graph.touched_overflow
    }),
    .touched_req({
      u_engine.g_graph[1].u_graph.u_clear.u_touched.req_i,
      u_engine.g_graph[0].u_graph.u_clear.u_touched.req_i
    }),
    .touched_addr({
      u_engine.g_graph[1].u_graph.u_clear.u_touched.addr_i,
      u_engine.g_graph[0].u_graph.u_clear.u_touched.addr_i
    }),
    .touched_we({
      u_engine.g_graph[1].u_graph.u_clear.u_touched.we_i,
      u_engine.g_graph[0].u_graph.u_clear.u_touched.we_i
    }),
    .det_req({
      u_engine.g_graph[1].u_graph.u_defects.u_words.req_i,
      u_engine.g_graph[0].u_graph.u_defects.u_words.req_i
    }),
    .det_we({
      u_engine.g_graph[1].u_graph.u_defects.u_words.we_i,
      u_engine.g_graph[0].u_graph.u_defects.u_words.we_i
    }),
    .det_addr({
      u_engine.g_graph[1].u_graph.u_defects.u_words.addr_i,
      u_engine.g_graph[0].u_graph.u_defects.u_words.addr_i
    }),
    .det_uncorrectable({
      u_engine.g_graph[1].u_graph.defects_uncorrectable,
      u_engine.g_graph[0].u_graph.defects_uncorrectable
    }),
    .engine_stop(u_engine.stop),
    .result_valid({
      u_engine.g_graph[1].u_graph.result_valid, u_engine.g_graph[0].u_graph.result_valid
    }),
    .result_op({u_engine.g_graph[1].u_graph.result_op, u_engine.g_graph[0].u_graph.result_op}),
    .issue_valid({
      u_engine.g_graph[1].u_graph.issue_valid, u_engine.g_graph[0].u_graph.issue_valid
    }),
    .issue_op({u_engine.g_graph[1].u_graph.issue_op, u_engine.g_graph[0].u_graph.issue_op}),
    .issue_reads({
      u_engine.g_graph[1].u_graph.issue_reads, u_engine.g_graph[0].u_graph.issue_reads
    }),
    .union_op_valid({
      u_engine.g_graph[1].u_graph.union_op_valid, u_engine.g_graph[0].u_graph.union_op_valid
    }),
    .union_op({u_engine.g_graph[1].u_graph.union_op, u_engine.g_graph[0].u_graph.union_op}),
    .port_free({u_engine.g_graph[1].u_graph.port_free, u_engine.g_graph[0].u_graph.port_free}),
    .list_words({
      u_engine.g_graph[1].u_graph.u_queue.words_q, u_engine.g_graph[0].u_graph.u_queue.words_q
    }),
    .parked_words({
      u_engine.g_graph[1].u_graph.u_parked.words_q, u_engine.g_graph[0].u_graph.u_parked.words_q
    }),
    .list_push({u_engine.g_graph[1].u_graph.list_push, u_engine.g_graph[0].u_graph.list_push}),
    .list_space({u_engine.g_graph[1].u_graph.list_space, u_engine.g_graph[0].u_graph.list_space}),
    .park_push({u_engine.g_graph[1].u_graph.park_push, u_engine.g_graph[0].u_graph.park_push}),
    .parked_space({
      u_engine.g_graph[1].u_graph.parked_space, u_engine.g_graph[0].u_graph.parked_space
    }),
    .fused_push({u_engine.g_graph[1].u_graph.fused_valid, u_engine.g_graph[0].u_graph.fused_valid}),
    .fused_count({
      u_engine.g_graph[1].u_graph.fused_count, u_engine.g_graph[0].u_graph.fused_count
    }),
    .odd_count({u_engine.g_graph[1].u_graph.odd_count_q, u_engine.g_graph[0].u_graph.odd_count_q})
);

`endif
