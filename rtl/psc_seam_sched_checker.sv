// Seam window scheduler checker

module psc_seam_sched_checker
  import psc_pkg::*;
#(
    parameter int unsigned ENTRIES      = 8,
    parameter int unsigned RESULT_DEPTH = 4,
    parameter int unsigned FAULT_DEPTH  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Seam decoder handshakes
    input logic        [NUM_SEAM_ENGINES-1:0] sched_seam_job_valid_o,
    input logic        [NUM_SEAM_ENGINES-1:0] seam_sched_job_ready_i,
    input seam_job_t   [NUM_SEAM_ENGINES-1:0] sched_seam_job_o,
    input logic        [NUM_SEAM_ENGINES-1:0] sched_seam_abort_o,
    input logic        [NUM_SEAM_ENGINES-1:0] seam_sched_done_valid_i,
    input logic        [NUM_SEAM_ENGINES-1:0] sched_seam_done_ready_o,
    input logic        [NUM_SEAM_ENGINES-1:0] seam_sched_commit_valid_i,
    input seam_carry_t [NUM_SEAM_ENGINES-1:0] seam_sched_carry_i,

    // Result stream
    input logic         sched_frame_seam_valid_o,
    input logic         frame_sched_seam_ready_i,
    input seam_result_t sched_frame_seam_o,

    // Current round, accepted MERGEs and built rounds
    input round_t link_sched_round_i,
    input logic merge_seam_valid_i,
    input tile_t merge_seam_tile_a_i,
    input tile_t merge_seam_tile_b_i,
    input round_t merge_seam_start_i,
    input logic [MERGE_LEN_W-1:0] merge_seam_length_i,
    input logic [NUM_TILES-1:0] build_sched_built_valid_i,
    input built_round_t [NUM_TILES-1:0] build_sched_built_i,

    // Internal state
    input logic [NUM_TILES-1:0] start_due,
    input logic [NUM_TILES-1:0] start_pending_q,
    input round_t [NUM_TILES-1:0] start_merge_start,
    input logic [NUM_SEAM_ENGINES-1:0] busy_q,
    input logic [NUM_SEAM_ENGINES-1:0] offer_q,
    input logic [NUM_SEAM_ENGINES-1:0][$clog2(ENTRIES)-1:0] flight_entry_q,
    input logic [NUM_SEAM_ENGINES-1:0][ENTRIES-1:0] pick_grant,
    input logic [ENTRIES-1:0] valid_q,
    input logic [ENTRIES-1:0][ENTRIES-1:0] older_q,
    input logic [ENTRIES-1:0][NUM_TILES-1:0] tiles_q,
    input tile_t [ENTRIES-1:0] entry_owner,
    input tile_t [ENTRIES-1:0] entry_partner,
    input logic result_push_q,
    input logic fault_push_q,
    input logic [$clog2(RESULT_DEPTH+1)-1:0] result_count,
    input logic [$clog2(FAULT_DEPTH+1)-1:0] fault_count,

    // Rebuilds of tile rows
    input logic [ENTRIES-1:0] dispatch,
    input logic [ENTRIES-1:0] rebuild_busy,
    input logic [ENTRIES-1:0] tile_busy,
    input logic [NUM_TILES-1:0] seam_arb_rebuild_valid_o,
    input logic [NUM_TILES-1:0] arb_seam_rebuild_grant_i,
    input logic end_rebuild,
    input seam_row_error_t end_row_error,
    input logic [ENTRIES-1:0][1:0] rebuild_need_q,
    input logic [ENTRIES-1:0] change,
    input logic [NUM_TILES-1:0][$clog2(ENTRIES)-1:0] request_entry,
    input logic [NUM_TILES-1:0] request_side,

    // Window ends and carry rows
    input logic [ENTRIES-1:0] alloc,
    input logic [ENTRIES-1:0] window_ended,
    input logic [ENTRIES-1:0] window_ok,
    input logic end_valid,
    input logic end_from_engine,
    input logic [$clog2(NUM_SEAM_ENGINES)-1:0] end_engine,
    input logic [$clog2(ENTRIES)-1:0] end_entry,
    input seam_carry_t [ENTRIES-1:0] carry_q,

    // Merges waiting for S, and the rounds that a dispatched window reads
    input logic [NUM_TILES-1:0] queue_push,
    input logic [NUM_TILES-1:0][ROUND_W+MERGE_LEN_W+DIST_W:0] queue_head,
    input logic [NUM_TILES-1:0][$clog2(2*LAYOUT_QUEUE_DEPTH+1)-1:0] queue_count,
    input round_t [NUM_TILES-1:0] built_q,
    input round_t [ENTRIES-1:0] last_q,

    // Deadlines of the current and front window of each entry
    input logic [ENTRIES-1:0] advance,
    input logic [ENTRIES-1:0] front_tracked,
    input logic [ENTRIES-1:0] front_step,
    input logic [ENTRIES-1:0] settled,
    input logic [ENTRIES-1:0] swap,
    input logic [ENTRIES-1:0] late,
    input logic [ENTRIES-1:0] front_late_rise,
    input logic [ENTRIES-1:0] final_q,
    input round_t [ENTRIES-1:0] first_q,
    input round_t [ENTRIES-1:0] front_q,
    input distance_t [ENTRIES-1:0] distance,
    input logic [ENTRIES-1:0][$clog2(RING_SLOTS/3+1)-1:0] ahead_q,
    input logic [NUM_SEAM_ENGINES-1:0] engine_tracked
);

  localparam int unsigned EntryW = $clog2(ENTRIES);
  localparam int unsigned EngineW = $clog2(NUM_SEAM_ENGINES);
  localparam int unsigned MaxBuildLead = 16;

  logic checks_on;
  logic checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  assign checks_off = !checks_on || !rst_ni;

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
    // Jobs held until taken, aborts only for the window in flight
    a_job_stable :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seam_job_valid_o[e] && !seam_sched_job_ready_i[e] |=> sched_seam_job_valid_o[e] &&
          $stable(
        sched_seam_job_o[e]
    ));

    a_job_shape :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seam_job_valid_o[e] |-> (sched_seam_job_o[e].window.num_layers != '0) &&
          (sched_seam_job_o[e].window.num_layers <=
              LAYER_COUNT_W'(2 * sched_seam_job_o[e].window.distance)) &&
          (sched_seam_job_o[e].window.final_window ==
              (sched_seam_job_o[e].window.commit_layers == sched_seam_job_o[e].window.num_layers)));

    a_abort_in_flight :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seam_abort_o[e] |-> busy_q[e] && !offer_q[e]);

    // Seam decoder rules
    a_done_in_flight :
    assume property (@(posedge clk_i) disable iff (checks_off)
      seam_sched_done_valid_i[e] |-> busy_q[e] && !offer_q[e]);

    a_commit_in_flight :
    assume property (@(posedge clk_i) disable iff (checks_off)
      seam_sched_commit_valid_i[e] |-> busy_q[e] && !offer_q[e] && !seam_sched_done_valid_i[e]);
  end

  // Each engine is granted at most one entry, and no entry goes to two engines
  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_grant
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(pick_grant[e]));

    for (genvar f = e + 1; f < NUM_SEAM_ENGINES; f++) begin : g_other
      a_grants_apart :
      assert property (@(posedge clk_i) disable iff (checks_off)
        (pick_grant[e] & pick_grant[f]) == '0);
    end
  end

  // Of two valid entries one is older, so the oldest waiting entry is unique
  for (genvar i = 0; i < ENTRIES; i++) begin : g_order
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      a_older_order :
      assert property (@(posedge clk_i) disable iff (checks_off)
        valid_q[i] && valid_q[j] |-> older_q[i][j] || older_q[j][i]);
    end

    // The tile mask of an entry marks its owner and partner
    logic [NUM_TILES-1:0] tiles_expected;

    always_comb begin
      tiles_expected = '0;
      tiles_expected[entry_owner[i]] = 1'b1;
      tiles_expected[entry_partner[i]] = 1'b1;
    end

    a_entry_tiles :
    assert property (@(posedge clk_i) disable iff (checks_off)
      valid_q[i] |-> tiles_q[i] == tiles_expected);
  end

  // The two engines never run the same merge at once
  a_engines_apart :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (&busy_q) |-> (flight_entry_q[0] != flight_entry_q[1]));

  // Every merge start finds an entry in its round S at the latest
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    a_start_taken :
    assert property (@(posedge clk_i) disable iff (checks_off)
      start_pending_q[t] |-> round_reached_by(link_sched_round_i, start_merge_start[t]));

    // A start is due early only after the owner built S, and a builder leads the current round
    // by at most AHEAD_ROUNDS + 1 rounds
    a_start_near :
    assert property (@(posedge clk_i) disable iff (checks_off)
      start_due[t] |-> round_reached_by(queue_head[t][ROUND_W+MERGE_LEN_W+DIST_W-:ROUND_W],
          link_sched_round_i + round_t'(MaxBuildLead)));
  end

  a_entry_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (|start_pending_q) |-> !(&valid_q));

  // Records never overflow their queues and the result stream holds its word
  a_result_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    result_push_q |-> (result_count < ($clog2(
      RESULT_DEPTH + 1
  ))'(RESULT_DEPTH)));

  a_fault_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    fault_push_q |-> (fault_count < ($clog2(
      FAULT_DEPTH + 1
  ))'(FAULT_DEPTH)));

  a_result_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_frame_seam_valid_o && !frame_sched_seam_ready_i |=> sched_frame_seam_valid_o &&
        $stable(
      sched_frame_seam_o
  ));

  // An aborted seam window reports no parity
  a_result_aborted :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_frame_seam_valid_o && sched_frame_seam_o.aborted |-> !sched_frame_seam_o.outcome_cut &&
        !sched_frame_seam_o.byproduct && (sched_frame_seam_o.closure == '0));

  // A window waits for its own rebuilds and for every seam rebuild of its tiles, so that no seam
  // decoder reads tile rows while they are written
  a_rebuild_no_dispatch :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (dispatch & (rebuild_busy | tile_busy)) == '0);

  // A seam store word is never rebuilt
  a_rebuild_tile_word :
  assert property (@(posedge clk_i) disable iff (checks_off)
    end_rebuild |-> !end_row_error.store && (end_row_error.owner || end_row_error.partner));

  // No rebuild request is lost: a tile that an entry needs rebuilt stays needed until the port
  // grants it or the window ends
  logic [ENTRIES-1:0][1:0] granted;

  always_comb begin
    granted = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (arb_seam_rebuild_grant_i[t]) begin
        granted[request_entry[t]][request_side[t]] = 1'b1;
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_need
    for (genvar side = 0; side < 2; side++) begin : g_side
      a_rebuild_need_kept :
      assert property (@(posedge clk_i) disable iff (checks_off)
        rebuild_need_q[i][side] && !change[i] && !granted[i][side] |=>
            rebuild_need_q[i][side]);
    end
  end

  // A granted request names a needed tile
  a_rebuild_grant_needed :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (arb_seam_rebuild_grant_i & ~seam_arb_rebuild_valid_o) == '0);

  // Carry rows: each engine's carry as its commit record leaves, and each merge's carry from the
  // window of it that ended last
  seam_carry_t [NUM_SEAM_ENGINES-1:0] engine_carry_q;
  seam_carry_t [ENTRIES-1:0] merge_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_carry_q <= '0;
      merge_carry_q  <= '0;
    end else begin
      for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
        if (seam_sched_commit_valid_i[e]) begin
          engine_carry_q[e] <= seam_sched_carry_i[e];
        end
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (alloc[i]) begin
          merge_carry_q[i] <= '0;
        end else if (window_ended[i]) begin
          merge_carry_q[i] <= window_ok[i] ? engine_carry_q[end_engine] : '0;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_carry_engine
    // Every seam job starts its engine from a zero carry row and brings its merge's carry along
    a_job_clears_engine :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seam_job_valid_o[e] |-> sched_seam_job_o[e].window.clear_carry);

    a_job_merge_carry :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_seam_job_valid_o[e] |-> sched_seam_job_o[e].carry == merge_carry_q[flight_entry_q[e]]);

    // The engine keeps its carry from its commit record until its window end is taken
    a_engine_carry_held :
    assert property (@(posedge clk_i) disable iff (checks_off)
      end_valid && end_from_engine && (end_engine == EngineW'(e)) &&
          window_ok[end_entry] |-> seam_sched_carry_i[e] == engine_carry_q[e]);
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_carry_entry
    // A merge takes a carry row only from the engine that ran its window, and keeps it otherwise
    a_carry_from_own_window :
    assert property (@(posedge clk_i) disable iff (checks_off)
      window_ended[i] && window_ok[i] |-> end_from_engine &&
          (flight_entry_q[end_engine] == EntryW'(i)) && busy_q[end_engine]);

    a_carry_kept :
    assert property (@(posedge clk_i) disable iff (checks_off)
      valid_q[i] && !alloc[i] && !window_ended[i] |=> $stable(
        carry_q[i]
    ));

    a_carry_model :
    assert property (@(posedge clk_i) disable iff (checks_off)
      valid_q[i] |-> carry_q[i] == merge_carry_q[i]);

    // No window of a merge ends while its front is untracked, so that the window behind it takes
    // over with its late flag known
    a_end_front_tracked :
    assert property (@(posedge clk_i) disable iff (checks_off)
      window_ended[i] |-> front_tracked[i]);

    // A window behind the front is late already, so the window that takes over is late
    a_late_handed_on :
    assert property (@(posedge clk_i) disable iff (checks_off)
      advance[i] && (ahead_q[i] != '0) |=> late[i]);

    // The front lies exactly one window past the late windows ahead of the current one, and no
    // window after the final one counts
    a_front_position :
    assert property (@(posedge clk_i) disable iff (checks_off)
      valid_q[i] |-> front_q[i] == first_q[i] +
          round_t'((int'(ahead_q[i]) + 1) * int'(distance[i])));

    a_front_in_merge :
    assert property (@(posedge clk_i) disable iff (checks_off)
      valid_q[i] && settled[i] && final_q[i] |-> ahead_q[i] == '0);

    a_ahead_room :
    assert property (@(posedge clk_i) disable iff (checks_off)
      front_step[i] && !swap[i] |-> ahead_q[i] != '1);

    // Every window counts as late once: a front found late moves on, and when the merge advances
    // onto it in the same cycle the new current window is loaded late
    a_swap_late :
    assert property (@(posedge clk_i) disable iff (checks_off)
      swap[i] && front_late_rise[i] |=> late[i]);

    a_front_moves :
    assert property (@(posedge clk_i) disable iff (checks_off)
      front_late_rise[i] |=> (front_q[i] == $past(front_q[i]) + round_t'(distance[i])) ||
          !valid_q[i]);
  end

  // An engine's done is taken only while its merge's front is tracked
  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_done_tracked
    a_done_tracked :
    assert property (@(posedge clk_i) disable iff (checks_off)
      end_valid && end_from_engine && (end_engine == EngineW'(e)) |-> engine_tracked[e]);
  end

  // Every MERGE finds room in its owner's queue
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_queue
    a_queue_room :
    assert property (@(posedge clk_i) disable iff (checks_off)
      queue_push[t] |-> queue_count[t] <
          ($clog2(2 * LAYOUT_QUEUE_DEPTH + 1))'(2 * LAYOUT_QUEUE_DEPTH));
  end

  // The owner's builder builds S and E of each merge at the rounds that the MERGE gave, in the
  // order of the MERGEs
  localparam int unsigned ModelDepth = 2 * LAYOUT_QUEUE_DEPTH;
  localparam int unsigned ModelW = $clog2(ModelDepth);

  tile_t model_owner;
  round_t [NUM_TILES-1:0][ModelDepth-1:0] model_start_q;
  round_t [NUM_TILES-1:0][ModelDepth-1:0] model_end_q;
  logic [NUM_TILES-1:0][ModelW-1:0] model_head_q;
  logic [NUM_TILES-1:0][ModelW-1:0] model_tail_q;
  logic [NUM_TILES-1:0][ModelW:0] model_count_q;
  logic [NUM_TILES-1:0] start_seen;
  logic [NUM_TILES-1:0] split_seen;

  assign model_owner = (merge_seam_tile_a_i < merge_seam_tile_b_i) ? merge_seam_tile_a_i :
      merge_seam_tile_b_i;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_seen
    logic owner;

    assign owner = build_sched_built_valid_i[t] && build_sched_built_i[t].tag.seam_owner;
    assign start_seen[t] = owner && (build_sched_built_i[t].tag.seam_phase == SEAM_FIRST);
    assign split_seen[t] = owner && (build_sched_built_i[t].tag.seam_phase == SEAM_SPLIT);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        logic push;
        push = merge_seam_valid_i && (model_owner == tile_t'(t));
        if (push) begin
          model_start_q[t][model_tail_q[t]] <= merge_seam_start_i;
          model_end_q[t][model_tail_q[t]] <= merge_seam_start_i + round_t'(merge_seam_length_i);
          model_tail_q[t] <= model_tail_q[t] + ModelW'(1);
        end
        if (split_seen[t]) begin
          model_head_q[t] <= model_head_q[t] + ModelW'(1);
        end
        model_count_q[t] <= model_count_q[t] + (ModelW + 1)'(push) - (ModelW + 1)'(split_seen[t]);
      end
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_model
    a_start_known :
    assert property (@(posedge clk_i) disable iff (checks_off)
      start_seen[t] |-> (model_count_q[t] != '0) &&
          (build_sched_built_i[t].round == model_start_q[t][model_head_q[t]]));

    a_split_at_end :
    assert property (@(posedge clk_i) disable iff (checks_off)
      split_seen[t] |-> (model_count_q[t] != '0) &&
          (build_sched_built_i[t].round == model_end_q[t][model_head_q[t]]));
  end

  // A window is dispatched only once both tiles have built its rounds
  for (genvar i = 0; i < ENTRIES; i++) begin : g_built
    a_dispatch_built :
    assert property (@(posedge clk_i) disable iff (checks_off)
      dispatch[i] |-> round_reached_by(last_q[i], built_q[entry_owner[i]]) &&
          round_reached_by(last_q[i], built_q[entry_partner[i]]));
  end

  logic unused_ready;
  assign unused_ready = ^sched_seam_done_ready_o;

endmodule

// Binding into every seam window scheduler
bind psc_seam_sched psc_seam_sched_checker #(
    .ENTRIES     (ENTRIES),
    .RESULT_DEPTH(RESULT_DEPTH),
    .FAULT_DEPTH (FAULT_DEPTH)
) u_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .sched_seam_job_valid_o   (sched_seam_job_valid_o),
    .seam_sched_job_ready_i   (seam_sched_job_ready_i),
    .sched_seam_job_o         (sched_seam_job_o),
    .sched_seam_abort_o       (sched_seam_abort_o),
    .seam_sched_done_valid_i  (seam_sched_done_valid_i),
    .sched_seam_done_ready_o  (sched_seam_done_ready_o),
    .seam_sched_commit_valid_i(seam_sched_commit_valid_i),
    .sched_frame_seam_valid_o (sched_frame_seam_valid_o),
    .frame_sched_seam_ready_i (frame_sched_seam_ready_i),
    .sched_frame_seam_o       (sched_frame_seam_o),
    .link_sched_round_i       (link_sched_round_i),
    .merge_seam_valid_i       (merge_seam_valid_i),
    .merge_seam_tile_a_i      (merge_seam_tile_a_i),
    .merge_seam_tile_b_i      (merge_seam_tile_b_i),
    .merge_seam_start_i       (merge_seam_start_i),
    .merge_seam_length_i      (merge_seam_length_i),
    .build_sched_built_valid_i(build_sched_built_valid_i),
    .build_sched_built_i      (build_sched_built_i),
    .start_due                (start_due),
    .start_pending_q          (start_pending_q),
    .start_merge_start        (start_merge_start),
    .busy_q                   (u_dispatch.busy_q),
    .offer_q                  (u_dispatch.offer_q),
    .flight_entry_q           (u_dispatch.flight_entry_q),
    .pick_grant               (u_dispatch.pick_grant),
    .valid_q                  (valid_q),
    .older_q                  (older_q),
    .tiles_q                  (tiles_q),
    .entry_owner              (entry_owner),
    .entry_partner            (entry_partner),
    .result_push_q            (u_record.result_push_q),
    .fault_push_q             (u_record.fault_push_q),
    .result_count             (u_record.result_count),
    .fault_count              (u_record.fault_count),
    .dispatch                 (dispatch),
    .rebuild_busy             (rebuild_busy),
    .tile_busy                (tile_busy),
    .seam_arb_rebuild_valid_o (seam_arb_rebuild_valid_o),
    .arb_seam_rebuild_grant_i (arb_seam_rebuild_grant_i),
    .end_rebuild              (end_rebuild),
    .end_row_error            (end_row_error),
    .rebuild_need_q           (u_rebuild.need_q),
    .change                   (change),
    .request_entry            (u_rebuild.request_entry),
    .request_side             (u_rebuild.request_side),
    .seam_sched_carry_i       (seam_sched_carry_i),
    .alloc                    (alloc),
    .window_ended             (window_ended),
    .window_ok                (window_ok),
    .end_valid                (end_valid),
    .end_from_engine          (end_from_engine),
    .end_engine               (end_engine),
    .end_entry                (end_entry),
    .carry_q                  (carry_q),
    .queue_push               (queue_push),
    .queue_head               (queue_head),
    .queue_count              (queue_count),
    .built_q                  (built_q),
    .last_q                   (last_q),
    .advance                  (advance),
    .front_tracked            (front_tracked),
    .front_step               (front_step),
    .settled                  (settled),
    .swap                     (swap),
    .late                     (late),
    .front_late_rise          (front_late_rise),
    .final_q                  (final_q),
    .first_q                  (first_q),
    .front_q                  (front_q),
    .distance                 (entry_distance),
    .ahead_q                  (ahead_q),
    .engine_tracked           (engine_tracked)
);
