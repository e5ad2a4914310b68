// Seam window scheduler

module psc_seam_sched
  import psc_pkg::*;
#(
    parameter  int unsigned ENTRIES      = 8,
    parameter  int unsigned RESULT_DEPTH = 4,
    parameter  int unsigned FAULT_DEPTH  = 4,
    localparam int unsigned LateEventsW  = $clog2(2 * ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Current round and the thresholds of the last round boundary
    input round_t       link_sched_round_i,
    input logic   [7:0] sched_soft_field_i,
    input logic   [7:0] sched_hard_field_i,
    input logic   [8:0] sched_hard_floor_i,
    input logic   [3:0] sched_ahead_rounds_i,

    // Tiles, rounds and distance of each accepted MERGE
    input logic                   merge_seam_valid_i,
    input tile_t                  merge_seam_tile_a_i,
    input tile_t                  merge_seam_tile_b_i,
    input round_t                 merge_seam_start_i,
    input logic [MERGE_LEN_W-1:0] merge_seam_length_i,
    input distance_t              merge_seam_distance_i,

    // Built rounds and the committed rounds of every tile
    input logic         [NUM_TILES-1:0] build_sched_built_valid_i,
    input built_round_t [NUM_TILES-1:0] build_sched_built_i,
    input round_t       [NUM_TILES-1:0] tile_seam_committed_round_i,

    // Last layer of each tile's window whose commit region holds a seam window's last layer
    output round_t                 seam_tile_cover_round_o,
    input  logic   [NUM_TILES-1:0] tile_seam_cover_found_i,
    input  round_t [NUM_TILES-1:0] tile_seam_cover_last_i,

    // Seam decoders
    output logic            [NUM_SEAM_ENGINES-1:0] sched_seam_job_valid_o,
    input  logic            [NUM_SEAM_ENGINES-1:0] seam_sched_job_ready_i,
    output seam_job_t       [NUM_SEAM_ENGINES-1:0] sched_seam_job_o,
    output logic            [NUM_SEAM_ENGINES-1:0] sched_seam_abort_o,
    input  logic            [NUM_SEAM_ENGINES-1:0] seam_sched_done_valid_i,
    output logic            [NUM_SEAM_ENGINES-1:0] sched_seam_done_ready_o,
    input  dec_done_t       [NUM_SEAM_ENGINES-1:0] seam_sched_done_i,
    input  logic            [NUM_SEAM_ENGINES-1:0] seam_sched_commit_valid_i,
    output logic            [NUM_SEAM_ENGINES-1:0] sched_seam_commit_ready_o,
    input  commit_rec_t     [NUM_SEAM_ENGINES-1:0] seam_sched_commit_i,
    input  seam_row_error_t [NUM_SEAM_ENGINES-1:0] seam_sched_row_error_i,
    input  seam_carry_t     [NUM_SEAM_ENGINES-1:0] seam_sched_carry_i,

    // Rebuilds of tile rows that a seam window read uncorrectable, one port per tile
    output logic         [NUM_TILES-1:0] seam_arb_rebuild_valid_o,
    output rebuild_req_t [NUM_TILES-1:0] seam_arb_rebuild_o,
    input  logic         [NUM_TILES-1:0] arb_seam_rebuild_grant_i,
    input  logic         [NUM_TILES-1:0] arb_seam_rebuilt_valid_i,
    input  logic         [NUM_TILES-1:0] build_seam_rebuilt_failed_i,
    input  logic         [NUM_TILES-1:0] arb_seam_busy_i,

    // Seam results to the frame unit
    output logic         sched_frame_seam_valid_o,
    input  logic         frame_sched_seam_ready_i,
    output seam_result_t sched_frame_seam_o,

    // Fault records
    output logic          seam_health_fault_valid_o,
    input  logic          health_seam_fault_ready_i,
    output fault_record_t seam_health_fault_o,

    // Window events and late windows, one flag per entry
    output logic                   seam_sched_done_o,
    output logic                   seam_sched_abort_o,
    output logic                   seam_sched_restart_o,
    output logic [LateEventsW-1:0] seam_sched_late_events_o,
    output logic [    ENTRIES-1:0] seam_sched_late_o
);

  localparam int unsigned EntryW = $clog2(ENTRIES);
  localparam int unsigned EngineW = $clog2(NUM_SEAM_ENGINES);
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned Sources = NUM_SEAM_ENGINES + ENTRIES;
  localparam int unsigned GridCols = 4;
  localparam int unsigned RebuildMargin = 4;

  typedef logic [LAYER_COUNT_W-1:0] layers_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [EngineW-1:0] engine_t;

  typedef struct packed {
    tile_t owner;
    tile_t partner;
    logic vertical;
    logic [1:0] merge_slot;
    round_t merge_start;
    round_t merge_end;
    distance_t distance;
  } merge_t;

  // Track each tile's rounds that are both built and committed. A tile window that passes its
  // hard deadline counts its rounds as committed also while its builder still waits for a lost
  // round before them, and a seam window must not read rows that are not yet built.
  round_t [NUM_TILES-1:0] built_q;
  round_t [NUM_TILES-1:0] through_q;
  logic   [NUM_TILES-1:0] built_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q      <= '1;
      through_q    <= '1;
      built_seen_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (build_sched_built_valid_i[t]) begin
          built_q[t]      <= build_sched_built_i[t].round;
          built_seen_q[t] <= 1'b1;
        end
        through_q[t] <= round_reached_by(tile_seam_committed_round_i[t], built_q[t]) ?
            tile_seam_committed_round_i[t] : built_q[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge starts
  // ---------------------------------------------------------------------------

  typedef struct packed {
    round_t start;
    logic [MERGE_LEN_W-1:0] length;
    distance_t distance;
    logic vertical;
  } queued_t;

  // Queue each accepted MERGE for its owner, the lower tile, until the owner builds S or the
  // current round reaches it. Such a MERGE is in the owner's timed queue (4 commands) or was
  // promoted by the owner's builder as it starts S, so at most 5 wait here.
  localparam int unsigned QueueDepth = 2 * LAYOUT_QUEUE_DEPTH;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned QueuedW = $bits(queued_t);

  tile_t merge_owner;
  tile_t merge_partner;
  queued_t merge_push;
  logic [NUM_TILES-1:0] queue_push;
  logic [NUM_TILES-1:0] queue_empty;
  logic [NUM_TILES-1:0][QueueCountW-1:0] queue_count;
  queued_t [NUM_TILES-1:0] queue_head;

  assign merge_owner = (merge_seam_tile_a_i < merge_seam_tile_b_i) ? merge_seam_tile_a_i :
      merge_seam_tile_b_i;
  assign merge_partner = (merge_seam_tile_a_i < merge_seam_tile_b_i) ? merge_seam_tile_b_i :
      merge_seam_tile_a_i;
  assign merge_push = '{
          start: merge_seam_start_i,
          length: merge_seam_length_i,
          distance: merge_seam_distance_i,
          vertical: (merge_partner != merge_owner + tile_t'(1))
      };

  // Hold each owner's merge start until an entry takes it
  logic   [NUM_TILES-1:0] start_due;
  logic   [NUM_TILES-1:0] start_pending_q;
  merge_t [NUM_TILES-1:0] start_merge_q;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_owner
    logic [QueuedW-1:0] head_word;

    assign queue_push[t] = merge_seam_valid_i && (merge_owner == tile_t'(t));

    // Only a tile with an east or a south neighbour owns merges
    if ((t % GridCols != GridCols - 1) || (t + GridCols < NUM_TILES)) begin : g_owner_queue
      psc_reg_fifo #(
          .DATA_W(QueuedW),
          .DEPTH (QueueDepth)
      ) u_merge_fifo (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clear_i(1'b0),
          .push_i (queue_push[t]),
          .data_i (merge_push),
          .pop_i  (start_due[t]),
          .data_o (head_word),
          .empty_o(queue_empty[t]),
          .count_o(queue_count[t])
      );
    end else begin : g_no_queue
      assign head_word = '0;
      assign queue_empty[t] = 1'b1;
      assign queue_count[t] = '0;
    end

    // Start the merge's entry when the owner has built S or the current round reaches S, whichever
    // comes first. The build comes first when the owner's stream leads the current round, and the
    // current round when the owner's builder waits for a lost round.
    assign queue_head[t] = queued_t'(head_word);
    assign start_due[t] = !queue_empty[t] && !start_pending_q[t] &&
        (round_reached_by(queue_head[t].start, link_sched_round_i) ||
         (built_seen_q[t] && round_reached_by(queue_head[t].start, built_q[t])));
  end

  logic start_take;
  tile_t start_tile;
  logic [ENTRIES-1:0] free_q;
  logic free_found_q;
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (start_due[t]) begin
          start_pending_q[t] <= 1'b1;
        end else if (start_take && (start_tile == tile_t'(t))) begin
          start_pending_q[t] <= 1'b0;
        end
      end
    end
  end

  // Take the partner from the merge's side: east for a ZZ seam, south for an XX seam
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_start
    localparam logic [1:0] EastSlot = pair_merge_slot(GridCols, t, t + 1);
    localparam logic [1:0] SouthSlot = pair_merge_slot(GridCols, t, t + GridCols);

    logic vertical;

    assign vertical = queue_head[t].vertical;

    always_ff @(posedge clk_i) begin
      if (start_due[t]) begin
        start_merge_q[t] <= '{
            owner: tile_t'(t),
            partner: vertical ? tile_t'(t + GridCols) : tile_t'(t + 1),
            vertical: vertical,
            merge_slot: vertical ? SouthSlot : EastSlot,
            merge_start: queue_head[t].start,
            merge_end: queue_head[t].start + round_t'(queue_head[t].length),
            distance: queue_head[t].distance
        };
      end
    end
  end

  round_t [NUM_TILES-1:0] start_merge_start;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_start_round
    assign start_merge_start[t] = start_merge_q[t].merge_start;
  end

  // Mark the owner and partner of each start in a tile mask, so that dispatch decodes no tile
  // number
  logic [NUM_TILES-1:0][NUM_TILES-1:0] start_tiles;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      start_tiles[t] = '0;
      start_tiles[t][start_merge_q[t].owner] = 1'b1;
      start_tiles[t][start_merge_q[t].partner] = 1'b1;
    end
  end

  // Pick the lowest waiting owner
  always_comb begin
    start_tile = '0;
    for (int t = NUM_TILES - 1; t >= 0; t--) begin
      if (start_pending_q[t]) begin
        start_tile = tile_t'(t);
      end
    end
  end

  // Pick the lowest free entry a cycle ahead, one-hot, so that a new entry's lookups and window
  // state are not behind a search of the entries. An entry that retires is free a cycle later.
  logic [ENTRIES-1:0] free_next;

  always_comb begin
    logic [ENTRIES-1:0] open;
    open = ~valid_q & ~alloc;
    free_next = open & (~open + ENTRIES'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
      free_found_q <= 1'b0;
    end else begin
      free_q <= free_next;
      free_found_q <= free_next != '0;
    end
  end

  assign start_take = (|start_pending_q) && free_found_q;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // Late windows ahead of the current one stay within the current window's ring limit, so at
  // most 20 of them at d = 3
  localparam int unsigned AheadW = $clog2(RING_SLOTS / 3 + 1);

  typedef logic [AheadW-1:0] ahead_t;

  merge_t [ENTRIES-1:0] merge_q;
  round_t [ENTRIES-1:0] first_q;
  seam_carry_t [ENTRIES-1:0] carry_q;
  logic [ENTRIES-1:0] sent_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][NUM_TILES-1:0] tiles_q;

  // Window of each entry, stage 1
  round_t [ENTRIES-1:0] last_q;
  round_t [ENTRIES-1:0] due_q;
  logic [ENTRIES-1:0] due_valid_q;
  round_t [ENTRIES-1:0] limit_q;
  layers_t [ENTRIES-1:0] layers_q;
  layers_t [ENTRIES-1:0] commit_q;
  logic [ENTRIES-1:0] final_q;

  // Stage 2
  logic [ENTRIES-1:0] ready_q;
  logic [ENTRIES-1:0] ring_q;
  logic [ENTRIES-1:0] rebuild_late_q;

  // Entries waiting for rebuilds, and those whose rebuild failed
  logic [ENTRIES-1:0] rebuild_failed_q;
  logic [ENTRIES-1:0] rebuild_busy;
  logic [ENTRIES-1:0] rebuild_ungranted;
  logic [ENTRIES-1:0] tile_busy;

  logic [ENTRIES-1:0] settled;
  logic [ENTRIES-1:0] change;
  logic [ENTRIES-1:0] late;
  logic [ENTRIES-1:0] late_rise;
  logic [ENTRIES-1:0] hard;
  logic [ENTRIES-1:0] late_next;
  logic [ENTRIES-1:0] hard_next;
  logic [ENTRIES-1:0] abort_due;
  logic [ENTRIES-1:0] end_here;
  logic [ENTRIES-1:0] advance;
  logic [ENTRIES-1:0] retire;
  logic [ENTRIES-1:0] restart;
  logic [ENTRIES-1:0] dispatch;
  logic [ENTRIES-1:0] window_ok;
  logic [ENTRIES-1:0] window_ended;
  engine_t end_engine;
  logic [ENTRIES-1:0] cover_answer;

  // Front window of each merge: the first window after the current one that is not yet known to
  // be late. Every window between the two is late, because L never decreases from one window of
  // a merge to the next.
  round_t [ENTRIES-1:0] front_q;
  ahead_t [ENTRIES-1:0] ahead_q;
  round_t [ENTRIES-1:0] front_last_q;
  logic [ENTRIES-1:0] front_exists_q;
  logic [ENTRIES-1:0] front_settled;
  logic [ENTRIES-1:0] front_change;
  logic [ENTRIES-1:0] front_step;
  logic [ENTRIES-1:0] front_tracked;
  logic [ENTRIES-1:0] front_answer;
  logic [ENTRIES-1:0] front_late_rise;
  logic [ENTRIES-1:0] swap;

  // Ask the tiles for the windows whose commit regions hold the last layers of each entry's
  // current and front windows, one question per cycle and all the time, because a tile window
  // that is not yet settled can still change. The question leaves from a flop and the tiles
  // answer two cycles later. An answer counts only if its window did not change since the
  // question.
  localparam int unsigned CoverLatency = 3;
  localparam int unsigned CoverSlotW = EntryW + 1;

  logic [CoverSlotW-1:0] cover_pointer_q;
  entry_t cover_entry;
  logic cover_front;
  logic cover_ask;
  logic [ENTRIES-1:0] cover_stale_q;
  logic [ENTRIES-1:0] front_stale_q;
  logic [CoverLatency-1:0] cover_wait_q;
  logic [CoverLatency-1:0][CoverSlotW-1:0] cover_slot_q;
  round_t cover_round_q;

  assign cover_entry = cover_pointer_q[CoverSlotW-1:1];
  assign cover_front = cover_pointer_q[0];
  assign cover_ask = cover_front ? (front_settled[cover_entry] && !front_change[cover_entry] &&
      front_exists_q[cover_entry]) : (settled[cover_entry] && !change[cover_entry]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_round_q <= '0;
    end else begin
      cover_round_q <= cover_front ? front_last_q[cover_entry] : last_q[cover_entry];
    end
  end

  assign seam_tile_cover_round_o = cover_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_pointer_q <= '0;
      cover_stale_q <= '0;
      front_stale_q <= '0;
      cover_wait_q <= '0;
      cover_slot_q <= '0;
    end else begin
      cover_pointer_q <= cover_pointer_q + CoverSlotW'(1);
      cover_wait_q <= {cover_wait_q[CoverLatency-2:0], cover_ask};
      cover_slot_q <= {cover_slot_q[CoverLatency-2:0], cover_pointer_q};
      for (int i = 0; i < ENTRIES; i++) begin
        if (change[i]) begin
          cover_stale_q[i] <= 1'b1;
        end else if (cover_ask && !cover_front && (cover_entry == entry_t'(i))) begin
          cover_stale_q[i] <= 1'b0;
        end
        if (front_change[i]) begin
          front_stale_q[i] <= 1'b1;
        end else if (cover_ask && cover_front && (cover_entry == entry_t'(i))) begin
          front_stale_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic here;
      here = cover_wait_q[CoverLatency-1] &&
          (cover_slot_q[CoverLatency-1][CoverSlotW-1:1] == entry_t'(i));
      cover_answer[i] = here && !cover_slot_q[CoverLatency-1][0] && !cover_stale_q[i] &&
          !change[i];
      front_answer[i] = here && cover_slot_q[CoverLatency-1][0] && !front_stale_q[i] &&
          !front_change[i];
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic [SettleCycles-1:0] change_q;
    logic [SettleCycles-1:0] front_change_q;
    round_t split_ahead;
    round_t full_last;
    round_t front_ahead;
    round_t front_full_last;
    layers_t twice_distance;
    logic final_d;
    logic front_final_d;
    logic front_exists_d;

    assign alloc[i] = start_take && free_q[i];
    assign change[i] = alloc[i] || advance[i] || retire[i];

    // The front moves on when it is found late, and to the window after the new current one when
    // the merge advances onto it
    assign swap[i] = advance[i] && (ahead_q[i] == '0);
    assign front_change[i] = alloc[i] || front_step[i] || swap[i];

    // Entry state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        sent_q[i]  <= 1'b0;
      end else if (alloc[i]) begin
        valid_q[i] <= 1'b1;
        sent_q[i]  <= 1'b0;
      end else if (retire[i]) begin
        valid_q[i] <= 1'b0;
        sent_q[i]  <= 1'b0;
      end else if (dispatch[i]) begin
        sent_q[i] <= 1'b1;
      end else if (advance[i] || restart[i]) begin
        sent_q[i] <= 1'b0;
      end
    end

    // Keep the merge's carry row: the engine's carry of a committed window, zero after an abort.
    // The engine holds its carry until the scheduler takes its done, and a restart keeps the row.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carry_q[i] <= '0;
      end else if (alloc[i]) begin
        carry_q[i] <= '0;
      end else if (window_ended[i]) begin
        carry_q[i] <= window_ok[i] ? seam_sched_carry_i[end_engine] : '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc[i]) begin
        merge_q[i] <= start_merge_q[start_tile];
        first_q[i] <= start_merge_q[start_tile].merge_start;
        tiles_q[i] <= start_tiles[start_tile];
      end else if (advance[i]) begin
        first_q[i] <= first_q[i] + round_t'(merge_q[i].distance);
      end
    end

    // Count the late windows between the current and the front window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_q[i] <= '0;
        ahead_q[i] <= '0;
      end else if (alloc[i]) begin
        front_q[i] <= start_merge_q[start_tile].merge_start +
            round_t'(start_merge_q[start_tile].distance);
        ahead_q[i] <= '0;
      end else begin
        if (front_step[i] || swap[i]) begin
          front_q[i] <= front_q[i] + round_t'(merge_q[i].distance);
        end
        if (!swap[i]) begin
          ahead_q[i] <= ahead_q[i] + ahead_t'(front_step[i]) - ahead_t'(advance[i]);
        end
      end
    end

    // Mark every valid entry older than a new one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[i] <= '0;
      end else if (alloc[i]) begin
        older_q[i] <= valid_q & ~retire;
      end else begin
        older_q[i] <= older_q[i] & ~retire;
      end
    end

    // Stage 1: a full window of 2d layers, or the final window through the split round
    assign twice_distance = layers_t'({merge_q[i].distance, 1'b0});
    assign split_ahead = merge_q[i].merge_end - first_q[i];
    assign full_last = first_q[i] + round_t'(twice_distance) - round_t'(1);
    assign final_d = !split_ahead[ROUND_W-1] && (split_ahead < round_t'(twice_distance));

    // The front window exists while the window before it is not final
    assign front_ahead = merge_q[i].merge_end - front_q[i];
    assign front_full_last = front_q[i] + round_t'(twice_distance) - round_t'(1);
    assign front_final_d = front_ahead < round_t'(twice_distance);
    assign front_exists_d = !front_ahead[ROUND_W-1] &&
        (front_ahead >= round_t'(merge_q[i].distance));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q[i] <= '0;
        front_last_q[i] <= '0;
        front_exists_q[i] <= 1'b0;
        limit_q[i] <= '0;
        layers_q[i] <= '0;
        commit_q[i] <= '0;
        final_q[i] <= 1'b0;
      end else begin
        last_q[i] <= final_d ? merge_q[i].merge_end : full_last;
        front_last_q[i] <= front_final_d ? merge_q[i].merge_end : front_full_last;
        front_exists_q[i] <= front_exists_d;
        limit_q[i] <= first_q[i] + round_t'(RING_SLOTS - 1) - round_t'(sched_ahead_rounds_i);
        layers_q[i] <= final_d ? layers_t'(split_ahead) + layers_t'(1) : twice_distance;
        commit_q[i] <= final_d ? layers_t'(split_ahead) + layers_t'(1) :
            layers_t'(merge_q[i].distance);
        final_q[i] <= final_d;
      end
    end

    // Stage 2: ready once both tiles have built and committed through the last layer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[i] <= 1'b0;
        ring_q[i] <= 1'b0;
        rebuild_late_q[i] <= 1'b0;
      end else begin
        ready_q[i] <= round_reached_by(
            last_q[i], through_q[merge_q[i].owner]
        ) && round_reached_by(
            last_q[i], through_q[merge_q[i].partner]
        );
        ring_q[i] <= round_reached_by(limit_q[i], link_sched_round_i);
        rebuild_late_q[i] <= round_reached_by(limit_q[i] - round_t'(RebuildMargin),
            link_sched_round_i);
      end
    end

    // Stage 3: the last layer of each tile's window whose commit region holds the last layer of
    // the current and of the front window. Two banks hold the lookups of the two windows. When the
    // merge advances onto the front window, its bank becomes the current one, so that no lookup
    // is copied on the end path; when it advances onto a window behind the front, that window is
    // looked up again. A tile that does not find the window keeps the last answer.
    logic              bank_q;
    logic   [1:0][1:0] bank_known_q;
    round_t [1:0][1:0] bank_last_q;
    logic   [1:0]      bank_answer;
    logic   [1:0]      cover_known;
    round_t [1:0]      cover_last;
    logic   [1:0]      front_known;
    round_t [1:0]      front_cover_last;
    tile_t  [1:0]      cover_tile;
    logic              front_due_valid_q;
    round_t            front_due_q;

    assign cover_tile = {merge_q[i].partner, merge_q[i].owner};
    assign cover_known = bank_known_q[bank_q];
    assign cover_last = bank_last_q[bank_q];
    assign front_known = bank_known_q[!bank_q];
    assign front_cover_last = bank_last_q[!bank_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= 1'b0;
      end else if (swap[i]) begin
        bank_q <= !bank_q;
      end
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic current;
      logic forget;

      // Forget the current bank when the merge advances and the front bank when the front moves
      // past its window; a swap keeps the front's lookups as the new current ones
      assign current = (bank_q == 1'(bank));
      assign forget = alloc[i] || (current ? advance[i] : (front_step[i] && !swap[i]));
      assign bank_answer[bank] = current ? cover_answer[i] : front_answer[i];

      for (genvar side = 0; side < 2; side++) begin : g_side
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            bank_known_q[bank][side] <= 1'b0;
            bank_last_q[bank][side]  <= '0;
          end else if (forget) begin
            bank_known_q[bank][side] <= 1'b0;
          end else if (bank_answer[bank] && tile_seam_cover_found_i[cover_tile[side]]) begin
            bank_known_q[bank][side] <= 1'b1;
            bank_last_q[bank][side]  <= tile_seam_cover_last_i[cover_tile[side]];
          end
        end
      end
    end

    // Count the deadlines from the later of the two
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_valid_q[i] <= 1'b0;
        due_q[i] <= '0;
        front_due_valid_q <= 1'b0;
        front_due_q <= '0;
      end else begin
        due_valid_q[i] <= &cover_known;
        due_q[i] <= round_reached_by(cover_last[1], cover_last[0]) ? cover_last[0] : cover_last[1];
        front_due_valid_q <= &front_known;
        front_due_q <= round_reached_by(
            front_cover_last[1], front_cover_last[0]
        ) ? front_cover_last[0] : front_cover_last[1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        change_q <= '1;
        front_change_q <= '1;
      end else begin
        change_q <= {change_q[SettleCycles-2:0], change[i]};
        front_change_q <= {front_change_q[SettleCycles-2:0], front_change[i]};
      end
    end

    // A window that changes now keeps its old values for this cycle, which stay safe to act on
    assign settled[i] = valid_q[i] && (change_q == '0);
    assign front_settled[i] = valid_q[i] && (front_change_q == '0);

    // Mark the front tracked once both tiles have answered for it and its deadline compare has
    // seen the answer. A tile answers without the window only while that window cannot turn late
    // at the next round boundary, so the front's late flag is then right as well.
    logic [CoverLatency-1:0] front_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_seen_q <= '0;
      end else if (front_change[i]) begin
        front_seen_q <= '0;
      end else begin
        front_seen_q <= {front_seen_q[CoverLatency-2:0], front_answer[i] || front_seen_q[0]};
      end
    end

    assign front_tracked[i] = (ahead_q[i] != '0) ||
        (front_settled[i] && (!front_exists_q[i] || front_seen_q[CoverLatency-1]));

    // Deadlines of the current window. When the merge advances onto the front window, the
    // compare starts at once from the front's lookups, so that a window that turns late at the
    // boundary of the advance raises its flag in time. A window behind the front is late already.
    logic front_late_next;
    round_t swap_elapsed;

    assign swap_elapsed = link_sched_round_i - front_due_q;

    psc_sched_deadline u_deadline (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .link_sched_round_i          (link_sched_round_i),
        .sched_soft_field_i          (sched_soft_field_i),
        .sched_hard_field_i          (sched_hard_field_i),
        .sched_hard_floor_i          (sched_hard_floor_i),
        .tile_deadline_valid_i       (valid_q[i]),
        .tile_deadline_stable_i      (settled[i] && due_valid_q[i]),
        .tile_deadline_load_i        (alloc[i] || advance[i]),
        .tile_deadline_load_fresh_i  (swap[i] && front_due_valid_q),
        .tile_deadline_late_preset_i (advance[i] && (!swap[i] || front_late_next)),
        .tile_deadline_aborted_i     (abort_due[i]),
        .tile_deadline_last_round_i  (due_q[i]),
        .tile_deadline_load_elapsed_i(swap_elapsed),
        .tile_deadline_distance_i    (merge_q[i].distance),
        .deadline_tile_late_o        (late[i]),
        .deadline_tile_late_rise_o   (late_rise[i]),
        .deadline_tile_hard_o        (hard[i]),
        .deadline_tile_late_next_o   (late_next[i]),
        .deadline_tile_hard_next_o   (hard_next[i])
    );

    // Deadlines of the front window. A front found late moves on at once, and its window counts
    // among the late windows ahead.
    logic front_late;
    logic front_hard;
    logic front_hard_next;

    psc_sched_deadline u_deadline_front (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .link_sched_round_i          (link_sched_round_i),
        .sched_soft_field_i          (sched_soft_field_i),
        .sched_hard_field_i          (sched_hard_field_i),
        .sched_hard_floor_i          (sched_hard_floor_i),
        .tile_deadline_valid_i       (valid_q[i] && front_exists_q[i]),
        .tile_deadline_stable_i      (front_settled[i] && front_due_valid_q),
        .tile_deadline_load_i        (front_change[i]),
        .tile_deadline_load_fresh_i  (1'b0),
        .tile_deadline_late_preset_i (1'b0),
        .tile_deadline_aborted_i     (1'b0),
        .tile_deadline_last_round_i  (front_due_q),
        .tile_deadline_load_elapsed_i('0),
        .tile_deadline_distance_i    (merge_q[i].distance),
        .deadline_tile_late_o        (front_late),
        .deadline_tile_late_rise_o   (front_late_rise[i]),
        .deadline_tile_hard_o        (front_hard),
        .deadline_tile_late_next_o   (front_late_next),
        .deadline_tile_hard_next_o   (front_hard_next)
    );

    assign front_step[i] = front_late_rise[i];

    logic unused_front;
    assign unused_front = ^{front_late, front_hard, front_hard_next};

    // Abort a window at its hard deadline or before the link can overwrite its first row, a
    // window whose rows could not be rebuilt, and one whose rebuild would now start too late. End
    // such a window here only once the front is tracked, so that the late flag of the window
    // behind it is known when that window takes over.
    assign abort_due[i] = settled[i] && front_tracked[i] && (hard[i] || ring_q[i] ||
        rebuild_failed_q[i] || (rebuild_ungranted[i] && rebuild_late_q[i]));
    assign tile_busy[i] = (arb_seam_busy_i & tiles_q[i]) != '0;
    assign end_here[i] = abort_due[i] && !sent_q[i];
  end

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  entry_t [NUM_SEAM_ENGINES-1:0] flight_entry;
  logic [NUM_SEAM_ENGINES-1:0] engine_end;
  logic [ENTRIES-1:0] waiting;
  logic [ENTRIES-1:0] flight_abort;
  seam_job_t [ENTRIES-1:0] entry_job;
  logic [NUM_SEAM_ENGINES-1:0] engine_outcome_cut;
  logic [NUM_SEAM_ENGINES-1:0] engine_byproduct;
  logic [NUM_SEAM_ENGINES-1:0][1:0] engine_closure;

  // Flag the windows that wait for an engine, and those to abort once in flight. A window past
  // its hard deadline or ring limit is no longer dispatched, also while its end waits for the
  // front's lookup, and one in flight is aborted at once.
  assign waiting = settled & ready_q & ~sent_q & ~abort_due & ~hard & ~ring_q & ~rebuild_busy &
      ~tile_busy;
  assign flight_abort = settled & (hard | ring_q);

  // Form each entry's job from its registered state
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_job[i] = '{
          window: '{
              tile: merge_q[i].owner,
              first_round: first_q[i],
              num_layers: layers_q[i],
              commit_layers: commit_q[i],
              distance: merge_q[i].distance,
              final_window: final_q[i],
              clear_carry: 1'b1
          },
          carry: carry_q[i],
          partner: merge_q[i].partner,
          vertical: merge_q[i].vertical,
          merge_slot: merge_q[i].merge_slot,
          merge_start: merge_q[i].merge_start
      };
    end
  end

  psc_seam_sched_dispatch #(
      .ENTRIES(ENTRIES)
  ) u_dispatch (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .seam_dispatch_waiting_i    (waiting),
      .seam_dispatch_older_i      (older_q),
      .seam_dispatch_job_i        (entry_job),
      .seam_dispatch_abort_i      (flight_abort),
      .seam_dispatch_end_i        (engine_end),
      .sched_seam_job_valid_o     (sched_seam_job_valid_o),
      .seam_sched_job_ready_i     (seam_sched_job_ready_i),
      .sched_seam_job_o           (sched_seam_job_o),
      .sched_seam_abort_o         (sched_seam_abort_o),
      .seam_sched_commit_valid_i  (seam_sched_commit_valid_i),
      .sched_seam_commit_ready_o  (sched_seam_commit_ready_o),
      .seam_sched_commit_i        (seam_sched_commit_i),
      .dispatch_seam_taken_o      (dispatch),
      .dispatch_seam_flight_o     (flight_entry),
      .dispatch_seam_outcome_cut_o(engine_outcome_cut),
      .dispatch_seam_byproduct_o  (engine_byproduct),
      .dispatch_seam_closure_o    (engine_closure)
  );

  // ---------------------------------------------------------------------------
  // Window ends
  // ---------------------------------------------------------------------------

  // One end per cycle: dones of the engines first, then windows ended here, with room for their
  // records. A done waits until the front of its merge is tracked, as an end here does.
  logic [Sources-1:0] end_request;
  logic [NUM_SEAM_ENGINES-1:0] engine_tracked;
  logic end_valid;
  logic [$clog2(Sources)-1:0] end_source;
  logic record_room;

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_tracked
    assign engine_tracked[e] = front_tracked[flight_entry[e]];
  end

  assign end_request = {end_here, seam_sched_done_valid_i & engine_tracked};

  always_comb begin
    end_valid  = 1'b0;
    end_source = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (end_request[s]) begin
        end_valid  = record_room;
        end_source = ($clog2(Sources))'(s);
      end
    end
  end

  // Outcome of the granted end
  logic end_from_engine;
  entry_t end_entry;
  dec_status_e end_status;
  logic end_ok;
  logic end_restart;
  seam_row_error_t end_row_error;
  logic end_rebuild;

  assign end_from_engine = (end_source < ($clog2(Sources))'(NUM_SEAM_ENGINES));
  assign end_engine = engine_t'(end_source);
  assign end_entry = end_from_engine ? flight_entry[end_engine] : entry_t'(end_source - ($clog2(
      Sources
  ))'(NUM_SEAM_ENGINES));
  assign end_status = end_from_engine ? seam_sched_done_i[end_engine].status : DEC_ABORTED;

  // A row error of a tile word restarts the window after a rebuild; a seam store word cannot be
  // rebuilt, and a rebuild too close to the ring limit could write rows that the builder reuses
  assign end_row_error = seam_sched_row_error_i[end_engine];
  assign end_rebuild = end_valid && end_from_engine && (end_status == DEC_ROW_UNCORRECTABLE) &&
      !end_row_error.store && (end_row_error.owner || end_row_error.partner) &&
      !rebuild_late_q[end_entry];
  assign end_ok = end_valid && (end_status == DEC_OK);
  assign end_restart = end_rebuild || (end_valid && (end_status == DEC_TABLE_UNCORRECTABLE));

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_done
    assign engine_end[e] = end_valid && end_from_engine && (end_engine == engine_t'(e));
    assign sched_seam_done_ready_o[e] = engine_end[e];
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic granted;
      granted = end_valid && (end_entry == entry_t'(i));
      window_ended[i] = granted && !end_restart;
      window_ok[i] = granted && end_ok;
      restart[i] = granted && end_restart;
      retire[i] = window_ended[i] && final_q[i];
      advance[i] = window_ended[i] && !final_q[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuilds
  // ---------------------------------------------------------------------------

  tile_t [ENTRIES-1:0] entry_owner;
  tile_t [ENTRIES-1:0] entry_partner;
  round_t [ENTRIES-1:0] entry_end;
  distance_t [ENTRIES-1:0] entry_distance;
  rebuild_req_t [ENTRIES-1:0] entry_window;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_owner[i] = merge_q[i].owner;
      entry_partner[i] = merge_q[i].partner;
      entry_end[i] = merge_q[i].merge_end;
      entry_distance[i] = merge_q[i].distance;
      entry_window[i] = '{
          first_round: first_q[i],
          num_layers: layers_q[i],
          distance: merge_q[i].distance,
          patch_first: 1'b0
      };
    end
  end

  psc_seam_rebuild #(
      .ENTRIES(ENTRIES)
  ) u_rebuild (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .seam_rebuild_owner_i       (entry_owner),
      .seam_rebuild_partner_i     (entry_partner),
      .seam_rebuild_window_i      (entry_window),
      .seam_rebuild_change_i      (change),
      .seam_rebuild_start_i       (end_rebuild),
      .seam_rebuild_entry_i       (end_entry),
      .seam_rebuild_sides_i       ({end_row_error.partner, end_row_error.owner}),
      .seam_arb_rebuild_valid_o   (seam_arb_rebuild_valid_o),
      .seam_arb_rebuild_o         (seam_arb_rebuild_o),
      .arb_seam_rebuild_grant_i   (arb_seam_rebuild_grant_i),
      .arb_seam_rebuilt_valid_i   (arb_seam_rebuilt_valid_i),
      .build_seam_rebuilt_failed_i(build_seam_rebuilt_failed_i),
      .rebuild_seam_busy_o        (rebuild_busy),
      .rebuild_seam_ungranted_o   (rebuild_ungranted),
      .rebuild_seam_failed_o      (rebuild_failed_q)
  );

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  psc_seam_sched_record #(
      .RESULT_DEPTH(RESULT_DEPTH),
      .FAULT_DEPTH (FAULT_DEPTH)
  ) u_record (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .seam_record_valid_i      (end_valid),
      .seam_record_ok_i         (end_ok),
      .seam_record_restart_i    (end_restart),
      .seam_record_rebuild_i    (end_rebuild),
      .seam_record_owner_error_i(end_row_error.owner),
      .seam_record_owner_i      (merge_q[end_entry].owner),
      .seam_record_partner_i    (merge_q[end_entry].partner),
      .seam_record_vertical_i   (merge_q[end_entry].vertical),
      .seam_record_merge_start_i(merge_q[end_entry].merge_start),
      .seam_record_first_round_i(first_q[end_entry]),
      .seam_record_final_i      (final_q[end_entry]),
      .seam_record_outcome_cut_i(engine_outcome_cut[end_engine]),
      .seam_record_byproduct_i  (engine_byproduct[end_engine]),
      .seam_record_closure_i    (engine_closure[end_engine]),
      .record_seam_room_o       (record_room),
      .sched_frame_seam_valid_o (sched_frame_seam_valid_o),
      .frame_sched_seam_ready_i (frame_sched_seam_ready_i),
      .sched_frame_seam_o       (sched_frame_seam_o),
      .seam_health_fault_valid_o(seam_health_fault_valid_o),
      .health_seam_fault_ready_i(health_seam_fault_ready_i),
      .seam_health_fault_o      (seam_health_fault_o),
      .record_seam_done_o       (seam_sched_done_o),
      .record_seam_abort_o      (seam_sched_abort_o),
      .record_seam_restart_o    (seam_sched_restart_o)
  );

  // ---------------------------------------------------------------------------
  // Events and late windows
  // ---------------------------------------------------------------------------

  logic [LateEventsW-1:0] late_events;
  logic [LateEventsW-1:0] late_events_q;

  always_comb begin
    late_events = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      late_events = late_events + LateEventsW'(late_rise[i]) + LateEventsW'(front_late_rise[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_events_q <= '0;
    end else begin
      late_events_q <= late_events;
    end
  end

  assign seam_sched_late_events_o = late_events_q;
  // A window that has passed its hard deadline counts as ended once it can be aborted, and the
  // late windows ahead of it keep the flag up
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      seam_sched_late_o[i] = valid_q[i] && ((late[i] && !(hard[i] && front_tracked[i]) &&
          !abort_due[i]) || (ahead_q[i] != '0));
    end
  end

  logic unused_signals;
  assign unused_signals = ^{seam_sched_done_i, seam_sched_row_error_i, late_next, hard_next,
      queue_count, start_merge_start, entry_end, entry_distance, build_sched_built_i};

endmodule
