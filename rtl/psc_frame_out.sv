// Frame and outcome unit

module psc_frame_out
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Result slots and checked commands of the command controller
    output logic                           frame_cmd_slot_free_o,
    output logic      [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input  logic                           cmd_frame_slot_take_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input  logic                           cmd_frame_valid_i,
    input  cmd_word_t                      cmd_frame_cmd_i,
    input  logic                           cmd_frame_accept_i,
    input  error_e                         cmd_frame_error_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_i,

    // Commit records of the tile decoders
    input  logic        [NUM_TILES-1:0] dec_frame_commit_valid_i,
    output logic        [NUM_TILES-1:0] frame_dec_commit_ready_o,
    input  commit_rec_t [NUM_TILES-1:0] dec_frame_commit_i,

    // Windows that ended without a commit record
    input  logic        sched_frame_end_valid_i,
    output logic        frame_sched_end_ready_o,
    input  window_end_t sched_frame_end_i,

    // Raw parity events of the builder
    input  logic       build_frame_event_valid_i,
    output logic       frame_build_event_ready_o,
    input  raw_event_t build_frame_event_i,

    // Seam window results
    input  logic         sched_frame_seam_valid_i,
    output logic         frame_sched_seam_ready_o,
    input  seam_result_t sched_frame_seam_i,

    // Result stream
    output logic                res_tvalid_o,
    input  logic                res_tready_i,
    output logic [RESULT_W-1:0] res_tdata_o,

    // Health
    output logic          [NUM_TILES-1:0] frame_health_untrusted_set_o,
    output logic          [NUM_TILES-1:0] frame_health_alloc_o,
    output logic                          frame_health_fault_valid_o,
    input  logic                          health_frame_fault_ready_i,
    output fault_record_t                 frame_health_fault_o
);

  // Round a is later than round b, modulo 2^24
  function automatic logic round_after(input round_t a, input round_t b);
    round_t diff;
    diff = a - b;
    return (diff != '0) && !diff[ROUND_W-1];
  endfunction

  // Start after the initialization sweep
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= init_done_i;
    end
  end

  // Input registers
  logic [NUM_TILES-1:0] commit_take;
  logic [NUM_TILES-1:0] commit_valid_q;
  logic [NUM_TILES-1:0] commit_apply;
  logic [NUM_TILES-1:0] commit_hold;
  commit_rec_t [NUM_TILES-1:0] commit_q;
  round_t [NUM_TILES-1:0] segment_round_q;
  round_t [NUM_TILES-1:0] commit_last_q;
  logic end_take;
  logic end_valid_q;
  logic end_hold;
  window_end_t end_q;
  logic event_take;
  logic event_valid_q;
  raw_event_t event_q;
  logic event_stall;
  logic [NUM_TILES-1:0] outcome_wait;

  // Take the commit records of a tile whose ALLOC has been applied and whose last outcome is
  // formed; the next window of a tile that waits for its readout outcome belongs to the next
  // patch, and so does a window of a free tile whose ALLOC still waits behind the event port. A
  // record that holds a merge start waits in its register until the merge unit has matched it
  logic [NUM_TILES-1:0] live_q;

  assign frame_dec_commit_ready_o = {NUM_TILES{run_q}} & live_q & ~outcome_wait & ~commit_hold;
  assign commit_take = dec_frame_commit_valid_i & frame_dec_commit_ready_o;

  // Take every window end; one that meets a held commit record of its tile is the later window
  assign end_hold = end_valid_q && commit_hold[end_q.tile];
  assign frame_sched_end_ready_o = run_q && !end_hold;
  assign end_take = sched_frame_end_valid_i && frame_sched_end_ready_o;

  // Take every raw event unless its tile already holds a pending one of its kind
  assign frame_build_event_ready_o = run_q && !event_stall;
  assign event_take = build_frame_event_valid_i && frame_build_event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= '0;
      end_valid_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= commit_take | commit_hold;
      end_valid_q <= end_take || end_hold;
      if (event_take) begin
        event_valid_q <= 1'b1;
      end else if (!event_stall) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  // Register each record with the round of its merge start and its last committed round; the
  // last round is added here, because the apply select of a record that waits for the merge unit
  // arrives late in its cycle
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_commit_in
    always_ff @(posedge clk_i) begin
      if (commit_take[t]) begin
        commit_q[t] <= dec_frame_commit_i[t];
        segment_round_q[t] <= dec_frame_commit_i[t].first_round +
            round_t'(dec_frame_commit_i[t].segment_layer);
        commit_last_q[t] <= dec_frame_commit_i[t].first_round +
            round_t'(dec_frame_commit_i[t].commit_layers) - round_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_take) begin
      end_q <= sched_frame_end_i;
    end
    if (event_take) begin
      event_q <= build_frame_event_i;
    end
  end

  // Tile state
  logic [NUM_TILES-1:0] frame_x_q;
  logic [NUM_TILES-1:0] frame_z_q;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] frame_high_q;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] offset_q;
  graph_e [NUM_TILES-1:0] offset_graph_q;
  logic [NUM_TILES-1:0] untrusted_q;
  round_t [NUM_TILES-1:0] committed_q;
  logic [NUM_TILES-1:0] final_done_q;
  logic [NUM_TILES-1:0] readout_valid_q;
  logic [NUM_TILES-1:0] readout_parity_q;
  logic [NUM_TILES-1:0] readout_erased_q;
  round_t [NUM_TILES-1:0] readout_round_q;

  // Pending events: one ALLOC that waits for the readout outcome of the last patch, and one
  // READOUT that waits behind the held one, so a tile may run one whole patch ahead
  logic [NUM_TILES-1:0] alloc_pending_q;
  round_t [NUM_TILES-1:0] alloc_round_q;
  basis_e [NUM_TILES-1:0] alloc_basis_q;
  logic [NUM_TILES-1:0] alloc_late_q;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] alloc_parity_q;
  logic [NUM_TILES-1:0] readout_pending_q;
  logic [NUM_TILES-1:0] readout_pending_parity_q;
  logic [NUM_TILES-1:0] readout_pending_erased_q;
  round_t [NUM_TILES-1:0] readout_pending_round_q;

  // Parked window ends: the aborted windows of a tile's next patch, gathered until that patch
  // has started
  logic [NUM_TILES-1:0] end_pending_q;
  logic [NUM_TILES-1:0] end_pending_final_q;
  round_t [NUM_TILES-1:0] end_pending_round_q;
  logic [NUM_TILES-1:0] end_park;
  logic [NUM_TILES-1:0] end_resume;
  logic [NUM_TILES-1:0] end_final;
  round_t [NUM_TILES-1:0] end_round;
  logic [NUM_TILES-1:0] commit_behind;

  // Route the held raw event; seam events go to the merge unit in variant A
  logic event_alloc;
  logic event_readout;
  logic event_start;
  logic event_split;
  logic split_fault;
  logic fault_valid_q;
  logic [NUM_TILES-1:0] event_tile;

  assign event_alloc = event_valid_q && (event_q.kind == RAW_ALLOC);
  assign event_readout = event_valid_q && (event_q.kind == RAW_READOUT);
  assign event_start = SURGERY_EN && event_valid_q && (event_q.kind == RAW_SEAM_START);
  assign event_split = SURGERY_EN && event_valid_q && (event_q.kind == RAW_SEAM_SPLIT);
  assign event_tile = NUM_TILES'(1) << event_q.tile;

  // Stall the port when a tile runs more than one patch ahead of its outcomes, or when an
  // erased split round finds the fault register full
  assign event_stall = (event_alloc && alloc_pending_q[event_q.tile]) ||
      (event_readout && readout_pending_q[event_q.tile]) ||
      (event_split && event_q.erased && fault_valid_q);

  assign split_fault = event_split && event_q.erased && !fault_valid_q;

  // Decode the inputs of each tile
  logic [NUM_TILES-1:0] alloc_now;
  logic [NUM_TILES-1:0] alloc_park;
  logic [NUM_TILES-1:0] alloc_resume;
  logic [NUM_TILES-1:0] alloc_hit;
  logic [NUM_TILES-1:0] readout_now;
  logic [NUM_TILES-1:0] readout_park;
  logic [NUM_TILES-1:0] readout_resume;
  logic [NUM_TILES-1:0] end_hit;
  logic [NUM_TILES-1:0] form;
  logic [NUM_TILES-1:0] segment_wait;
  logic [NUM_TILES-1:0] segment_apply;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_hit
    logic alloc_event;
    logic readout_event;
    logic end_event;
    logic patch_open;

    assign alloc_event = event_alloc && !event_stall && event_tile[t];
    assign readout_event = event_readout && !event_stall && event_tile[t];

    // Start a free tile at once, park the ALLOC of a live one until its outcome is formed
    assign alloc_now[t] = alloc_event && !live_q[t];
    assign alloc_park[t] = alloc_event && live_q[t];
    assign alloc_resume[t] = alloc_pending_q[t] && !live_q[t];
    assign alloc_hit[t] = alloc_now[t] || alloc_resume[t];

    // Hold a readout while the tile holds none, else park it behind the held one
    assign readout_now[t] = readout_event && !readout_valid_q[t];
    assign readout_park[t] = readout_event && readout_valid_q[t];
    assign readout_resume[t] = readout_pending_q[t] && !readout_valid_q[t];

    // Park the window end of a patch that has not started, or has ended with its final window,
    // and any end behind a parked one; the patch is the next one
    assign patch_open = live_q[t] && !final_done_q[t];
    assign end_event = end_valid_q && !end_hold && (end_q.tile == tile_t'(t));
    assign end_park[t] = end_event && (!patch_open || end_pending_q[t]);

    // Apply the parked ends once the patch has started, after the commit records of earlier
    // windows and before those of later ones
    assign commit_behind[t] = commit_valid_q[t] && end_pending_q[t] && round_after(
        commit_q[t].first_round, end_pending_round_q[t]
    );
    assign end_resume[t] = end_pending_q[t] && patch_open && !end_event &&
        (commit_valid_q[t] ? commit_behind[t] : !dec_frame_commit_valid_i[t]);

    assign end_hit[t] = (end_event && !end_park[t]) || end_resume[t];
    assign end_final[t] = end_resume[t] ? end_pending_final_q[t] : end_q.final_window;
    assign end_round[t] = end_resume[t] ? end_pending_round_q[t] : end_q.last_round;

    // Apply a record at once, or one that holds a merge start once it is matched; a record
    // behind a parked end waits for it before it asks the merge unit
    assign segment_wait[t] = SURGERY_EN && commit_valid_q[t] && commit_q[t].segment_valid &&
        !commit_behind[t];
    assign commit_apply[t] = commit_valid_q[t] && !commit_behind[t] &&
        (!segment_wait[t] || segment_apply[t]);
    assign commit_hold[t] = commit_valid_q[t] && !commit_apply[t];

    // Wait from the final window until the readout outcome is formed
    assign outcome_wait[t] = final_done_q[t] || (commit_valid_q[t] && commit_q[t].final_window) ||
        (end_hit[t] && end_final[t]);
  end

  // Byproduct and closure fold of the merge unit
  logic fold_valid;
  tile_t fold_owner;
  tile_t fold_partner;
  logic fold_vertical;
  logic fold_value;
  logic fold_owner_closure;
  logic fold_partner_closure;
  logic [NUM_TILES-1:0] seam_lost;

  // Frame terms of a record that holds a merge start, by measured graph
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] segment_term;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] segment_high;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] segment_offset;

  // Update the frames; a window end in the same cycle as a commit is the later window
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    round_t alloc_round;
    basis_e alloc_basis;
    logic alloc_late;
    logic [NUM_GRAPHS-1:0] alloc_parity;
    graph_e alloc_graph;
    logic [NUM_GRAPHS-1:0] start_offset;
    logic [NUM_GRAPHS-1:0] offset_base;
    logic [NUM_GRAPHS-1:0] offset_next;
    logic [NUM_GRAPHS-1:0] frame_base;
    logic [NUM_GRAPHS-1:0] high_base;
    logic [NUM_GRAPHS-1:0] cut_full;
    logic [NUM_GRAPHS-1:0] cut_high_full;
    logic fold_x;
    logic fold_z;
    logic fold_closure;
    logic [NUM_GRAPHS-1:0] fold_offset;

    assign alloc_round  = alloc_resume[t] ? alloc_round_q[t] : event_q.round;
    assign alloc_basis  = alloc_resume[t] ? alloc_basis_q[t] : event_q.basis;
    assign alloc_late   = alloc_resume[t] ? alloc_late_q[t] : event_q.erased;
    assign alloc_parity = alloc_resume[t] ? alloc_parity_q[t] : event_q.parity;

    // Offset of the graph other than the allocation basis, from its raw product at A. When A
    // is erased the builder sends the event with round A + 1 and its products, where that
    // graph's bottom boundary then lies, so the erased flag only moves the round back
    assign alloc_graph  = (alloc_basis == BASIS_Z) ? GRAPH_X : GRAPH_Z;

    always_comb begin
      start_offset = '0;
      start_offset[alloc_graph] = alloc_parity[alloc_graph];
    end

    // Correct the offset with the record's bottom time-boundary flips
    assign offset_base = alloc_hit[t] ? start_offset : offset_q[t];

    always_comb begin
      offset_next = offset_base;
      if (commit_apply[t]) begin
        offset_next[offset_graph_q[t]] = offset_base[offset_graph_q[t]] ^
            commit_q[t].offset_parity[offset_graph_q[t]];
      end
    end

    // Frame bits by the graph whose cut parity updates them, X frame for the Z graph
    assign frame_base = alloc_hit[t] ? '0 : {frame_z_q[t], frame_x_q[t]};
    assign cut_full = commit_q[t].cut_parity ^ commit_q[t].cut_parity_late;

    // East X and south Z frame bits, from the high cut parities
    assign high_base = alloc_hit[t] ? '0 : frame_high_q[t];
    assign cut_high_full = commit_q[t].cut_high ^ commit_q[t].cut_high_late;

    // Sample both frames through S - 1 with the tile's facing parity at S
    assign segment_term[t] = frame_base ^ commit_q[t].cut_parity ^
        {NUM_GRAPHS{commit_q[t].facing_parity}};
    assign segment_high[t] = high_base ^ commit_q[t].cut_high ^
        {NUM_GRAPHS{commit_q[t].facing_parity}};
    assign segment_offset[t] = offset_next;

    // Fold a byproduct into the owner's Z and south Z frame bits after a ZZ merge, X and east X
    // frame bits after an XX merge
    assign fold_x = fold_valid && (fold_owner == tile_t'(t)) && fold_vertical && fold_value;
    assign fold_z = fold_valid && (fold_owner == tile_t'(t)) && !fold_vertical && fold_value;

    // Add the tile's closure parity to its offset of the merge's other graph, X after a ZZ merge
    assign fold_closure = fold_valid && (((fold_owner == tile_t'(t)) && fold_owner_closure) ||
        ((fold_partner == tile_t'(t)) && fold_partner_closure));
    assign fold_offset[GRAPH_X] = fold_closure && !fold_vertical;
    assign fold_offset[GRAPH_Z] = fold_closure && fold_vertical;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frame_x_q[t] <= 1'b0;
        frame_z_q[t] <= 1'b0;
        frame_high_q[t] <= '0;
        offset_q[t] <= '0;
        offset_graph_q[t] <= GRAPH_X;
        untrusted_q[t] <= 1'b0;
        live_q[t] <= 1'b0;
        committed_q[t] <= '0;
        final_done_q[t] <= 1'b0;
      end else begin
        frame_x_q[t] <= frame_base[GRAPH_Z] ^ (commit_apply[t] && cut_full[GRAPH_Z]) ^ fold_x;
        frame_z_q[t] <= frame_base[GRAPH_X] ^ (commit_apply[t] && cut_full[GRAPH_X]) ^ fold_z;
        frame_high_q[t] <= high_base ^ (commit_apply[t] ? cut_high_full : '0) ^ {fold_z, fold_x};
        offset_q[t] <= offset_next ^ fold_offset;

        // Start a patch
        if (alloc_hit[t]) begin
          offset_graph_q[t] <= alloc_graph;
          untrusted_q[t] <= 1'b0;
          live_q[t] <= 1'b1;
          committed_q[t] <= alloc_round - (alloc_late ? round_t'(2) : round_t'(1));
          final_done_q[t] <= 1'b0;
        end

        // Apply a commit record
        if (commit_apply[t]) begin
          committed_q[t] <= commit_last_q[t];
          if (commit_q[t].final_window) begin
            final_done_q[t] <= 1'b1;
          end
        end

        // Apply an aborted window
        if (end_hit[t]) begin
          untrusted_q[t] <= 1'b1;
          committed_q[t] <= end_round[t];
          if (end_final[t]) begin
            final_done_q[t] <= 1'b1;
          end
        end

        // Mark both tiles of a merge that lost an erased split round, a seam window or a tile
        // window
        if (seam_lost[t]) begin
          untrusted_q[t] <= 1'b1;
        end

        // End the patch with its readout outcome
        if (form[t]) begin
          live_q[t] <= 1'b0;
          final_done_q[t] <= 1'b0;
        end
      end
    end

    // Park an ALLOC
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_pending_q[t] <= 1'b0;
        alloc_round_q[t] <= '0;
        alloc_basis_q[t] <= BASIS_Z;
        alloc_late_q[t] <= 1'b0;
        alloc_parity_q[t] <= '0;
      end else begin
        if (alloc_park[t]) begin
          alloc_pending_q[t] <= 1'b1;
          alloc_round_q[t] <= event_q.round;
          alloc_basis_q[t] <= event_q.basis;
          alloc_late_q[t] <= event_q.erased;
          alloc_parity_q[t] <= event_q.parity;
        end else if (alloc_resume[t]) begin
          alloc_pending_q[t] <= 1'b0;
        end
      end
    end

    // Gather the parked window ends of the next patch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        end_pending_q[t] <= 1'b0;
        end_pending_final_q[t] <= 1'b0;
        end_pending_round_q[t] <= '0;
      end else begin
        if (end_park[t]) begin
          end_pending_q[t] <= 1'b1;
          end_pending_final_q[t] <= end_pending_final_q[t] || end_q.final_window;
          end_pending_round_q[t] <= end_q.last_round;
        end else if (end_resume[t]) begin
          end_pending_q[t] <= 1'b0;
          end_pending_final_q[t] <= 1'b0;
        end
      end
    end

    // Keep the readout event until the outcome is formed, and park the next one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        readout_valid_q[t] <= 1'b0;
        readout_parity_q[t] <= 1'b0;
        readout_erased_q[t] <= 1'b0;
        readout_round_q[t] <= '0;
        readout_pending_q[t] <= 1'b0;
        readout_pending_parity_q[t] <= 1'b0;
        readout_pending_erased_q[t] <= 1'b0;
        readout_pending_round_q[t] <= '0;
      end else begin
        if (readout_resume[t]) begin
          readout_valid_q[t]  <= 1'b1;
          readout_parity_q[t] <= readout_pending_parity_q[t];
          readout_erased_q[t] <= readout_pending_erased_q[t];
          readout_round_q[t]  <= readout_pending_round_q[t];
        end else if (readout_now[t]) begin
          readout_valid_q[t]  <= 1'b1;
          readout_parity_q[t] <= event_q.parity[0];
          readout_erased_q[t] <= event_q.erased;
          readout_round_q[t]  <= event_q.round;
        end else if (form[t]) begin
          readout_valid_q[t] <= 1'b0;
        end

        if (readout_park[t]) begin
          readout_pending_q[t] <= 1'b1;
          readout_pending_parity_q[t] <= event_q.parity[0];
          readout_pending_erased_q[t] <= event_q.erased;
          readout_pending_round_q[t] <= event_q.round;
        end else if (readout_resume[t]) begin
          readout_pending_q[t] <= 1'b0;
        end
      end
    end
  end

  // Flag untrusted frames and applied allocations to the health unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_health_untrusted_set_o <= '0;
      frame_health_alloc_o <= '0;
    end else begin
      frame_health_untrusted_set_o <= end_hit | seam_lost;
      frame_health_alloc_o <= alloc_hit;
    end
  end

  // Readout outcomes
  logic [NUM_TILES-1:0] head_valid;
  basis_e [NUM_TILES-1:0] head_basis;
  logic [NUM_TILES-1:0] form_ready;
  logic [NUM_TILES-1:0] form_erased;
  logic [NUM_TILES-1:0] erased_grant;
  logic [NUM_TILES-1:0] form_value;
  logic [NUM_TILES-1:0] form_untrusted;
  fault_record_t fault_q;

  assign form_ready = final_done_q & readout_valid_q & head_valid;
  assign form_erased = form_ready & readout_erased_q;

  // Grant the fault record to the lowest erased readout while the record register is empty
  // and no erased split round takes it
  assign erased_grant = (fault_valid_q || split_fault) ? '0 :
      (form_erased & ~(form_erased - NUM_TILES'(1)));

  assign form = (form_ready & ~form_erased) | erased_grant;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_form
    logic frame_bit;

    // Read Z_L through the X frame bit, X_L through the Z frame bit
    assign frame_bit = (head_basis[t] == BASIS_X) ? frame_z_q[t] : frame_x_q[t];
    assign form_value[t] = !readout_erased_q[t] && (readout_parity_q[t] ^ frame_bit);
    assign form_untrusted[t] = untrusted_q[t] || readout_erased_q[t];
  end

  // Log an erased split round of the seam owner, or an erased readout
  tile_t grant_tile;

  always_comb begin
    grant_tile = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (erased_grant[t]) begin
        grant_tile = tile_t'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (split_fault) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_SPLIT_ERASED;
        fault_q.tile  <= TILE_FIELD_W'(event_q.tile);
        fault_q.round <= event_q.round;
      end else if (erased_grant != '0) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_READOUT_ERASED;
        fault_q.tile  <= TILE_FIELD_W'(grant_tile);
        fault_q.round <= readout_round_q[grant_tile];
      end else if (health_frame_fault_ready_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign frame_health_fault_valid_o = fault_valid_q;
  assign frame_health_fault_o = fault_q;

  // Checked commands
  tile_t check_tile_a;
  tile_t check_tile_b;
  logic check_measure;
  logic check_merge;
  logic check_frame;
  logic check_fence;
  logic check_release;
  logic [NUM_TILES-1:0] check_tiles;
  tile_t check_low_tile;
  result_word_t check_word;
  outcome_info_t check_outcome_info;
  frame_info_t check_frame_info;
  error_info_t check_error_info;

  assign check_tile_a = cmd_frame_cmd_i.tile_a[TILE_W-1:0];
  assign check_tile_b = cmd_frame_cmd_i.tile_b[TILE_W-1:0];

  // Accepted commands by opcode; merges exist in variant A only
  assign check_measure = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_MEASURE);
  assign check_merge = SURGERY_EN && cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_MERGE);
  assign check_frame = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_FRAME);
  assign check_fence = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_FENCE);
  assign check_release = cmd_frame_valid_i && cmd_frame_accept_i &&
      ((cmd_frame_cmd_i.opcode == OP_ALLOC) || (cmd_frame_cmd_i.opcode == OP_SPLIT));

  // Name the tiles of an outcome or FENCE; a merge outcome counts as its lower tile
  always_comb begin
    check_tiles = '0;
    check_tiles[check_tile_a] = 1'b1;
    if (check_merge || check_fence) begin
      check_tiles[check_tile_b] = 1'b1;
    end
    check_low_tile = (check_merge && (check_tile_b < check_tile_a)) ? check_tile_b : check_tile_a;
  end

  // Form the word of the command; a readout outcome gets its value later
  always_comb begin
    check_outcome_info = '0;
    check_outcome_info.readout = check_measure;
    check_outcome_info.basis = cmd_frame_cmd_i.basis;

    check_frame_info = '0;
    check_frame_info.frame_x = frame_x_q[check_tile_a];
    check_frame_info.frame_z = frame_z_q[check_tile_a];
    check_frame_info.untrusted = untrusted_q[check_tile_a];
    check_frame_info.live = live_q[check_tile_a];

    check_error_info = '0;
    check_error_info.code = cmd_frame_error_i;

    check_word = '0;
    check_word.id = cmd_frame_cmd_i.id;
    check_word.tile_a = cmd_frame_cmd_i.tile_a;
    check_word.tile_b = cmd_frame_cmd_i.tile_b;
    check_word.round = cmd_frame_cmd_i.round;
    if (!cmd_frame_accept_i) begin
      check_word.kind = RES_ERROR;
      check_word.info = check_error_info;
    end else if (check_frame) begin
      check_word.kind  = RES_FRAME;
      check_word.info  = check_frame_info;
      check_word.round = committed_q[check_tile_a];
    end else if (check_fence) begin
      check_word.kind = RES_FENCE;
    end else begin
      check_word.kind = RES_OUTCOME;
      check_word.info = check_outcome_info;
    end
  end

  // Merge outcomes and split byproducts, variant A only
  logic check_split;
  logic check_split_wait;
  logic [RESULT_SLOTS-1:0] split_clear;
  logic [RESULT_SLOTS-1:0] slot_hold;
  logic [RESULT_SLOTS-1:0] merge_form;
  logic [RESULT_SLOTS-1:0] merge_value;
  logic [RESULT_SLOTS-1:0] merge_untrusted;

  assign check_split = SURGERY_EN && cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_SPLIT);

  if (SURGERY_EN) begin : g_merge
    // Take every seam result; the merge unit registers it
    assign frame_sched_seam_ready_o = run_q;

    psc_frame_merge u_merge (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .frame_merge_check_valid_i(cmd_frame_valid_i),
        .frame_merge_check_slot_i(cmd_frame_slot_i),
        .frame_merge_check_cmd_i(cmd_frame_cmd_i),
        .frame_merge_check_merge_i(check_merge),
        .frame_merge_check_split_i(check_split),
        .frame_merge_check_close_i(check_merge || check_measure),
        .frame_merge_check_tiles_i(check_tiles),
        .merge_frame_check_wait_o(check_split_wait),
        .frame_merge_start_valid_i(event_start && !event_stall),
        .frame_merge_split_valid_i(event_split && !event_stall),
        .frame_merge_event_i(event_q),
        .frame_merge_seam_valid_i(sched_frame_seam_valid_i && frame_sched_seam_ready_o),
        .frame_merge_seam_i(sched_frame_seam_i),
        .frame_merge_seg_request_i(segment_wait),
        .frame_merge_seg_round_i(segment_round_q),
        .merge_frame_seg_apply_o(segment_apply),
        .frame_merge_seg_term_i(segment_term),
        .frame_merge_seg_high_i(segment_high),
        .frame_merge_seg_offset_i(segment_offset),
        .frame_merge_alloc_i(alloc_hit),
        .frame_merge_end_valid_i(end_valid_q && !end_hold),
        .frame_merge_end_tile_i(end_q.tile),
        .frame_merge_end_first_i(end_q.first_round),
        .frame_merge_end_round_i(end_q.last_round),
        .frame_merge_end_term_i({frame_z_q[end_q.tile], frame_x_q[end_q.tile]}),
        .frame_merge_end_high_i(frame_high_q[end_q.tile]),
        .frame_merge_end_offset_i(offset_q[end_q.tile]),
        .frame_merge_untrusted_i(untrusted_q),
        .merge_frame_fold_valid_o(fold_valid),
        .merge_frame_fold_owner_o(fold_owner),
        .merge_frame_fold_partner_o(fold_partner),
        .merge_frame_fold_vertical_o(fold_vertical),
        .merge_frame_fold_value_o(fold_value),
        .merge_frame_fold_owner_closure_o(fold_owner_closure),
        .merge_frame_fold_partner_closure_o(fold_partner_closure),
        .merge_frame_lost_o(seam_lost),
        .merge_queue_split_clear_o(split_clear),
        .merge_queue_hold_o(slot_hold),
        .merge_queue_form_o(merge_form),
        .merge_queue_form_value_o(merge_value),
        .merge_queue_form_untrusted_o(merge_untrusted)
    );
  end else begin : g_no_merge
    // Take seam results without effect; variant B has no merges
    assign frame_sched_seam_ready_o = run_q;
    assign check_split_wait = 1'b0;
    assign segment_apply = '0;
    assign fold_valid = 1'b0;
    assign fold_owner = '0;
    assign fold_partner = '0;
    assign fold_vertical = 1'b0;
    assign fold_value = 1'b0;
    assign fold_owner_closure = 1'b0;
    assign fold_partner_closure = 1'b0;
    assign seam_lost = '0;
    assign split_clear = '1;
    assign slot_hold = '0;
    assign merge_form = '0;
    assign merge_value = '0;
    assign merge_untrusted = '0;

    logic unused_merge;
    assign unused_merge = ^{
      sched_frame_seam_valid_i,
      sched_frame_seam_i,
      cmd_frame_cmd_i.length,
      check_split,
      event_start,
      event_split,
      segment_round_q,
      segment_term,
      segment_high,
      segment_offset,
      end_q.first_round,
      event_q.closure,
      frame_high_q
    };
  end

  psc_result_queue u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .frame_queue_run_i(run_q),
      .frame_cmd_slot_free_o(frame_cmd_slot_free_o),
      .frame_cmd_slot_o(frame_cmd_slot_o),
      .cmd_frame_slot_take_i(cmd_frame_slot_take_i),
      .cmd_frame_slot_take_index_i(cmd_frame_slot_take_index_i),
      .frame_queue_check_valid_i(cmd_frame_valid_i),
      .frame_queue_check_slot_i(cmd_frame_slot_i),
      .frame_queue_check_word_i(check_word),
      .frame_queue_check_release_i(check_release),
      .frame_queue_check_reply_i(!cmd_frame_accept_i || check_frame),
      .frame_queue_check_fence_i(check_fence),
      .frame_queue_check_outcome_i(check_measure || check_merge),
      .frame_queue_check_measure_i(check_measure),
      .frame_queue_check_tiles_i(check_tiles),
      .frame_queue_check_low_tile_i(check_low_tile),
      .frame_queue_check_split_wait_i(check_split_wait),
      .frame_queue_split_clear_i(split_clear),
      .frame_queue_hold_i(slot_hold),
      .queue_frame_head_valid_o(head_valid),
      .queue_frame_head_basis_o(head_basis),
      .frame_queue_form_i(form),
      .frame_queue_form_value_i(form_value),
      .frame_queue_form_untrusted_i(form_untrusted),
      .frame_queue_merge_form_i(merge_form),
      .frame_queue_merge_value_i(merge_value),
      .frame_queue_merge_untrusted_i(merge_untrusted),
      .res_tvalid_o(res_tvalid_o),
      .res_tready_i(res_tready_i),
      .res_tdata_o(res_tdata_o)
  );

  // Each decoder commits its own tile, which the checker holds to the port, and the
  // controller has already checked the fields that no reply carries
  logic unused_inputs;
  logic [NUM_TILES-1:0] unused_commit_tiles;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_unused
    assign unused_commit_tiles[t] = ^commit_q[t].tile;
  end

  assign unused_inputs = ^{unused_commit_tiles, cmd_frame_cmd_i.distance, cmd_frame_cmd_i.reserved};

endmodule
