// Window scheduler

module psc_win_sched
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Timer and registers
    input round_t       link_sched_round_i,
    input logic   [7:0] csr_sched_soft_deadline_i,
    input logic   [7:0] csr_sched_hard_deadline_i,
    input logic   [7:0] csr_sched_replay_deadline_i,
    input logic   [3:0] csr_sched_ahead_rounds_i,

    // Checked commands, as the frame unit sees them
    input logic      cmd_sched_valid_i,
    input cmd_word_t cmd_sched_cmd_i,
    input logic      cmd_sched_accept_i,

    // Built rounds and the builder's release points
    input logic         [NUM_TILES-1:0] build_sched_built_valid_i,
    input built_round_t [NUM_TILES-1:0] build_sched_built_i,
    input round_t       [NUM_TILES-1:0] build_sched_released_round_i,

    // ALLOC and readout rounds of each tile's active patch, of its open or first queued patch and
    // of the patches queued behind the first queued MEASURE
    input link_patch_t [NUM_TILES-1:0]                    layout_sched_active_i,
    input link_patch_t [NUM_TILES-1:0]                    layout_sched_open_i,
    input link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_sched_later_i,

    // Tile decoders, decoder t serves tile t
    output logic      [NUM_TILES-1:0] sched_dec_job_valid_o,
    input  logic      [NUM_TILES-1:0] sched_dec_job_ready_i,
    output dec_job_t  [NUM_TILES-1:0] sched_dec_job_o,
    output logic      [NUM_TILES-1:0] sched_dec_abort_o,
    input  logic      [NUM_TILES-1:0] dec_sched_done_valid_i,
    output logic      [NUM_TILES-1:0] sched_dec_done_ready_o,
    input  dec_done_t [NUM_TILES-1:0] dec_sched_done_i,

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

    // Rebuilds of the rows of a tile or seam window that met an uncorrectable detector word
    output logic         [NUM_TILES-1:0] sched_build_rebuild_valid_o,
    output rebuild_req_t [NUM_TILES-1:0] sched_build_rebuild_o,
    input  logic         [NUM_TILES-1:0] build_sched_rebuilt_valid_i,
    input  logic         [NUM_TILES-1:0] build_sched_rebuilt_failed_i,

    // Link receiver
    output round_t [NUM_TILES-1:0] sched_link_released_round_o,
    input  logic   [NUM_TILES-1:0] link_sched_abort_i,
    input  round_t [NUM_TILES-1:0] link_sched_abort_round_i,

    // Windows that ended without a commit record, to the frame unit
    output logic        sched_frame_end_valid_o,
    input  logic        frame_sched_end_ready_i,
    output window_end_t sched_frame_end_o,

    // Seam window results, to the frame unit
    output logic         sched_frame_seam_valid_o,
    input  logic         frame_sched_seam_ready_i,
    output seam_result_t sched_frame_seam_o,

    // Health
    output logic          [NUM_LATE_SOURCES-1:0] sched_health_late_o,
    output logic                                 sched_health_window_done_o,
    output logic                                 sched_health_window_late_o,
    output logic                                 sched_health_window_abort_o,
    output logic                                 sched_health_window_restart_o,
    output logic                                 sched_health_fault_valid_o,
    input  logic                                 health_sched_fault_ready_i,
    output fault_record_t                        sched_health_fault_o,
    output logic                                 sched_health_seam_fault_valid_o,
    input  logic                                 health_sched_seam_fault_ready_i,
    output fault_record_t                        sched_health_seam_fault_o
);

  // Windows queued per tile. A window is queued once built or once the current round has passed
  // its last layer. The link receiver never overwrites a round after the release point, so the
  // built rounds stay within RING_SLOTS - 2 rounds of the oldest window's first round, and under
  // the ring occupancy rule the oldest window is aborted before the current round gets that far.
  // The first rounds of one tile's windows are at least 2 rounds apart: at most 31 windows. The
  // checker asserts that a window due for the queue always finds room.
  localparam int unsigned WindowSlots = 32;
  localparam int unsigned LateEventsW = $clog2(WindowSlots + 2);
  localparam int unsigned TilePatches = LATER_PATCHES + 2;

  localparam int unsigned FaultDepth = 4;
  localparam int unsigned EndDepth = 4;
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);
  localparam int unsigned EndCountW = $clog2(EndDepth + 1);
  localparam int unsigned SeamEntries = NUM_LATE_SOURCES - NUM_TILES;
  localparam int unsigned SeamLateW = $clog2(2 * SeamEntries + 1);
  localparam int unsigned DoneCountW = $clog2(NUM_TILES + 2);
  localparam int unsigned LateCountW = $clog2(NUM_TILES * (WindowSlots + 1) + 2 * SeamEntries + 1);
  localparam int unsigned PendingW = 10;
  localparam int unsigned FaultW = $bits(fault_record_t);
  localparam int unsigned EndW = $bits(window_end_t);

  typedef logic [LAYER_COUNT_W-1:0] layers_t;

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------

  // Take the register values in force at each round boundary
  round_t round_q;
  logic [7:0] soft_field_q;
  logic [7:0] hard_field_q;
  logic [8:0] hard_floor_q;
  logic [3:0] ahead_rounds_q;
  logic [7:0] replay_deadline;

  assign replay_deadline = (csr_sched_replay_deadline_i == '0) ? 8'd1 : csr_sched_replay_deadline_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
      soft_field_q <= '0;
      hard_field_q <= '0;
      hard_floor_q <= 9'(REPLAY_DEADLINE_RESET) + 9'd2;
      ahead_rounds_q <= AHEAD_ROUNDS_RESET;
    end else begin
      round_q <= link_sched_round_i;
      if (link_sched_round_i != round_q) begin
        soft_field_q   <= csr_sched_soft_deadline_i;
        hard_field_q   <= csr_sched_hard_deadline_i;
        hard_floor_q   <= 9'(replay_deadline) + 9'd2;
        ahead_rounds_q <= csr_sched_ahead_rounds_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocations
  // ---------------------------------------------------------------------------

  // Take each accepted ALLOC to its tile
  logic alloc_valid_q;
  tile_t alloc_tile_q;
  round_t alloc_round_q;
  distance_t alloc_distance_q;
  logic [NUM_TILES-1:0] alloc_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_tile_q <= '0;
      alloc_round_q <= '0;
      alloc_distance_q <= '0;
    end else begin
      alloc_valid_q <= cmd_sched_valid_i && cmd_sched_accept_i &&
          (cmd_sched_cmd_i.opcode == OP_ALLOC);
      if (cmd_sched_valid_i) begin
        alloc_tile_q <= tile_t'(cmd_sched_cmd_i.tile_a);
        alloc_round_q <= cmd_sched_cmd_i.round;
        alloc_distance_q <= cmd_sched_cmd_i.distance;
      end
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_alloc
    assign alloc_valid[t] = alloc_valid_q && (alloc_tile_q == tile_t'(t));
  end

  // ---------------------------------------------------------------------------
  // Merges
  // ---------------------------------------------------------------------------

  // Learn the split round E = S + L of each accepted MERGE on both of its tiles, and pass the
  // MERGE to the seam scheduler
  logic [NUM_TILES-1:0] split_valid;
  round_t split_round;
  logic merge_accept;
  tile_t merge_tile_a;
  tile_t merge_tile_b;
  round_t merge_start;
  logic [MERGE_LEN_W-1:0] merge_length;
  distance_t merge_distance;

  if (SURGERY_EN) begin : g_merge
    logic merge_valid_q;
    tile_t merge_tile_a_q;
    tile_t merge_tile_b_q;
    round_t merge_start_q;
    logic [MERGE_LEN_W-1:0] merge_length_q;
    logic split_valid_q;
    tile_t split_tile_a_q;
    tile_t split_tile_b_q;
    round_t split_round_q;
    distance_t [NUM_TILES-1:0] tile_distance_q;
    logic unused_cmd;

    // Keep the distance of each tile's last accepted ALLOC. A MERGE is accepted only on two live
    // tiles and after every queued command of both, so that ALLOC gives the distance at S.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tile_distance_q <= '0;
      end else if (cmd_sched_valid_i && cmd_sched_accept_i &&
                   (cmd_sched_cmd_i.opcode == OP_ALLOC)) begin
        tile_distance_q[tile_t'(cmd_sched_cmd_i.tile_a)] <= cmd_sched_cmd_i.distance;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        merge_valid_q <= 1'b0;
        split_valid_q <= 1'b0;
      end else begin
        merge_valid_q <= cmd_sched_valid_i && cmd_sched_accept_i &&
            (cmd_sched_cmd_i.opcode == OP_MERGE);
        split_valid_q <= merge_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cmd_sched_valid_i) begin
        merge_tile_a_q <= tile_t'(cmd_sched_cmd_i.tile_a);
        merge_tile_b_q <= tile_t'(cmd_sched_cmd_i.tile_b);
        merge_start_q  <= cmd_sched_cmd_i.round;
        merge_length_q <= cmd_sched_cmd_i.length;
      end
      if (merge_valid_q) begin
        split_tile_a_q <= merge_tile_a_q;
        split_tile_b_q <= merge_tile_b_q;
        split_round_q  <= merge_start_q + round_t'(merge_length_q);
      end
    end

    for (genvar t = 0; t < NUM_TILES; t++) begin : g_split
      assign split_valid[t] = split_valid_q &&
          ((split_tile_a_q == tile_t'(t)) || (split_tile_b_q == tile_t'(t)));
    end

    assign split_round = split_round_q;
    assign merge_accept = merge_valid_q;
    assign merge_tile_a = merge_tile_a_q;
    assign merge_tile_b = merge_tile_b_q;
    assign merge_start = merge_start_q;
    assign merge_length = merge_length_q;
    assign merge_distance = tile_distance_q[merge_tile_a_q];
    assign unused_cmd = ^{cmd_sched_cmd_i.id, cmd_sched_cmd_i.basis, cmd_sched_cmd_i.reserved};
  end else begin : g_no_merge
    logic unused_cmd;

    assign split_valid = '0;
    assign split_round = '0;
    assign merge_accept = 1'b0;
    assign merge_tile_a = '0;
    assign merge_tile_b = '0;
    assign merge_start = '0;
    assign merge_length = '0;
    assign merge_distance = '0;
    assign unused_cmd  = ^{cmd_sched_cmd_i.id, cmd_sched_cmd_i.tile_b, cmd_sched_cmd_i.basis,
        cmd_sched_cmd_i.length, cmd_sched_cmd_i.reserved};
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------

  logic [NUM_TILES-1:0] done_accept;
  logic [NUM_TILES-1:0] retire_request;
  logic [NUM_TILES-1:0] retire_grant;
  round_t [NUM_TILES-1:0] head_first_round;
  layers_t [NUM_TILES-1:0] head_commit_layers;
  logic [NUM_TILES-1:0] head_final;
  round_t [NUM_TILES-1:0] committed_round;
  round_t cover_round;
  logic [NUM_TILES-1:0] cover_found;
  round_t [NUM_TILES-1:0] cover_last;
  logic [NUM_TILES-1:0] tile_late;
  logic [NUM_TILES-1:0][LateEventsW-1:0] tile_late_events;
  link_patch_t [NUM_TILES-1:0][TilePatches-1:0] tile_patches;

  // Rebuild requests of the tile and seam windows, one builder port per tile
  logic [NUM_TILES-1:0] tile_rebuild_valid;
  rebuild_req_t [NUM_TILES-1:0] tile_rebuild;
  logic [NUM_TILES-1:0] tile_rebuild_grant;
  logic [NUM_TILES-1:0] tile_rebuilt_valid;
  logic [NUM_TILES-1:0] seam_rebuild_valid;
  rebuild_req_t [NUM_TILES-1:0] seam_rebuild;
  logic [NUM_TILES-1:0] seam_rebuild_grant;
  logic [NUM_TILES-1:0] seam_rebuilt_valid;
  logic [NUM_TILES-1:0] seam_rebuild_busy;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_rebuild
    psc_sched_rebuild_arb u_arb (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_ni),
        .tile_arb_request_valid_i   (tile_rebuild_valid[t]),
        .tile_arb_request_i         (tile_rebuild[t]),
        .arb_tile_grant_o           (tile_rebuild_grant[t]),
        .arb_tile_rebuilt_valid_o   (tile_rebuilt_valid[t]),
        .seam_arb_request_valid_i   (seam_rebuild_valid[t]),
        .seam_arb_request_i         (seam_rebuild[t]),
        .arb_seam_grant_o           (seam_rebuild_grant[t]),
        .arb_seam_rebuilt_valid_o   (seam_rebuilt_valid[t]),
        .sched_build_rebuild_valid_o(sched_build_rebuild_valid_o[t]),
        .sched_build_rebuild_o      (sched_build_rebuild_o[t]),
        .build_sched_rebuilt_valid_i(build_sched_rebuilt_valid_i[t]),
        .arb_seam_busy_o            (seam_rebuild_busy[t])
    );
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    // List the active patch first, then the queued ones in command order
    assign tile_patches[t] = {layout_sched_later_i[t], layout_sched_open_i[t],
        layout_sched_active_i[t]};

    psc_sched_tile #(
        .TILE   (tile_t'(t)),
        .SLOTS  (WindowSlots),
        .PATCHES(TilePatches)
    ) u_tile (
        .clk_i                          (clk_i),
        .rst_ni                         (rst_ni),
        .link_sched_round_i             (link_sched_round_i),
        .sched_soft_field_i             (soft_field_q),
        .sched_hard_field_i             (hard_field_q),
        .sched_hard_floor_i             (hard_floor_q),
        .build_sched_built_valid_i      (build_sched_built_valid_i[t]),
        .build_sched_built_i            (build_sched_built_i[t]),
        .build_sched_released_round_i   (build_sched_released_round_i[t]),
        .layout_sched_patch_i           (tile_patches[t]),
        .cmd_tile_alloc_valid_i         (alloc_valid[t]),
        .cmd_tile_alloc_round_i         (alloc_round_q),
        .cmd_tile_alloc_distance_i      (alloc_distance_q),
        .merge_tile_split_valid_i       (split_valid[t]),
        .merge_tile_split_round_i       (split_round),
        .sched_dec_job_valid_o          (sched_dec_job_valid_o[t]),
        .sched_dec_job_ready_i          (sched_dec_job_ready_i[t]),
        .sched_dec_job_o                (sched_dec_job_o[t]),
        .sched_dec_abort_o              (sched_dec_abort_o[t]),
        .sched_tile_done_accept_i       (done_accept[t]),
        .sched_tile_done_status_i       (dec_sched_done_i[t].status),
        .tile_sched_retire_o            (retire_request[t]),
        .sched_tile_retire_i            (retire_grant[t]),
        .tile_sched_head_first_round_o  (head_first_round[t]),
        .tile_sched_head_commit_layers_o(head_commit_layers[t]),
        .tile_sched_head_final_o        (head_final[t]),
        .tile_sched_committed_round_o   (committed_round[t]),
        .seam_tile_cover_round_i        (cover_round),
        .tile_seam_cover_found_o        (cover_found[t]),
        .tile_seam_cover_last_o         (cover_last[t]),
        .sched_build_rebuild_valid_o    (tile_rebuild_valid[t]),
        .sched_build_rebuild_o          (tile_rebuild[t]),
        .sched_tile_rebuild_grant_i     (tile_rebuild_grant[t]),
        .build_sched_rebuilt_valid_i    (tile_rebuilt_valid[t]),
        .build_sched_rebuilt_failed_i   (build_sched_rebuilt_failed_i[t]),
        .sched_link_released_round_o    (sched_link_released_round_o[t]),
        .link_sched_abort_i             (link_sched_abort_i[t]),
        .link_sched_abort_round_i       (link_sched_abort_round_i[t]),
        .tile_sched_late_o              (tile_late[t]),
        .tile_sched_late_events_o       (tile_late_events[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Done
  // ---------------------------------------------------------------------------

  // Commits are taken at once; restarts, aborts and windows retired here one per cycle, with room
  // for their records
  logic [NUM_TILES-1:0] done_ok;
  logic [NUM_TILES-1:0] done_other;
  logic [NUM_TILES-1:0] record_request;
  logic [FaultCountW-1:0] fault_count;
  logic [EndCountW-1:0] end_count;
  logic record_room;
  tile_t grant_pointer_q;
  logic grant_valid;
  tile_t grant_tile;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_done
    assign done_ok[t] = dec_sched_done_valid_i[t] && (dec_sched_done_i[t].status == DEC_OK);
    assign done_other[t] = dec_sched_done_valid_i[t] && (dec_sched_done_i[t].status != DEC_OK);
  end

  // A tile retires a window only with no window in flight, so never with a done waiting
  assign record_request = done_other | retire_request;

  // Pick the first waiting tile from the round-robin pointer
  always_comb begin
    grant_valid = 1'b0;
    grant_tile  = grant_pointer_q;
    for (int offset = NUM_TILES - 1; offset >= 0; offset--) begin
      tile_t candidate;
      candidate = grant_pointer_q + tile_t'(offset);
      if (record_request[candidate]) begin
        grant_valid = record_room;
        grant_tile  = candidate;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_pointer_q <= '0;
    end else if (grant_valid) begin
      grant_pointer_q <= grant_tile + tile_t'(1);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      logic granted;
      granted = grant_valid && (grant_tile == tile_t'(t));
      sched_dec_done_ready_o[t] = done_ok[t] || (granted && done_other[t]);
      retire_grant[t] = granted && !done_other[t];
    end
  end

  assign done_accept = dec_sched_done_valid_i & sched_dec_done_ready_o;

  // Record stage: the restarted or ended window, an abort for a window retired here
  logic record_valid_q;
  tile_t record_tile_q;
  dec_status_e record_status_q;
  round_t record_first_round_q;
  layers_t record_commit_layers_q;
  logic record_final_q;
  logic record_restart;
  logic record_abort;
  logic window_abort;
  logic fault_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_tile_q <= '0;
      record_status_q <= DEC_OK;
      record_first_round_q <= '0;
      record_commit_layers_q <= '0;
      record_final_q <= 1'b0;
    end else begin
      record_valid_q <= grant_valid;
      if (grant_valid) begin
        record_tile_q <= grant_tile;
        record_status_q <= done_other[grant_tile] ? dec_sched_done_i[grant_tile].status :
            DEC_ABORTED;
        record_first_round_q <= head_first_round[grant_tile];
        record_commit_layers_q <= head_commit_layers[grant_tile];
        record_final_q <= head_final[grant_tile];
      end
    end
  end

  // A row error restarts the window once the builder has rebuilt its rows
  assign record_restart = record_valid_q && (record_status_q inside {DEC_TABLE_UNCORRECTABLE,
      DEC_ROW_UNCORRECTABLE});
  assign record_abort = record_valid_q && (record_status_q == DEC_ABORTED);

  assign window_abort = record_abort;
  assign fault_push = record_valid_q;

  // Leave room for the records pushed now and the one granted now
  assign record_room = (fault_count + FaultCountW'(fault_push) < FaultCountW'(FaultDepth)) &&
      (end_count + EndCountW'(window_abort) < EndCountW'(EndDepth));

  // ---------------------------------------------------------------------------
  // Fault records and window ends
  // ---------------------------------------------------------------------------

  fault_record_t fault_push_record;
  window_end_t end_push_record;
  logic [FaultW-1:0] fault_word;
  logic [EndW-1:0] end_word;

  always_comb begin
    fault_push_record.tile  = TILE_FIELD_W'(record_tile_q);
    fault_push_record.round = record_first_round_q;
    unique case (record_status_q)
      DEC_TABLE_UNCORRECTABLE: fault_push_record.kind = FAULT_ENGINE_UNCORRECTABLE;
      DEC_ROW_UNCORRECTABLE: fault_push_record.kind = FAULT_RING_UNCORRECTABLE;
      default: fault_push_record.kind = FAULT_WINDOW_ABORT;
    endcase
  end

  assign end_push_record = '{
          tile: record_tile_q,
          first_round: record_first_round_q,
          last_round: record_first_round_q + round_t'(record_commit_layers_q) - round_t'(1),
          final_window: record_final_q
      };

  logic fault_empty;
  logic end_empty;

  psc_reg_fifo #(
      .DATA_W(FaultW),
      .DEPTH (FaultDepth)
  ) u_fault_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fault_push),
      .data_i (fault_push_record),
      .pop_i  (sched_health_fault_valid_o && health_sched_fault_ready_i),
      .data_o (fault_word),
      .empty_o(fault_empty),
      .count_o(fault_count)
  );

  psc_reg_fifo #(
      .DATA_W(EndW),
      .DEPTH (EndDepth)
  ) u_end_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (window_abort),
      .data_i (end_push_record),
      .pop_i  (sched_frame_end_valid_o && frame_sched_end_ready_i),
      .data_o (end_word),
      .empty_o(end_empty),
      .count_o(end_count)
  );

  assign sched_health_fault_valid_o = !fault_empty;
  assign sched_frame_end_valid_o = !end_empty;
  assign sched_health_fault_o = fault_record_t'(fault_word);
  assign sched_frame_end_o = window_end_t'(end_word);

  // ---------------------------------------------------------------------------
  // Seam windows
  // ---------------------------------------------------------------------------

  logic seam_done;
  logic seam_abort;
  logic seam_restart;
  logic [SeamLateW-1:0] seam_late_events;
  logic [SeamEntries-1:0] seam_late;

  if (SURGERY_EN) begin : g_seam
    psc_seam_sched #(
        .ENTRIES(SeamEntries)
    ) u_seam_sched (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_ni),
        .link_sched_round_i         (link_sched_round_i),
        .sched_soft_field_i         (soft_field_q),
        .sched_hard_field_i         (hard_field_q),
        .sched_hard_floor_i         (hard_floor_q),
        .sched_ahead_rounds_i       (ahead_rounds_q),
        .merge_seam_valid_i         (merge_accept),
        .merge_seam_tile_a_i        (merge_tile_a),
        .merge_seam_tile_b_i        (merge_tile_b),
        .merge_seam_start_i         (merge_start),
        .merge_seam_length_i        (merge_length),
        .merge_seam_distance_i      (merge_distance),
        .build_sched_built_valid_i  (build_sched_built_valid_i),
        .build_sched_built_i        (build_sched_built_i),
        .tile_seam_committed_round_i(committed_round),
        .seam_tile_cover_round_o    (cover_round),
        .tile_seam_cover_found_i    (cover_found),
        .tile_seam_cover_last_i     (cover_last),
        .sched_seam_job_valid_o     (sched_seam_job_valid_o),
        .seam_sched_job_ready_i     (seam_sched_job_ready_i),
        .sched_seam_job_o           (sched_seam_job_o),
        .sched_seam_abort_o         (sched_seam_abort_o),
        .seam_sched_done_valid_i    (seam_sched_done_valid_i),
        .sched_seam_done_ready_o    (sched_seam_done_ready_o),
        .seam_sched_done_i          (seam_sched_done_i),
        .seam_sched_commit_valid_i  (seam_sched_commit_valid_i),
        .sched_seam_commit_ready_o  (sched_seam_commit_ready_o),
        .seam_sched_commit_i        (seam_sched_commit_i),
        .seam_sched_row_error_i     (seam_sched_row_error_i),
        .seam_sched_carry_i         (seam_sched_carry_i),
        .seam_arb_rebuild_valid_o   (seam_rebuild_valid),
        .seam_arb_rebuild_o         (seam_rebuild),
        .arb_seam_rebuild_grant_i   (seam_rebuild_grant),
        .arb_seam_rebuilt_valid_i   (seam_rebuilt_valid),
        .build_seam_rebuilt_failed_i(build_sched_rebuilt_failed_i),
        .arb_seam_busy_i            (seam_rebuild_busy),
        .sched_frame_seam_valid_o   (sched_frame_seam_valid_o),
        .frame_sched_seam_ready_i   (frame_sched_seam_ready_i),
        .sched_frame_seam_o         (sched_frame_seam_o),
        .seam_health_fault_valid_o  (sched_health_seam_fault_valid_o),
        .health_seam_fault_ready_i  (health_sched_seam_fault_ready_i),
        .seam_health_fault_o        (sched_health_seam_fault_o),
        .seam_sched_done_o          (seam_done),
        .seam_sched_abort_o         (seam_abort),
        .seam_sched_restart_o       (seam_restart),
        .seam_sched_late_events_o   (seam_late_events),
        .seam_sched_late_o          (seam_late)
    );
  end else begin : g_no_seam
    logic unused_seam;

    assign sched_seam_job_valid_o = '0;
    assign sched_seam_job_o = '0;
    assign sched_seam_abort_o = '0;
    assign sched_seam_done_ready_o = '0;
    assign sched_seam_commit_ready_o = '0;
    assign sched_frame_seam_valid_o = 1'b0;
    assign sched_frame_seam_o = '0;
    assign sched_health_seam_fault_valid_o = 1'b0;
    assign sched_health_seam_fault_o = '0;
    assign seam_done = 1'b0;
    assign seam_abort = 1'b0;
    assign seam_restart = 1'b0;
    assign seam_late_events = '0;
    assign seam_late = '0;
    assign cover_round = '0;
    assign seam_rebuild_valid = '0;
    assign seam_rebuild = '0;
    assign unused_seam = ^{seam_sched_row_error_i, seam_sched_carry_i, seam_rebuild_grant, seam_rebuilt_valid,
        seam_rebuild_busy, seam_sched_job_ready_i, seam_sched_done_valid_i, seam_sched_done_i,
        seam_sched_commit_valid_i, seam_sched_commit_i, frame_sched_seam_ready_i,
        health_sched_seam_fault_ready_i, ahead_rounds_q, committed_round, cover_found, cover_last,
        merge_accept, merge_tile_a, merge_tile_b, merge_start, merge_length, merge_distance};
  end

  // ---------------------------------------------------------------------------
  // Health
  // ---------------------------------------------------------------------------

  // Queue the commits and late windows of several tiles as single pulses
  logic [DoneCountW-1:0] done_events;
  logic [LateCountW-1:0] late_events;
  logic [  PendingW-1:0] done_pending;
  logic [  PendingW-1:0] late_pending;

  always_comb begin
    done_events = '0;
    late_events = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      done_events = done_events + DoneCountW'(done_ok[t]);
      late_events = late_events + LateCountW'(tile_late_events[t]);
    end
    done_events = done_events + DoneCountW'(seam_done);
    late_events = late_events + LateCountW'(seam_late_events);
  end

  psc_sched_events #(
      .COUNT_W  (DoneCountW),
      .PENDING_W(PendingW)
  ) u_done_events (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i (done_events),
      .pulse_o  (sched_health_window_done_o),
      .pending_o(done_pending)
  );

  psc_sched_events #(
      .COUNT_W  (LateCountW),
      .PENDING_W(PendingW)
  ) u_late_events (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i (late_events),
      .pulse_o  (sched_health_window_late_o),
      .pending_o(late_pending)
  );

  // Add the seam windows' aborts and restarts to the tiles'
  logic [3:0] abort_pending;
  logic [3:0] restart_pending;

  psc_sched_events #(
      .COUNT_W  (2),
      .PENDING_W(4)
  ) u_abort_events (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i ({1'b0, window_abort} + {1'b0, seam_abort}),
      .pulse_o  (sched_health_window_abort_o),
      .pending_o(abort_pending)
  );

  psc_sched_events #(
      .COUNT_W  (2),
      .PENDING_W(4)
  ) u_restart_events (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i ({1'b0, record_restart} + {1'b0, seam_restart}),
      .pulse_o  (sched_health_window_restart_o),
      .pending_o(restart_pending)
  );

  // Late flags: tile windows, then one per seam job queue entry
  assign sched_health_late_o = {seam_late, tile_late};

  // Engine cycles go to the health unit from the decoders; variant B differs only in seam windows
  logic unused_inputs;
  logic [NUM_TILES-1:0] unused_cycles;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_unused
    assign unused_cycles[t] = ^{dec_sched_done_i[t].cycles_z, dec_sched_done_i[t].cycles_x};
  end

  assign unused_inputs = ^{unused_cycles, done_pending, late_pending, abort_pending,
      restart_pending};

endmodule
