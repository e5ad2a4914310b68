// Merge outcomes and split byproducts

module psc_frame_merge
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Checked commands
    input  logic                           frame_merge_check_valid_i,
    input  logic      [RESULT_INDEX_W-1:0] frame_merge_check_slot_i,
    input  cmd_word_t                      frame_merge_check_cmd_i,
    input  logic                           frame_merge_check_merge_i,
    input  logic                           frame_merge_check_split_i,
    input  logic                           frame_merge_check_close_i,
    input  logic      [     NUM_TILES-1:0] frame_merge_check_tiles_i,
    output logic                           merge_frame_check_wait_o,

    // Raw seam parities of the builder
    input  logic       frame_merge_start_valid_i,
    input  logic       frame_merge_split_valid_i,
    input  raw_event_t frame_merge_event_i,
    output logic       merge_frame_split_quiet_o,

    // Seam window results
    input logic         frame_merge_seam_valid_i,
    input seam_result_t frame_merge_seam_i,

    // Commit records that hold a merge start, and the frame terms of their tiles
    input  logic   [NUM_TILES-1:0]                 frame_merge_seg_request_i,
    input  round_t [NUM_TILES-1:0]                 frame_merge_seg_round_i,
    output logic   [NUM_TILES-1:0]                 merge_frame_seg_apply_o,
    input  logic   [NUM_TILES-1:0][NUM_GRAPHS-1:0] frame_merge_seg_term_i,
    input  logic   [NUM_TILES-1:0][NUM_GRAPHS-1:0] frame_merge_seg_high_i,
    input  logic   [NUM_TILES-1:0][NUM_GRAPHS-1:0] frame_merge_seg_offset_i,

    // Live tiles and the allocation round of each live patch
    input logic   [NUM_TILES-1:0] frame_merge_live_i,
    input round_t [NUM_TILES-1:0] frame_merge_live_round_i,

    // Tiles whose readout outcome is formed
    input logic [NUM_TILES-1:0] frame_merge_form_i,

    // Aborted tile windows, and the frame terms of their tiles by measured graph
    input logic                    frame_merge_end_valid_i,
    input tile_t                   frame_merge_end_tile_i,
    input round_t                  frame_merge_end_first_i,
    input round_t                  frame_merge_end_round_i,
    input logic   [NUM_GRAPHS-1:0] frame_merge_end_term_i,
    input logic   [NUM_GRAPHS-1:0] frame_merge_end_high_i,
    input logic   [NUM_GRAPHS-1:0] frame_merge_end_offset_i,

    // Untrusted tiles
    input logic [NUM_TILES-1:0] frame_merge_untrusted_i,

    // Byproduct folded into the seam owner's frame, closure parities into both tiles' offsets
    output logic  merge_frame_fold_valid_o,
    output tile_t merge_frame_fold_owner_o,
    output tile_t merge_frame_fold_partner_o,
    output logic  merge_frame_fold_vertical_o,
    output logic  merge_frame_fold_value_o,
    output logic  merge_frame_fold_owner_closure_o,
    output logic  merge_frame_fold_partner_closure_o,

    // Tiles of an erased split round, an aborted seam window or a lost tile window
    output logic [NUM_TILES-1:0] merge_frame_lost_o,

    // Result slots
    output logic [RESULT_SLOTS-1:0] merge_queue_split_clear_o,
    output logic [RESULT_SLOTS-1:0] merge_queue_hold_o,
    output logic [RESULT_SLOTS-1:0] merge_queue_form_o,
    output logic [RESULT_SLOTS-1:0] merge_queue_form_value_o,
    output logic [RESULT_SLOTS-1:0] merge_queue_form_untrusted_o
);

  localparam int unsigned Slots = RESULT_SLOTS;
  localparam int unsigned SideOwner = 0;
  localparam int unsigned SidePartner = 1;

  typedef logic [Slots-1:0] slot_mask_t;

  // Round a is later than round b, modulo 2^24
  function automatic logic round_after(input round_t a, input round_t b);
    round_t diff;
    diff = a - b;
    return (diff != '0) && !diff[ROUND_W-1];
  endfunction

  // Lowest set bit of a mask
  function automatic slot_mask_t lowest_slot(input slot_mask_t mask);
    return mask & ~(mask - slot_mask_t'(1));
  endfunction

  // Merge records, indexed by the result slot of the merge's OUTCOME word
  slot_mask_t active_q;
  tile_t [Slots-1:0] owner_q;
  tile_t [Slots-1:0] partner_q;
  logic [Slots-1:0][NUM_TILES-1:0] tiles_q;
  slot_mask_t vertical_q;
  round_t [Slots-1:0] start_q;
  round_t [Slots-1:0] split_round_q;
  slot_mask_t start_seen_q;
  logic [Slots-1:0][1:0] sampled_q;
  slot_mask_t seam_done_q;
  slot_mask_t aborted_q;
  slot_mask_t closed_q;
  slot_mask_t split_seen_q;
  slot_mask_t folded_q;
  slot_mask_t formed_q;
  slot_mask_t value_q;
  slot_mask_t sample_value_q;
  slot_mask_t untrusted_q;
  slot_mask_t byproduct_q;
  logic [Slots-1:0][1:0] closure_q;

  // Seam parities taken from the owner's events at S and E, kept for a repeated event
  slot_mask_t start_product_q;
  slot_mask_t start_erased_q;
  slot_mask_t split_product_q;
  slot_mask_t split_erased_q;
  logic [Slots-1:0][1:0] split_closure_q;

  // Row s: the records whose split was pending when the command of slot s was checked
  slot_mask_t [Slots-1:0] split_wait_q;

  // Closed merges not yet folded: the SPLIT was accepted, or a later MERGE or MEASURE of a tile
  // closed the merge at E without one
  slot_mask_t split_busy;

  assign split_busy = active_q & closed_q & ~folded_q;

  // Fold one byproduct a cycle, once its own merge has sampled the owner's frame. A merge ends at
  // E with or without its SPLIT, whose basis the merge's direction fixes, so the fold waits only
  // for the seam readouts and the seam windows, and for the merge's patch to have started on
  // both tiles, whose ALLOC would otherwise clear what the fold adds
  slot_mask_t started_q;
  slot_mask_t fold_ready;
  slot_mask_t fold_mask;
  logic fold_valid;
  tile_t fold_owner;
  tile_t fold_partner;
  logic fold_vertical;
  logic fold_value;
  logic [1:0] fold_closure;

  for (genvar s = 0; s < Slots; s++) begin : g_fold_ready
    assign fold_ready[s] = active_q[s] && !folded_q[s] && split_seen_q[s] && seam_done_q[s] &&
        sampled_q[s][SideOwner] && started_q[s];
  end

  assign fold_mask  = lowest_slot(fold_ready);
  assign fold_valid = (fold_ready != '0);

  // Take each tile's closure parity from its side of the chain: the owner's nodes have even k'
  // in a ZZ merge and odd k' in an XX merge
  always_comb begin
    fold_owner = '0;
    fold_partner = '0;
    fold_vertical = 1'b0;
    fold_value = 1'b0;
    fold_closure = '0;
    for (int s = 0; s < Slots; s++) begin
      if (fold_mask[s]) begin
        fold_owner = fold_owner | owner_q[s];
        fold_partner = fold_partner | partner_q[s];
        fold_vertical = fold_vertical | vertical_q[s];
        fold_value = fold_value | (byproduct_q[s] && !aborted_q[s]);
        if (!aborted_q[s]) begin
          fold_closure[SideOwner]   = fold_closure[SideOwner] | closure_q[s][vertical_q[s]];
          fold_closure[SidePartner] = fold_closure[SidePartner] | closure_q[s][!vertical_q[s]];
        end
      end
    end
  end

  assign merge_frame_fold_valid_o = fold_valid;
  assign merge_frame_fold_owner_o = fold_owner;
  assign merge_frame_fold_partner_o = fold_partner;
  assign merge_frame_fold_vertical_o = fold_vertical;
  assign merge_frame_fold_value_o = fold_value;
  assign merge_frame_fold_owner_closure_o = fold_closure[SideOwner];
  assign merge_frame_fold_partner_closure_o = fold_closure[SidePartner];

  // Checked command
  tile_t check_tile_a;
  tile_t check_tile_b;
  tile_t check_owner;
  tile_t check_partner;
  slot_mask_t check_hit;
  slot_mask_t check_split_wait;
  slot_mask_t split_find;
  slot_mask_t close_find;

  assign check_tile_a = frame_merge_check_cmd_i.tile_a[TILE_W-1:0];
  assign check_tile_b = frame_merge_check_cmd_i.tile_b[TILE_W-1:0];
  assign check_owner = (check_tile_b < check_tile_a) ? check_tile_b : check_tile_a;
  assign check_partner = (check_tile_b < check_tile_a) ? check_tile_a : check_tile_b;
  assign check_hit = frame_merge_check_valid_i ? (slot_mask_t'(1) << frame_merge_check_slot_i) : '0;

  for (genvar s = 0; s < Slots; s++) begin : g_check
    logic check_overlap;

    assign check_overlap = ((tiles_q[s] & frame_merge_check_tiles_i) != '0);

    // Find the open merge that a SPLIT closes
    assign split_find[s] = frame_merge_check_valid_i && frame_merge_check_split_i &&
        active_q[s] && !closed_q[s] && (owner_q[s] == check_owner) &&
        (partner_q[s] == check_partner);

    // Find the open merges that an accepted MERGE or MEASURE closes; the controller accepts
    // one only with a round after E of every open merge of its tiles
    assign close_find[s] = frame_merge_check_valid_i && frame_merge_check_close_i &&
        active_q[s] && !closed_q[s] && check_overlap;

    // Snapshot the splits of the command's tiles, with those that it closes; a split folded
    // in this cycle is done
    assign check_split_wait[s] = ((split_busy[s] && check_overlap) ||
        (close_find[s] && !folded_q[s])) && !fold_mask[s];
  end

  // Gather the tiles of the unfolded splits from the records alone, so that the checked command
  // meets them in one small compare on the way to the result order
  logic [NUM_TILES-1:0] split_busy_tiles;

  always_comb begin
    split_busy_tiles = '0;
    for (int s = 0; s < Slots; s++) begin
      if (split_busy[s] && !fold_mask[s]) begin
        split_busy_tiles = split_busy_tiles | tiles_q[s];
      end
    end
  end

  assign merge_frame_check_wait_o = ((split_busy_tiles & frame_merge_check_tiles_i) != '0);

  // Raw seam parities of the owner: the seam product at S and the seam readout at E. A repeated
  // event replaces the parities that the earlier one gave, unless that one was erased
  slot_mask_t start_hit;
  slot_mask_t split_hit;
  slot_mask_t start_repeat;
  slot_mask_t split_repeat;
  slot_mask_t start_change;
  slot_mask_t split_change;
  slot_mask_t split_known;
  logic event_product;

  assign event_product = !frame_merge_event_i.erased && frame_merge_event_i.parity[0];

  for (genvar s = 0; s < Slots; s++) begin : g_event_hit
    logic start_match;
    logic split_match;

    assign start_match = frame_merge_start_valid_i && active_q[s] &&
        (owner_q[s] == frame_merge_event_i.tile) && (start_q[s] == frame_merge_event_i.round);
    assign split_match = frame_merge_split_valid_i && split_known[s];
    assign split_known[s] = active_q[s] && (owner_q[s] == frame_merge_event_i.tile) &&
        (split_round_q[s] == frame_merge_event_i.round);

    assign start_hit[s] = start_match && !start_seen_q[s];
    assign split_hit[s] = split_match && !split_seen_q[s];
    assign start_repeat[s] = start_match && start_seen_q[s];
    assign split_repeat[s] = split_match && split_seen_q[s];
    assign start_change[s] = start_repeat[s] && !start_erased_q[s];
    assign split_change[s] = split_repeat[s] && !split_erased_q[s];
  end

  // Tell the intake stage of a split round whose earlier event was erased, before the port
  // decides whether the event waits for the fault register
  assign merge_frame_split_quiet_o = (frame_merge_event_i.kind == RAW_SEAM_SPLIT) &&
      ((split_known & split_seen_q & split_erased_q) != '0);

  // Seam window results, registered
  logic seam_valid_q;
  seam_result_t seam_q;
  slot_mask_t seam_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seam_valid_q <= 1'b0;
    end else begin
      seam_valid_q <= frame_merge_seam_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_merge_seam_valid_i) begin
      seam_q <= frame_merge_seam_i;
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_seam_hit
    assign seam_hit[s] = seam_valid_q && active_q[s] && !seam_done_q[s] &&
        (owner_q[s] == seam_q.owner) && (start_q[s] == seam_q.merge_start);
  end

  // Retire one record a cycle, once its patch has started on both tiles and every lost mark has
  // reached it. A picked record stays active for two more cycles, while its range moves into
  // the kept tail, so that a window end always finds it in one of the two
  logic [Slots-1:0][1:0] lost_wait_q;
  logic [Slots-1:0][1:0] side_ahead;
  slot_mask_t retire_ready;
  slot_mask_t retire_pick;
  slot_mask_t retire_pick_q;
  slot_mask_t retire;

  for (genvar s = 0; s < Slots; s++) begin : g_retire
    assign retire_ready[s] = active_q[s] && formed_q[s] && folded_q[s] &&
        (lost_wait_q[s] == '0) && (side_ahead[s] == '0);
  end

  assign retire_pick = lowest_slot(retire_ready & ~retire_pick_q & ~retire);

  // Stage the picked record's range
  logic   stage_valid_q;
  tile_t  stage_owner_q;
  tile_t  stage_partner_q;
  round_t stage_start_q;
  round_t stage_split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_pick_q <= '0;
      retire <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      retire_pick_q <= retire_pick;
      retire <= retire_pick_q;
      stage_valid_q <= (retire_pick_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (retire_pick_q[s]) begin
        stage_owner_q   <= owner_q[s];
        stage_partner_q <= partner_q[s];
        stage_start_q   <= start_q[s];
        stage_split_q   <= split_round_q[s];
      end
    end
  end

  // Last retired merge of each tile, kept for a tile window of the merge's patch that ends late
  // with a round in S - 1 to E + 1. It is written in the cycle that its record retires, once the
  // merge's patch has started on both tiles, so a merge of a later patch never replaces it while
  // a window of an earlier patch can still end. A patch after E drops it on that tile, and on
  // the partner only the partner's mark
  logic [NUM_TILES-1:0] tail_valid_q;
  logic [NUM_TILES-1:0] tail_partner_valid_q;
  tile_t [NUM_TILES-1:0] tail_partner_q;
  round_t [NUM_TILES-1:0] tail_start_q;
  round_t [NUM_TILES-1:0] tail_split_q;
  logic tail_write;
  tile_t tail_owner;
  tile_t tail_partner;
  round_t tail_start;
  round_t tail_split;

  assign tail_write   = stage_valid_q;
  assign tail_owner   = stage_owner_q;
  assign tail_partner = stage_partner_q;
  assign tail_start   = stage_start_q;
  assign tail_split   = stage_split_q;

  // A tile has moved on from a merge once its live patch started after E; the kept tail of a
  // tile lapses then, and so does its partner's mark once the partner has
  logic [NUM_TILES-1:0] staged_after;
  logic [NUM_TILES-1:0] kept_after;
  logic [NUM_TILES-1:0] partner_after;
  logic [NUM_TILES-1:0] tail_take;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_after
    assign staged_after[t] = frame_merge_live_i[t] && round_after(
        frame_merge_live_round_i[t], tail_split
    );
    assign kept_after[t] = frame_merge_live_i[t] && round_after(
        frame_merge_live_round_i[t], tail_split_q[t]
    );
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tail
    logic  tail_named;
    tile_t other;

    // Keep the merge with the later split round
    assign tail_named = tail_write && ((tail_owner == tile_t'(t)) || (tail_partner == tile_t'(t)));
    assign tail_take[t] = tail_named && (!tail_valid_q[t] || round_after(
        tail_split, tail_split_q[t]
    ));
    assign other = (tail_owner == tile_t'(t)) ? tail_partner : tail_owner;

    assign partner_after[t] = frame_merge_live_i[tail_partner_q[t]] && round_after(
        frame_merge_live_round_i[tail_partner_q[t]], tail_split_q[t]
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_valid_q[t] <= 1'b0;
        tail_partner_valid_q[t] <= 1'b0;
      end else if (tail_take[t]) begin
        tail_valid_q[t] <= !staged_after[t];
        tail_partner_valid_q[t] <= !staged_after[other];
      end else begin
        tail_valid_q[t] <= tail_valid_q[t] && !kept_after[t];
        tail_partner_valid_q[t] <= tail_partner_valid_q[t] && !partner_after[t];
      end
    end

    always_ff @(posedge clk_i) begin
      if (tail_take[t]) begin
        tail_partner_q[t] <= other;
        tail_start_q[t]   <= tail_start;
        tail_split_q[t]   <= tail_split;
      end
    end
  end

  // Find the merges whose range S - 1 to E + 1 meets an aborted tile window
  slot_mask_t end_lost;
  logic end_tail_lost;
  tile_t end_tail_partner;
  logic end_tail_partner_mark;

  for (genvar s = 0; s < Slots; s++) begin : g_end_lost
    assign end_lost[s] = frame_merge_end_valid_i && active_q[s] &&
        tiles_q[s][frame_merge_end_tile_i] &&
        !round_after(
        frame_merge_end_first_i, split_round_q[s] + round_t'(1)
    ) && !round_after(
        start_q[s] - round_t'(1), frame_merge_end_round_i
    );
  end

  assign end_tail_partner = tail_partner_q[frame_merge_end_tile_i];
  assign end_tail_partner_mark = tail_partner_valid_q[frame_merge_end_tile_i] &&
      !partner_after[frame_merge_end_tile_i];
  assign end_tail_lost = frame_merge_end_valid_i && tail_valid_q[frame_merge_end_tile_i] &&
      !round_after(
      frame_merge_end_first_i, tail_split_q[frame_merge_end_tile_i] + round_t'(1)
  ) && !round_after(
      tail_start_q[frame_merge_end_tile_i] - round_t'(1), frame_merge_end_round_i
  );

  // Count each tile's accepted MEASUREs whose readout outcome is not formed. Every one that is
  // outstanding when a MERGE is checked belongs to an earlier patch of that tile
  localparam int unsigned MeasureW = $clog2(Slots + 1);

  typedef logic [MeasureW-1:0] measure_count_t;

  measure_count_t [NUM_TILES-1:0] measure_count_q;
  logic check_measure;

  assign check_measure = frame_merge_check_valid_i && frame_merge_check_close_i &&
      !frame_merge_check_merge_i;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_measure_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        measure_count_q[t] <= '0;
      end else begin
        measure_count_q[t] <= measure_count_q[t] +
            measure_count_t'(check_measure && (check_tile_a == tile_t'(t))) -
            measure_count_t'(frame_merge_form_i[t]);
      end
    end
  end

  // A side of a merge is ahead while its tile has an earlier patch that waits for its readout
  // outcome, or until the merge's patch is live: the merge belongs to a later patch of the
  // tile, which has not started. Once the merge's own patch has formed its readout outcome the
  // side has moved on, and a late mark of that side is dropped rather than put on a later patch
  measure_count_t [Slots-1:0][1:0] earlier_q;
  logic [Slots-1:0][1:0] moved_q;

  // Take both sides' outstanding outcomes in one register when the MERGE is checked, and load
  // them into its record a cycle later. This keeps the slot decode of the checked command off
  // the wide count muxes of all records
  measure_count_t [1:0] check_earlier_q;
  logic [Slots-1:0] earlier_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_earlier_q <= '0;
    end else if (frame_merge_check_valid_i && frame_merge_check_merge_i) begin
      check_earlier_q[SideOwner] <= measure_count_q[check_owner] -
          measure_count_t'(frame_merge_form_i[check_owner]);
      check_earlier_q[SidePartner] <= measure_count_q[check_partner] -
          measure_count_t'(frame_merge_form_i[check_partner]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_load_q <= '0;
    end else begin
      earlier_load_q <= frame_merge_check_merge_i ? check_hit : '0;
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_ahead
    for (genvar k = 0; k < 2; k++) begin : g_side
      tile_t side_tile;
      measure_count_t earlier;
      logic side_form;

      assign side_tile = (k == SideOwner) ? owner_q[s] : partner_q[s];
      assign side_form = frame_merge_form_i[side_tile];
      assign earlier   = earlier_load_q[s] ? check_earlier_q[k] : earlier_q[s][k];

      // Count the taken outcomes down as the tile forms them
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          earlier_q[s][k] <= '0;
        end else if (earlier_load_q[s] || (side_form && (earlier_q[s][k] != '0))) begin
          earlier_q[s][k] <= earlier - measure_count_t'(side_form && (earlier != '0));
        end
      end

      // Note that the side has moved on once its own patch forms
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          moved_q[s][k] <= 1'b0;
        end else if (check_hit[s] && frame_merge_check_merge_i) begin
          moved_q[s][k] <= 1'b0;
        end else if (side_form && (earlier == '0)) begin
          moved_q[s][k] <= 1'b1;
        end
      end

      assign side_ahead[s][k] = (earlier != '0) ||
          (!frame_merge_live_i[side_tile] && !moved_q[s][k]);
    end
  end

  // Note a cycle late that the merge's patch has started on both tiles. Neither side falls
  // behind again until the fold, which its readout outcome waits for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        started_q[s] <= (side_ahead[s] == '0) && !check_hit[s];
      end
    end
  end

  // Mark both tiles when the seam readouts, a seam window or the crossings of a tile window
  // are lost, as soon as it is known. A side that is ahead keeps the mark until the merge's
  // patch has started on its tile, so that it never marks an earlier patch, whose start would
  // then clear the mark of the later one
  slot_mask_t record_lost;
  logic [Slots-1:0][1:0] lost_mark;

  for (genvar s = 0; s < Slots; s++) begin : g_lost
    assign record_lost[s] = ((split_hit[s] || split_change[s]) && frame_merge_event_i.erased) ||
        (seam_hit[s] && seam_q.aborted) || end_lost[s];

    for (genvar k = 0; k < 2; k++) begin : g_side
      assign lost_mark[s][k] = (record_lost[s] || lost_wait_q[s][k]) && !side_ahead[s][k] &&
          !moved_q[s][k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_wait_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int k = 0; k < 2; k++) begin
          if (check_hit[s] && frame_merge_check_merge_i) begin
            lost_wait_q[s][k] <= 1'b0;
          end else if (record_lost[s] && side_ahead[s][k]) begin
            lost_wait_q[s][k] <= 1'b1;
          end else if (!side_ahead[s][k]) begin
            lost_wait_q[s][k] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    merge_frame_lost_o = '0;
    for (int s = 0; s < Slots; s++) begin
      if (lost_mark[s][SideOwner]) begin
        merge_frame_lost_o[owner_q[s]] = 1'b1;
      end
      if (lost_mark[s][SidePartner]) begin
        merge_frame_lost_o[partner_q[s]] = 1'b1;
      end
    end
    if (end_tail_lost) begin
      merge_frame_lost_o[frame_merge_end_tile_i] = 1'b1;
      if (end_tail_partner_mark) begin
        merge_frame_lost_o[end_tail_partner] = 1'b1;
      end
    end
  end

  // Match one commit record that holds a merge start per cycle; the record waits in its
  // tile's input register and is applied in the cycle after the match
  logic [NUM_TILES-1:0] seg_request;
  logic [NUM_TILES-1:0] seg_grant;
  logic seg_grant_valid;
  tile_t seg_tile;
  round_t seg_round;
  slot_mask_t seg_match;
  logic match_valid_q;
  tile_t match_tile_q;
  slot_mask_t match_mask_q;

  assign seg_request = frame_merge_seg_request_i &
      ~(match_valid_q ? (NUM_TILES'(1) << match_tile_q) : '0);
  assign seg_grant = seg_request & ~(seg_request - NUM_TILES'(1));
  assign seg_grant_valid = (seg_request != '0);

  always_comb begin
    seg_tile  = '0;
    seg_round = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (seg_grant[t]) begin
        seg_tile  = seg_tile | tile_t'(t);
        seg_round = seg_round | frame_merge_seg_round_i[t];
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_seg_match
    logic side_sampled;

    assign side_sampled = (owner_q[s] == seg_tile) ? sampled_q[s][SideOwner] :
        sampled_q[s][SidePartner];
    assign seg_match[s] = active_q[s] && tiles_q[s][seg_tile] && !side_sampled &&
        (start_q[s] == seg_round);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_valid_q <= 1'b0;
      match_tile_q  <= '0;
      match_mask_q  <= '0;
    end else begin
      match_valid_q <= seg_grant_valid;
      match_tile_q  <= seg_tile;
      match_mask_q  <= seg_grant_valid ? seg_match : '0;
    end
  end

  assign merge_frame_seg_apply_o = match_valid_q ? (NUM_TILES'(1) << match_tile_q) : '0;

  // Frame terms of the matched tile, by measured graph
  logic [NUM_GRAPHS-1:0] match_term;
  logic [NUM_GRAPHS-1:0] match_high;
  logic [NUM_GRAPHS-1:0] match_offset;

  assign match_term   = frame_merge_seg_term_i[match_tile_q];
  assign match_high   = frame_merge_seg_high_i[match_tile_q];
  assign match_offset = frame_merge_seg_offset_i[match_tile_q];

  // Sample the frame through S - 1 now, from a matched record or from an aborted window
  logic [Slots-1:0][1:0] sample_now;
  slot_mask_t sample_value;
  slot_mask_t sample_lost;

  for (genvar s = 0; s < Slots; s++) begin : g_sample
    logic match_owner;
    logic end_owner;
    logic end_hit;
    logic [1:0] end_sample;
    graph_e measured;

    assign measured = vertical_q[s] ? GRAPH_X : GRAPH_Z;
    assign match_owner = (owner_q[s] == match_tile_q);

    // An aborted window whose rounds reach S committed nothing from S - 1 on, so the frame
    // is the sample, without a facing parity, and the outcome is untrusted
    assign end_owner = (owner_q[s] == frame_merge_end_tile_i);
    assign end_hit = frame_merge_end_valid_i && active_q[s] &&
        tiles_q[s][frame_merge_end_tile_i] &&
        !round_after(
        start_q[s], frame_merge_end_round_i
    );
    assign end_sample[SideOwner] = end_hit && end_owner && !sampled_q[s][SideOwner];
    assign end_sample[SidePartner] = end_hit && !end_owner && !sampled_q[s][SidePartner];

    assign sample_now[s][SideOwner] = (match_mask_q[s] && match_owner) || end_sample[SideOwner];
    assign sample_now[s][SidePartner] = (match_mask_q[s] && !match_owner) ||
        end_sample[SidePartner];

    // The owner merges on its east or south edge: its east X or south Z frame bit and its
    // offset; the partner merges on its west or north edge: its X or Z frame bit
    assign sample_value[s] = (match_mask_q[s] && (match_owner ?
        (match_high[measured] ^ match_offset[measured]) : match_term[measured])) ^
        ((end_sample != '0) && (end_owner ?
        (frame_merge_end_high_i[measured] ^ frame_merge_end_offset_i[measured]) :
        frame_merge_end_term_i[measured]));
    assign sample_lost[s] = (end_sample != '0);
  end

  // Add a fold to every merge that waited for it and has already sampled a tile that the fold
  // changes; only a split of the other orientation changes the terms it samples. The partner
  // merges on its west or north edge and samples its X or Z frame bit, which takes the
  // byproduct. The owner merges on its east or south edge and samples its east X or south Z
  // frame bit, which takes the byproduct too, and its offset, which takes the closure parity.
  slot_mask_t fold_add_partner;
  slot_mask_t fold_add_owner;
  slot_mask_t fold_add;

  for (genvar s = 0; s < Slots; s++) begin : g_fold_add
    logic waited;
    logic partner_sampled;
    logic owner_sampled;
    logic partner_change;
    logic owner_change;

    assign waited = ((split_wait_q[s] & fold_mask) != '0);
    assign partner_sampled = sampled_q[s][SidePartner] || sample_now[s][SidePartner];
    assign owner_sampled = sampled_q[s][SideOwner] || sample_now[s][SideOwner];
    assign partner_change = (partner_q[s] == fold_owner) && fold_value;
    assign owner_change = ((owner_q[s] == fold_owner) && (fold_value ^ fold_closure[SideOwner])) ||
        ((owner_q[s] == fold_partner) && fold_closure[SidePartner]);
    assign fold_add_partner[s] = fold_valid && waited && (vertical_q[s] != fold_vertical) &&
        partner_sampled && partner_change;
    assign fold_add_owner[s] = fold_valid && waited && (vertical_q[s] != fold_vertical) &&
        owner_sampled && owner_change;
  end

  assign fold_add = fold_add_partner ^ fold_add_owner;

  // Form an outcome once every part is in and every earlier split of its tiles is folded
  slot_mask_t split_clear;
  slot_mask_t form;
  slot_mask_t form_untrusted;

  for (genvar s = 0; s < Slots; s++) begin : g_form
    assign split_clear[s] = (split_wait_q[s] == '0);
    assign form[s] = active_q[s] && !formed_q[s] && start_seen_q[s] && (&sampled_q[s]) &&
        seam_done_q[s] && split_clear[s];
    assign form_untrusted[s] = untrusted_q[s] || aborted_q[s] ||
        frame_merge_untrusted_i[owner_q[s]] || frame_merge_untrusted_i[partner_q[s]];
  end

  assign merge_queue_split_clear_o = split_clear;
  assign merge_queue_hold_o = active_q;
  assign merge_queue_form_o = form;
  assign merge_queue_form_value_o = value_q ^ sample_value_q;
  assign merge_queue_form_untrusted_o = form_untrusted;

  // Record state
  round_t check_split_round;

  assign check_split_round = frame_merge_check_cmd_i.round +
      round_t'(frame_merge_check_cmd_i.length);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      start_seen_q <= '0;
      sampled_q <= '0;
      seam_done_q <= '0;
      aborted_q <= '0;
      closed_q <= '0;
      split_seen_q <= '0;
      folded_q <= '0;
      formed_q <= '0;
      value_q <= '0;
      sample_value_q <= '0;
      untrusted_q <= '0;
      byproduct_q <= '0;
      closure_q <= '0;
      start_product_q <= '0;
      start_erased_q <= '0;
      split_product_q <= '0;
      split_erased_q <= '0;
      split_closure_q <= '0;
      split_wait_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        // Open a record for an accepted MERGE
        if (check_hit[s] && frame_merge_check_merge_i) begin
          active_q[s] <= 1'b1;
          start_seen_q[s] <= 1'b0;
          sampled_q[s] <= '0;
          seam_done_q[s] <= 1'b0;
          aborted_q[s] <= 1'b0;
          closed_q[s] <= 1'b0;
          split_seen_q[s] <= 1'b0;
          folded_q[s] <= 1'b0;
          formed_q[s] <= 1'b0;
          value_q[s] <= 1'b0;
          sample_value_q[s] <= 1'b0;
          untrusted_q[s] <= 1'b0;
          byproduct_q[s] <= 1'b0;
          closure_q[s] <= '0;
          start_product_q[s] <= 1'b0;
          start_erased_q[s] <= 1'b0;
          split_product_q[s] <= 1'b0;
          split_erased_q[s] <= 1'b0;
          split_closure_q[s] <= '0;
        end else begin
          if (retire[s]) begin
            active_q[s] <= 1'b0;
          end

          // Seam product at S; the product of an erased round S is 0
          if (start_hit[s] || start_change[s]) begin
            start_seen_q[s] <= 1'b1;
            start_product_q[s] <= event_product;
            start_erased_q[s] <= frame_merge_event_i.erased;
          end

          // Seam readout at E
          if (split_hit[s] || split_change[s]) begin
            split_seen_q[s] <= 1'b1;
            split_product_q[s] <= frame_merge_event_i.parity[0];
            split_erased_q[s] <= frame_merge_event_i.erased;
            split_closure_q[s] <= frame_merge_event_i.closure;
          end

          if (split_find[s] || close_find[s]) begin
            closed_q[s] <= 1'b1;
          end

          // Seam window result
          if (seam_hit[s]) begin
            if (seam_q.final_window) begin
              seam_done_q[s] <= 1'b1;
            end
            if (seam_q.aborted) begin
              aborted_q[s] <= 1'b1;
            end
          end

          sampled_q[s] <= sampled_q[s] | sample_now[s];

          if (fold_mask[s]) begin
            folded_q[s] <= 1'b1;
          end

          if (form[s]) begin
            formed_q[s] <= 1'b1;
          end

          // Add a frame sample a cycle late, because the frame terms settle late in the state
          // stage; the value of a record is value_q ^ sample_value_q
          sample_value_q[s] <= sample_value[s];
          value_q[s] <= value_q[s] ^ sample_value_q[s] ^ (start_hit[s] && event_product) ^
              (start_change[s] && (start_product_q[s] ^ event_product)) ^
              (seam_hit[s] && !seam_q.aborted && seam_q.outcome_cut) ^ fold_add[s];
          untrusted_q[s] <= untrusted_q[s] || sample_lost[s];
          byproduct_q[s] <= byproduct_q[s] ^ (split_hit[s] && frame_merge_event_i.parity[0]) ^
              (split_change[s] && (split_product_q[s] ^ frame_merge_event_i.parity[0])) ^
              (seam_hit[s] && !seam_q.aborted && seam_q.byproduct);

          // Closure parities by side of the chain: the seam readouts at E and the seam windows'
          // closure flips
          closure_q[s] <= closure_q[s] ^ (split_hit[s] ? frame_merge_event_i.closure : '0) ^
              (split_change[s] ? (split_closure_q[s] ^ frame_merge_event_i.closure) : '0) ^
              ((seam_hit[s] && !seam_q.aborted) ? seam_q.closure : '0);
        end

        // Every checked command keeps the splits that it waits for
        if (check_hit[s]) begin
          split_wait_q[s] <= check_split_wait;
        end else begin
          split_wait_q[s] <= split_wait_q[s] & ~fold_mask;
        end
      end
    end
  end

  // Record fields, written when the MERGE is checked
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (check_hit[s] && frame_merge_check_merge_i) begin
        owner_q[s] <= check_owner;
        partner_q[s] <= check_partner;
        tiles_q[s] <= (NUM_TILES'(1) << check_owner) | (NUM_TILES'(1) << check_partner);
        vertical_q[s] <= (frame_merge_check_cmd_i.basis == BASIS_X);
        start_q[s] <= frame_merge_check_cmd_i.round;
        split_round_q[s] <= check_split_round;
      end
    end
  end

  // The owner and the merge start name the merge, the builder carries a seam parity in bit 0,
  // and the controller has checked the command fields that a record does not keep
  logic unused_inputs;

  assign unused_inputs = ^{
    frame_merge_check_cmd_i.opcode,
    frame_merge_check_cmd_i.id,
    frame_merge_check_cmd_i.distance,
    frame_merge_check_cmd_i.reserved,
    seam_q.partner,
    seam_q.vertical,
    frame_merge_event_i.basis,
    frame_merge_event_i.parity[1]
  };

endmodule
