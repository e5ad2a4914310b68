// Frame unit event intake

module psc_frame_intake
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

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

    // Run after the initialization sweep
    output logic intake_frame_run_o,

    // Commit records to apply, and those that wait for the merge unit
    output commit_rec_t [NUM_TILES-1:0] intake_state_commit_o,
    output logic        [NUM_TILES-1:0] intake_state_commit_apply_o,
    output logic        [NUM_TILES-1:0] intake_state_commit_untrusted_o,
    output logic        [NUM_TILES-1:0] intake_merge_seg_request_o,
    output round_t      [NUM_TILES-1:0] intake_merge_seg_round_o,
    input  logic        [NUM_TILES-1:0] merge_intake_seg_apply_i,

    // Window ends
    output logic                        intake_merge_end_valid_o,
    output window_end_t                 intake_merge_end_o,
    output logic        [NUM_TILES-1:0] intake_state_end_hit_o,

    // Seam events and erased split rounds
    output raw_event_t intake_merge_event_o,
    output logic       intake_merge_start_valid_o,
    output logic       intake_merge_split_valid_o,
    input  logic       merge_intake_split_quiet_i,

    // Erased split rounds that wait for the fault register
    output logic   [NUM_TILES-1:0] intake_outcome_split_fault_request_o,
    output round_t [NUM_TILES-1:0] intake_outcome_split_fault_round_o,
    input  logic   [NUM_TILES-1:0] outcome_intake_split_fault_grant_i,

    // Allocations that take effect, and erased ones that wait for the fault register
    output logic         [NUM_TILES-1:0] intake_state_alloc_o,
    output frame_alloc_t [NUM_TILES-1:0] intake_state_alloc_info_o,
    output logic         [NUM_TILES-1:0] intake_state_realloc_o,
    output frame_alloc_t                 intake_state_realloc_info_o,
    output logic         [NUM_TILES-1:0] intake_outcome_alloc_fault_request_o,
    output round_t       [NUM_TILES-1:0] intake_outcome_alloc_fault_round_o,
    input  logic         [NUM_TILES-1:0] outcome_intake_alloc_fault_grant_i,

    // Patch state
    output logic           [NUM_TILES-1:0] intake_frame_live_o,
    output round_t         [NUM_TILES-1:0] intake_frame_alloc_round_o,
    output logic           [NUM_TILES-1:0] intake_outcome_final_done_o,
    output round_t         [NUM_TILES-1:0] intake_outcome_committed_o,
    output frame_readout_t [NUM_TILES-1:0] intake_outcome_readout_o,
    input  logic           [NUM_TILES-1:0] outcome_intake_form_i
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

  assign intake_frame_run_o = run_q;

  // Input registers
  logic [NUM_TILES-1:0] commit_take;
  logic [NUM_TILES-1:0] commit_load;
  logic [NUM_TILES-1:0] commit_valid_q;
  logic [NUM_TILES-1:0] commit_apply;
  logic [NUM_TILES-1:0] commit_hold;
  commit_rec_t [NUM_TILES-1:0] commit_in;
  logic [NUM_TILES-1:0] commit_in_untrusted;
  round_t [NUM_TILES-1:0] commit_in_segment;
  round_t [NUM_TILES-1:0] commit_in_last;
  commit_rec_t [NUM_TILES-1:0] commit_q;
  logic [NUM_TILES-1:0] commit_untrusted_q;
  round_t [NUM_TILES-1:0] segment_round_q;
  round_t [NUM_TILES-1:0] commit_last_q;
  logic end_take;
  logic end_valid_q;
  logic end_hold;
  window_end_t end_q;
  logic event_take;
  logic event_valid_q;
  raw_event_t event_q;
  round_t event_before_q;
  logic [NUM_TILES-1:0] form;

  assign form = outcome_intake_form_i;

  // Apply the commit records of a tile whose ALLOC has been applied and whose final window has
  // not ended. A record of a later patch, and every record behind one that is held, goes to the
  // tile's hold queue, which the tile's next patch drains once its ALLOC has taken effect. A
  // record that holds a merge start waits in its register until the merge unit has matched it
  logic [NUM_TILES-1:0] live_q;
  logic [NUM_TILES-1:0] final_done_q;
  logic [NUM_TILES-1:0] next_patch;
  logic [NUM_TILES-1:0] hold_busy;
  logic [NUM_TILES-1:0] hold_empty;
  logic [NUM_TILES-1:0] hold_full;
  logic [NUM_TILES-1:0] end_hit;
  logic [NUM_TILES-1:0] end_final;
  logic [NUM_TILES-1:0] end_near;
  logic [NUM_TILES-1:0] commit_ready;
  logic [NUM_TILES-1:0] hold_ready;
  logic [NUM_TILES-1:0] hold_take;
  logic [NUM_TILES-1:0] record_plain;
  frame_hold_t [NUM_TILES-1:0] open_q;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_ready
    // The next window belongs to a later patch once the final window has been taken
    assign next_patch[t] = !live_q[t] || final_done_q[t] ||
        (commit_valid_q[t] && commit_q[t].final_window);
    assign hold_busy[t] = !hold_empty[t] || open_q[t].valid;
    assign end_near[t] = end_valid_q && (end_q.tile == tile_t'(t));
    assign record_plain[t] = !dec_frame_commit_i[t].final_window &&
        !dec_frame_commit_i[t].segment_valid;

    assign commit_ready[t] = run_q && !next_patch[t] && !hold_busy[t] && !commit_hold[t] &&
        !(end_hit[t] && end_final[t]);

    // Hold a record after a window end of the tile in the end register, which goes first. A
    // plain record only folds, so it needs no free entry
    assign hold_ready[t] = run_q && (next_patch[t] || hold_busy[t]) && !end_near[t] &&
        (record_plain[t] || !hold_full[t]);
  end

  assign commit_take = dec_frame_commit_valid_i & commit_ready;
  assign hold_take = dec_frame_commit_valid_i & hold_ready;
  assign frame_dec_commit_ready_o = commit_ready | hold_ready;

  // Take every window end; one that meets a held commit record of its tile is the later window,
  // and a final one waits while its hold queue has no free entry
  assign end_hold = end_valid_q && (commit_hold[end_q.tile] ||
      (end_q.final_window && hold_full[end_q.tile]));
  assign frame_sched_end_ready_o = run_q && !end_hold;
  assign end_take = sched_frame_end_valid_i && frame_sched_end_ready_o;

  // Take every raw event; a tile's events that cannot take effect are parked per tile, and an
  // erased split round waits for the fault register in its owner's own record
  assign frame_build_event_ready_o = run_q;
  assign event_take = build_frame_event_valid_i && frame_build_event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= '0;
      commit_untrusted_q <= '0;
      end_valid_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= commit_load | commit_hold;
      end_valid_q <= end_take || end_hold;
      event_valid_q <= event_take;
      for (int t = 0; t < NUM_TILES; t++) begin
        if (commit_load[t]) begin
          commit_untrusted_q[t] <= commit_in_untrusted[t];
        end
      end
    end
  end

  // Register each record with the round of its merge start and its last committed round; the
  // last round is registered here, because the apply select of a record that waits for the merge
  // unit arrives late in its cycle
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_commit_in
    always_ff @(posedge clk_i) begin
      if (commit_load[t]) begin
        commit_q[t] <= commit_in[t];
        segment_round_q[t] <= commit_in_segment[t];
        commit_last_q[t] <= commit_in_last[t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_take) begin
      end_q <= sched_frame_end_i;
    end
    if (event_take) begin
      event_q <= build_frame_event_i;
      event_before_q <= build_frame_event_i.round - round_t'(1);
    end
  end

  // Patch state
  round_t [NUM_TILES-1:0] committed_q;
  logic [NUM_TILES-1:0] readout_valid_q;
  logic [NUM_TILES-1:0] readout_parity_q;
  logic [NUM_TILES-1:0] readout_erased_q;
  round_t [NUM_TILES-1:0] readout_round_q;

  // Parked events: the ALLOC and READOUT events of each tile that cannot take effect yet, in
  // the order of arrival, so a tile may run any number of patches ahead of its outcomes
  frame_park_t [NUM_TILES-1:0] park_head;
  round_t [NUM_TILES-1:0] park_before;
  frame_park_t park_word;
  logic [NUM_TILES-1:0] park_empty;
  logic [NUM_TILES-1:0] park_push;
  logic [NUM_TILES-1:0] park_pop;
  logic [NUM_TILES-1:0] park_lookup;
  logic [NUM_TILES-1:0] park_hold;
  logic [NUM_TILES-1:0] park_replace;
  logic [NUM_TILES-1:0][$clog2(FRAME_PARK_DEPTH+1)-1:0] park_count;

  // Allocation applied to each live tile
  round_t [NUM_TILES-1:0] alloc_round_q;
  logic [NUM_TILES-1:0] alloc_erased_q;
  logic [NUM_TILES-1:0] alloc_refault_q;

  // Erased split rounds of each seam owner
  logic [NUM_TILES-1:0] split_fault_q;
  round_t [NUM_TILES-1:0] split_fault_round_q;

  // Route the held raw event; seam events go to the merge unit in variant A
  logic event_alloc;
  logic event_readout;
  logic event_start;
  logic event_split;
  logic split_fault;
  logic split_quiet;
  logic [NUM_TILES-1:0] event_tile;

  assign event_alloc = event_valid_q && (event_q.kind == RAW_ALLOC);
  assign event_readout = event_valid_q && (event_q.kind == RAW_READOUT);
  assign event_start = SURGERY_EN && event_valid_q && (event_q.kind == RAW_SEAM_START);
  assign event_split = SURGERY_EN && event_valid_q && (event_q.kind == RAW_SEAM_SPLIT);
  assign event_tile = NUM_TILES'(1) << event_q.tile;

  assign park_word = '{
          alloc: (event_q.kind == RAW_ALLOC),
          round: event_q.round,
          basis: event_q.basis,
          erased: event_q.erased,
          parity: event_q.parity
      };

  // Find the earlier event of a repeated ALLOC or READOUT: parked, held as the tile's readout,
  // or applied as the live patch's allocation
  logic [NUM_TILES-1:0] readout_replace;
  logic [NUM_TILES-1:0] alloc_replace;
  logic [NUM_TILES-1:0] repeat_hit;
  logic event_repeat;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_repeat
    assign park_lookup[t] = (event_alloc || event_readout) && event_tile[t];
    assign readout_replace[t] = event_readout && event_tile[t] && readout_valid_q[t] &&
        (readout_round_q[t] == event_q.round);
    assign alloc_replace[t] = event_alloc && event_tile[t] && live_q[t] &&
        (alloc_round_q[t] == event_q.round);
    assign repeat_hit[t] = park_replace[t] || readout_replace[t] || alloc_replace[t];
  end

  assign event_repeat = (repeat_hit != '0);

  // Log an erased split round; a repeated split round of an erased one has logged its record
  // already
  assign split_quiet  = merge_intake_split_quiet_i;
  assign split_fault  = event_split && event_q.erased && !split_quiet;

  // Decode the inputs of each tile
  logic [NUM_TILES-1:0] alloc_now;
  logic [NUM_TILES-1:0] alloc_resume;
  logic [NUM_TILES-1:0] alloc_hit;
  logic [NUM_TILES-1:0] alloc_fault_request;
  logic [NUM_TILES-1:0] head_alloc;
  logic [NUM_TILES-1:0] head_readout;
  logic [NUM_TILES-1:0] readout_now;
  logic [NUM_TILES-1:0] readout_resume;
  logic [NUM_TILES-1:0] end_queue;
  logic [NUM_TILES-1:0] segment_wait;
  logic [NUM_TILES-1:0] segment_apply;

  assign segment_apply = merge_intake_seg_apply_i;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_hit
    logic alloc_event;
    logic readout_event;
    logic end_event;

    // Only the event's own tile can find a repeat, so its own hit stands for all of them
    assign alloc_event = event_alloc && !repeat_hit[t] && event_tile[t];
    assign readout_event = event_readout && !repeat_hit[t] && event_tile[t];

    // Classify the oldest parked event
    assign head_alloc[t] = !park_empty[t] && park_head[t].alloc;
    assign head_readout[t] = !park_empty[t] && !park_head[t].alloc;

    // Start a free tile at once, park the ALLOC of a live one until its outcome is formed. An
    // erased allocation always parks, because it waits for the fault register. The queue keeps
    // its head in the cycle that a repeated event replaces one of its entries. A live patch
    // whose allocation was replaced by an erased one asks for the fault register first
    assign alloc_now[t] = alloc_event && park_empty[t] && !live_q[t] && !event_q.erased;
    assign alloc_fault_request[t] = alloc_refault_q[t] ||
        (head_alloc[t] && !park_hold[t] && !live_q[t] && park_head[t].erased);
    assign alloc_resume[t] = head_alloc[t] && !park_hold[t] && !live_q[t] &&
        (!park_head[t].erased || (outcome_intake_alloc_fault_grant_i[t] && !alloc_refault_q[t]));
    assign alloc_hit[t] = alloc_now[t] || alloc_resume[t];

    // Hold a readout while the tile holds none, else park it behind the held one
    assign readout_now[t] = readout_event && park_empty[t] && !readout_valid_q[t];
    assign readout_resume[t] = head_readout[t] && !park_hold[t] && !readout_valid_q[t];

    // Park every event that cannot take effect, and release the oldest one that can
    assign park_push[t] = (alloc_event && !alloc_now[t]) || (readout_event && !readout_now[t]);
    assign park_pop[t] = alloc_resume[t] || readout_resume[t];

    // Hold the window end of a later patch, and any end behind a held record
    assign end_event = end_valid_q && !end_hold && (end_q.tile == tile_t'(t));
    assign end_queue[t] = end_event && (next_patch[t] || hold_busy[t]);
    assign end_hit[t] = end_event && !end_queue[t];
    assign end_final[t] = end_q.final_window;

    // Apply a record at once, or one that holds a merge start once it is matched
    assign segment_wait[t] = SURGERY_EN && commit_valid_q[t] && commit_q[t].segment_valid;
    assign commit_apply[t] = commit_valid_q[t] && (!segment_wait[t] || segment_apply[t]);
    assign commit_hold[t] = commit_valid_q[t] && !commit_apply[t];
  end

  // Hold the records and window ends of a later patch in window order. A plain record or an
  // aborted window that does not end its patch folds into the open fold behind the queue; a
  // record that holds a merge start or ends its patch, or an aborted final window, takes an
  // entry with the open fold folded into its parities before its merge start, and so its frame
  // sample. Once the tile's patch has started, the hold is drained in order through the commit
  // register whenever that is empty, the queue head first, then the open fold
  logic [NUM_TILES-1:0] hold_push;
  logic [NUM_TILES-1:0] drain_pop;
  logic [NUM_TILES-1:0] drain_open;
  frame_held_t [NUM_TILES-1:0] hold_push_word;
  frame_held_t [NUM_TILES-1:0] hold_head;
  round_t [NUM_TILES-1:0] hold_head_last;
  round_t [NUM_TILES-1:0] hold_head_segment;
  logic [NUM_TILES-1:0][$clog2(FRAME_HOLD_DEPTH+1)-1:0] hold_count;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_hold
    logic drain;
    logic item_valid;
    frame_held_t item;
    logic item_entry;
    round_t item_last;
    round_t record_last;
    round_t record_segment;
    frame_hold_t open_base;
    frame_hold_t open_fold;
    logic [LAYER_COUNT_W-1:0] end_layers;

    // Drain into an empty commit register while the patch is open
    assign drain = run_q && live_q[t] && !final_done_q[t] && !commit_valid_q[t] && hold_busy[t];
    assign drain_pop[t] = drain && !hold_empty[t];
    assign drain_open[t] = drain && hold_empty[t];

    // The held item of this cycle: a record, or a window end as a record of zero parities
    assign end_layers = LAYER_COUNT_W'(end_q.last_round) - LAYER_COUNT_W'(end_q.first_round) +
        LAYER_COUNT_W'(1);

    always_comb begin
      item = '0;
      if (hold_take[t]) begin
        item.record = dec_frame_commit_i[t];
      end else begin
        item.untrusted = 1'b1;
        item.record.tile = tile_t'(t);
        item.record.first_round = end_q.first_round;
        item.record.commit_layers = end_layers;
        item.record.final_window = end_q.final_window;
      end
    end

    assign item_valid = hold_take[t] || end_queue[t];
    assign item_entry = item.record.final_window || item.record.segment_valid;

    // Add the decoder record's rounds ahead of every select, so that a drain only selects them
    assign record_last = dec_frame_commit_i[t].first_round +
        round_t'(dec_frame_commit_i[t].commit_layers) - round_t'(1);
    assign record_segment = dec_frame_commit_i[t].first_round +
        round_t'(dec_frame_commit_i[t].segment_layer);
    assign item_last = hold_take[t] ? record_last : end_q.last_round;

    // Fold the item into the open fold, or the open fold into the item's entry
    assign open_base = drain_open[t] ? '0 : open_q[t];

    always_comb begin
      open_fold = open_base;
      open_fold.valid = 1'b1;
      open_fold.untrusted = open_base.untrusted || item.untrusted;
      open_fold.first_round = item.record.first_round;
      open_fold.commit_layers = item.record.commit_layers;
      open_fold.last_round = item_last;
      open_fold.cut = open_base.cut ^ item.record.cut_parity ^ item.record.cut_parity_late;
      open_fold.cut_high = open_base.cut_high ^ item.record.cut_high ^ item.record.cut_high_late;
      open_fold.offset = open_base.offset ^ item.record.offset_parity;
    end

    always_comb begin
      hold_push_word[t] = item;
      hold_push_word[t].untrusted = item.untrusted || open_base.untrusted;
      hold_push_word[t].record.cut_parity = item.record.cut_parity ^ open_base.cut;
      hold_push_word[t].record.cut_high = item.record.cut_high ^ open_base.cut_high;
      hold_push_word[t].record.offset_parity = item.record.offset_parity ^ open_base.offset;
    end

    // Push from the port's own flags, because the item's select comes too late for the write
    // enables of every slot. A window end never meets a record taken into the hold
    assign hold_push[t] = (hold_take[t] && !record_plain[t]) ||
        (end_queue[t] && end_q.final_window);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[t] <= '0;
      end else if (item_valid) begin
        open_q[t] <= item_entry ? '0 : open_fold;
      end else begin
        open_q[t] <= open_base;
      end
    end

    // Hold queue
    psc_frame_hold #(
        .TILE(tile_t'(t))
    ) u_hold (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_i(hold_push[t]),
        .data_i(hold_push_word[t]),
        .pop_i(drain_pop[t]),
        .data_o(hold_head[t]),
        .last_round_o(hold_head_last[t]),
        .segment_round_o(hold_head_segment[t]),
        .empty_o(hold_empty[t]),
        .full_o(hold_full[t]),
        .count_o(hold_count[t])
    );

    // Load the commit register from the decoder, the queue head or the open fold
    always_comb begin
      commit_in[t] = dec_frame_commit_i[t];
      commit_in_untrusted[t] = 1'b0;
      commit_in_segment[t] = record_segment;
      commit_in_last[t] = record_last;
      if (drain_pop[t]) begin
        commit_in[t] = hold_head[t].record;
        commit_in_untrusted[t] = hold_head[t].untrusted;
        commit_in_segment[t] = hold_head_segment[t];
        commit_in_last[t] = hold_head_last[t];
      end else if (drain_open[t]) begin
        commit_in[t] = '0;
        commit_in[t].tile = tile_t'(t);
        commit_in[t].first_round = open_q[t].first_round;
        commit_in[t].commit_layers = open_q[t].commit_layers;
        commit_in[t].cut_parity = open_q[t].cut;
        commit_in[t].offset_parity = open_q[t].offset;
        commit_in[t].cut_high = open_q[t].cut_high;
        commit_in_untrusted[t] = open_q[t].untrusted;
        commit_in_segment[t] = open_q[t].first_round;
        commit_in_last[t] = open_q[t].last_round;
      end
    end

    assign commit_load[t] = commit_take[t] || drain_pop[t] || drain_open[t];
  end

  // Update the patch state; a window end in the same cycle as a commit is the later window
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    frame_alloc_t alloc_info;
    round_t alloc_before;

    assign alloc_info.round = alloc_resume[t] ? park_head[t].round : event_q.round;
    assign alloc_info.basis = alloc_resume[t] ? park_head[t].basis : event_q.basis;
    assign alloc_info.erased = alloc_resume[t] ? park_head[t].erased : event_q.erased;
    assign alloc_info.parity = alloc_resume[t] ? park_head[t].parity : event_q.parity;

    assign intake_state_alloc_info_o[t] = alloc_info;

    // The round before A, formed ahead of the select
    assign alloc_before = alloc_resume[t] ? park_before[t] : event_before_q;

    // Keep the applied allocation; a repeated one replaces the products of one not erased
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_round_q[t]   <= '0;
        alloc_erased_q[t]  <= 1'b0;
        alloc_refault_q[t] <= 1'b0;
      end else begin
        if (alloc_hit[t]) begin
          alloc_round_q[t]  <= alloc_info.round;
          alloc_erased_q[t] <= alloc_info.erased;
        end else if (alloc_replace[t]) begin
          alloc_erased_q[t] <= alloc_erased_q[t] || event_q.erased;
        end

        if (alloc_replace[t] && !alloc_erased_q[t] && event_q.erased) begin
          alloc_refault_q[t] <= 1'b1;
        end else if (outcome_intake_alloc_fault_grant_i[t]) begin
          alloc_refault_q[t] <= 1'b0;
        end
      end
    end

    assign intake_state_realloc_o[t] = alloc_replace[t] && !alloc_erased_q[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[t] <= 1'b0;
        committed_q[t] <= '0;
        final_done_q[t] <= 1'b0;
      end else begin
        // Start a patch; the event names round A even when A is erased
        if (alloc_hit[t]) begin
          live_q[t] <= 1'b1;
          committed_q[t] <= alloc_before;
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
          committed_q[t] <= end_q.last_round;
          if (end_final[t]) begin
            final_done_q[t] <= 1'b1;
          end
        end

        // End the patch with its readout outcome
        if (form[t]) begin
          live_q[t] <= 1'b0;
          final_done_q[t] <= 1'b0;
        end
      end
    end

    // Park queue
    psc_frame_park u_park (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_i(park_push[t]),
        .data_i(park_word),
        .pop_i(park_pop[t]),
        .data_o(park_head[t]),
        .round_before_o(park_before[t]),
        .empty_o(park_empty[t]),
        .count_o(park_count[t]),
        .replace_valid_i(park_lookup[t]),
        .replace_i(park_word),
        .replace_hit_o(park_replace[t])
    );

    assign park_hold[t] = park_replace[t];
    assign intake_outcome_alloc_fault_round_o[t] = alloc_refault_q[t] ? alloc_round_q[t] :
        park_head[t].round;

    // Keep the readout event until the outcome is formed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        readout_valid_q[t]  <= 1'b0;
        readout_parity_q[t] <= 1'b0;
        readout_erased_q[t] <= 1'b0;
        readout_round_q[t]  <= '0;
      end else begin
        if (readout_resume[t]) begin
          readout_valid_q[t]  <= 1'b1;
          readout_parity_q[t] <= park_head[t].parity[0];
          readout_erased_q[t] <= park_head[t].erased;
          readout_round_q[t]  <= park_head[t].round;
        end else if (readout_now[t]) begin
          readout_valid_q[t]  <= 1'b1;
          readout_parity_q[t] <= event_q.parity[0];
          readout_erased_q[t] <= event_q.erased;
          readout_round_q[t]  <= event_q.round;
        end else if (form[t]) begin
          readout_valid_q[t] <= 1'b0;
        end else if (readout_replace[t]) begin
          readout_parity_q[t] <= event_q.parity[0];
          readout_erased_q[t] <= readout_erased_q[t] || event_q.erased;
        end
      end
    end

    // Keep an erased split round of the tile until its record is logged
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        split_fault_q[t] <= 1'b0;
        split_fault_round_q[t] <= '0;
      end else begin
        if (split_fault && event_tile[t]) begin
          split_fault_q[t] <= 1'b1;
          split_fault_round_q[t] <= event_q.round;
        end else if (outcome_intake_split_fault_grant_i[t]) begin
          split_fault_q[t] <= 1'b0;
        end
      end
    end

    assign intake_outcome_readout_o[t] = '{
            valid: readout_valid_q[t],
            parity: readout_parity_q[t],
            erased: readout_erased_q[t],
            round: readout_round_q[t]
        };
  end

  // Outputs to the later stages
  assign intake_state_commit_o = commit_q;
  assign intake_state_commit_apply_o = commit_apply;
  assign intake_state_commit_untrusted_o = commit_untrusted_q;
  assign intake_merge_seg_request_o = segment_wait;
  assign intake_merge_seg_round_o = segment_round_q;
  assign intake_merge_end_valid_o = end_valid_q && !end_hold;
  assign intake_merge_end_o = end_q;
  assign intake_state_end_hit_o = end_hit;
  assign intake_merge_event_o = event_q;
  assign intake_merge_start_valid_o = event_start;
  assign intake_merge_split_valid_o = event_split;
  assign intake_outcome_split_fault_request_o = split_fault_q;
  assign intake_outcome_split_fault_round_o = split_fault_round_q;
  assign intake_state_alloc_o = alloc_hit;
  assign intake_state_realloc_info_o = '{
          round: event_q.round,
          basis: event_q.basis,
          erased: event_q.erased,
          parity: event_q.parity
      };
  assign intake_outcome_alloc_fault_request_o = alloc_fault_request;
  assign intake_frame_live_o = live_q;
  assign intake_frame_alloc_round_o = alloc_round_q;
  assign intake_outcome_final_done_o = final_done_q;
  assign intake_outcome_committed_o = committed_q;

endmodule
