// Frame unit event intake checker

module psc_frame_intake_checker
  import psc_pkg::*;
  import psc_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Input streams
    input logic        [NUM_TILES-1:0] dec_frame_commit_valid_i,
    input logic        [NUM_TILES-1:0] frame_dec_commit_ready_o,
    input commit_rec_t [NUM_TILES-1:0] dec_frame_commit_i,
    input logic                        sched_frame_end_valid_i,
    input logic                        frame_sched_end_ready_o,
    input window_end_t                 sched_frame_end_i,
    input logic                        build_frame_event_valid_i,
    input logic                        frame_build_event_ready_o,
    input raw_event_t                  build_frame_event_i,

    // Tile state
    input logic [NUM_TILES-1:0] live_q,
    input logic [NUM_TILES-1:0] readout_valid_q,
    input logic [NUM_TILES-1:0] form,
    input logic [NUM_TILES-1:0] commit_take,
    input logic [NUM_TILES-1:0] commit_load,
    input commit_rec_t [NUM_TILES-1:0] commit_in,
    input logic [NUM_TILES-1:0] commit_valid_q,
    input logic [NUM_TILES-1:0] commit_untrusted_q,
    input logic [NUM_TILES-1:0] commit_hold,
    input logic [NUM_TILES-1:0] commit_apply,
    input commit_rec_t [NUM_TILES-1:0] commit_q,
    input round_t [NUM_TILES-1:0] commit_last_q,
    input logic end_valid_q,
    input logic end_hold,
    input window_end_t end_q,
    input logic [NUM_TILES-1:0] end_hit,
    input logic [NUM_TILES-1:0] end_queue,
    input logic [NUM_TILES-1:0] final_done_q,
    input logic [NUM_TILES-1:0] alloc_hit,
    input frame_park_t [NUM_TILES-1:0] park_head,
    input logic park_alloc,
    input tile_t event_tile,
    input logic [NUM_TILES-1:0][$clog2(FRAME_PARK_DEPTH+1)-1:0] park_count,
    input logic [NUM_TILES-1:0] park_empty,
    input logic [NUM_TILES-1:0] park_push,
    input logic [NUM_TILES-1:0] park_pop,
    input logic [NUM_TILES-1:0] head_alloc,
    input logic [NUM_TILES-1:0] head_readout,
    input logic [NUM_TILES-1:0] alloc_fault_request,
    input round_t [NUM_TILES-1:0] readout_round_q,
    input round_t park_round,
    input logic split_fault,
    input logic [NUM_TILES-1:0] split_fault_q,
    input logic [NUM_TILES-1:0] outcome_intake_split_fault_grant_i,

    // Records and window ends of later patches
    input logic        [NUM_TILES-1:0]                                 hold_take,
    input logic        [NUM_TILES-1:0]                                 hold_busy,
    input logic        [NUM_TILES-1:0]                                 hold_empty,
    input logic        [NUM_TILES-1:0]                                 hold_full,
    input logic        [NUM_TILES-1:0][$clog2(FRAME_HOLD_DEPTH+1)-1:0] hold_count,
    input logic        [NUM_TILES-1:0]                                 hold_push,
    input frame_held_t [NUM_TILES-1:0]                                 hold_push_word,
    input frame_held_t [NUM_TILES-1:0]                                 hold_head,
    input logic        [NUM_TILES-1:0]                                 drain_pop,
    input logic        [NUM_TILES-1:0]                                 drain_open,
    input frame_hold_t [NUM_TILES-1:0]                                 open_q,

    // Repeated events
    input logic                         event_valid_q,
    input logic                         event_repeat,
    input logic         [NUM_TILES-1:0] park_hold,
    input logic         [NUM_TILES-1:0] park_replace,
    input logic         [NUM_TILES-1:0] readout_replace,
    input logic         [NUM_TILES-1:0] alloc_replace,
    input logic         [NUM_TILES-1:0] alloc_refault_q,
    input logic         [NUM_TILES-1:0] outcome_intake_alloc_fault_grant_i,
    input frame_alloc_t [NUM_TILES-1:0] alloc_info
);

  // Round a is later than round b, modulo 2^24
  function automatic logic round_after(input round_t a, input round_t b);
    round_t diff;
    diff = a - b;
    return (diff != '0) && !diff[$bits(round_t)-1];
  endfunction

  // Assertions start two edges after reset, so that every $past reaches a reset value
  logic [1:0] warmup_q;
  logic checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q <= '0;
    end else begin
      warmup_q <= {warmup_q[0], 1'b1};
    end
  end

  assign checks_off = !warmup_q[1] || !rst_ni;

  // Sender rules of the input streams, checked so that a bench fault shows at once
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_commit_in
    assume_commit_hold :
    assume property (@(posedge clk_i) disable iff (checks_off)
      dec_frame_commit_valid_i[t] && !frame_dec_commit_ready_o[t] |=>
          dec_frame_commit_valid_i[t] && $stable(
        dec_frame_commit_i[t]
    ));

    assume_commit_own_tile :
    assume property (@(posedge clk_i) disable iff (checks_off)
      dec_frame_commit_valid_i[t] |-> (dec_frame_commit_i[t].tile == tile_t'(t)));
  end

  assume_end_hold :
  assume property (@(posedge clk_i) disable iff (checks_off)
    sched_frame_end_valid_i && !frame_sched_end_ready_o |=> sched_frame_end_valid_i && $stable(
      sched_frame_end_i
  ));

  assume_event_hold :
  assume property (@(posedge clk_i) disable iff (checks_off)
    build_frame_event_valid_i && !frame_build_event_ready_o |=> build_frame_event_valid_i &&
        $stable(
      build_frame_event_i
  ));

  // Nothing taken before the sweep ends
  assert_idle_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !init_done_i |-> (frame_dec_commit_ready_o == '0) && !frame_sched_end_ready_o &&
        !frame_build_event_ready_o);

  // A held commit record and a held window end keep their contents
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_commit_held
    assert_commit_held :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_hold[t] |=> commit_valid_q[t] && $stable(
        commit_q[t]
    ));

    assert_commit_apply_once :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_apply[t] |-> commit_valid_q[t] && !commit_hold[t]);

    // Track a record loaded into the register until it is applied
    logic record_taken_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_taken_q <= 1'b0;
      end else if (commit_load[t]) begin
        record_taken_q <= 1'b1;
      end else if (commit_apply[t]) begin
        record_taken_q <= 1'b0;
      end
    end

    assert_commit_applied_taken :
    assert property (@(posedge clk_i) disable iff (checks_off) commit_apply[t] |-> record_taken_q);

    assert_commit_not_lost :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_load[t] |-> !record_taken_q || commit_apply[t]);

    assert_commit_load_one :
    assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
        {commit_take[t], drain_pop[t], drain_open[t]}
    ));

    // Every taken record goes to the register or to the hold, never to both
    assert_commit_one_path :
    assert property (@(posedge clk_i) disable iff (checks_off)
      dec_frame_commit_valid_i[t] && frame_dec_commit_ready_o[t] |-> commit_take[t] ^ hold_take[t]);
  end

  assert_end_held :
  assert property (@(posedge clk_i) disable iff (checks_off) end_hold |=> end_valid_q && $stable(
      end_q
  ));

  assert_end_behind_commit :
  assert property (@(posedge clk_i) disable iff (checks_off)
    end_hold |-> end_valid_q && (commit_hold[end_q.tile] ||
        (end_q.final_window && hold_full[end_q.tile])));

  // The next window of a tile belongs to its next patch, which starts after the readout
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_form
    assert_form_alone :
    assert property (@(posedge clk_i) disable iff (checks_off)
      form[t] |-> !commit_valid_q[t] && !end_hit[t]);

    assert_form_live :
    assert property (@(posedge clk_i) disable iff (checks_off)
      form[t] |-> live_q[t] && readout_valid_q[t]);
  end

  // Parked events: never pushed into a full queue, released in order, each ALLOC for the patch
  // after the held readout and each READOUT after it
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_pending
    logic park_full;

    assign park_full = (park_count[t] == $bits(park_count[t])'(FRAME_PARK_DEPTH));

    assert_park_empty :
    assert property (@(posedge clk_i) disable iff (checks_off)
      park_empty[t] == (park_count[t] == '0));

    assert_alloc_idle :
    assert property (@(posedge clk_i) disable iff (checks_off) alloc_hit[t] |-> !live_q[t]);

    // The ring bounds the backlog, so a queue never fills and the port never waits
    assert_park_room :
    assert property (@(posedge clk_i) disable iff (checks_off) park_push[t] |-> !park_full);

    // A pushed round and the head's lie less than half the short round range apart, so the
    // queue extends the head's round without error
    assert_park_span :
    assert property (@(posedge clk_i) disable iff (checks_off)
      park_push[t] && !park_empty[t] |-> round_after(
        park_round, park_head[t].round
    ) && ((park_round - park_head[t].round) < round_t'(2 ** (FRAME_PARK_ROUND_W - 1))));

    assert_park_pop_held :
    assert property (@(posedge clk_i) disable iff (checks_off)
      park_pop[t] |-> head_alloc[t] || head_readout[t]);

    assert_alloc_resume :
    assert property (@(posedge clk_i) disable iff (checks_off)
      head_alloc[t] && !live_q[t] && !alloc_fault_request[t] && !park_hold[t] |->
          alloc_hit[t] && park_pop[t]);

    assert_alloc_after_readout :
    assert property (@(posedge clk_i) disable iff (checks_off)
      head_alloc[t] && live_q[t] && readout_valid_q[t] |-> round_after(
        park_head[t].round, readout_round_q[t]
    ));

    assert_readout_resume :
    assert property (@(posedge clk_i) disable iff (checks_off)
      head_readout[t] && !readout_valid_q[t] && !park_hold[t] |=> readout_valid_q[t] && $past(
        park_pop[t]
    ));

    assert_readout_pending_after :
    assert property (@(posedge clk_i) disable iff (checks_off)
      head_readout[t] && readout_valid_q[t] |-> round_after(
        park_head[t].round, readout_round_q[t]
    ));

    // Nothing of the next patch lands between a final window and its readout outcome
    assert_commit_after_outcome :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_valid_q[t] |-> !final_done_q[t]);

    // Cover a tile that runs two patches ahead, which stalled the port before the park queue
    cover_park_two_patches :
    cover property (@(posedge clk_i) disable iff (checks_off)
      park_push[t] && park_alloc && head_alloc[t]);
  end

  // A record of a patch lands only after the patch's ALLOC, never between a readout outcome and
  // the next ALLOC, where that ALLOC would clear it, even while the event port waits
  logic [NUM_TILES-1:0] idle_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_update_q <= '0;
    end else begin
      idle_update_q <= (idle_update_q | ((commit_apply | end_hit) & ~live_q)) & ~alloc_hit;
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_patch_order
    assert_no_lost_update :
    assert property (@(posedge clk_i) disable iff (checks_off)
      alloc_hit[t] |-> !idle_update_q[t] && !commit_valid_q[t] && !commit_apply[t] && !end_hit[t]);

    assert_commit_in_patch :
    assert property (@(posedge clk_i) disable iff (checks_off) commit_valid_q[t] |-> live_q[t]);

    assert_end_in_patch :
    assert property (@(posedge clk_i) disable iff (checks_off)
      end_hit[t] |-> live_q[t] && !final_done_q[t]);
  end

  // Every record and window end of a tile comes in window order: the commit regions of one
  // patch follow each other, and the next patch starts after the final window
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_arrival
    logic   arrival;
    round_t arrival_first;
    round_t arrival_last;
    logic   arrival_final;
    logic   seen_q;
    logic   last_final_q;
    round_t last_round_q;

    assign arrival = commit_take[t] || hold_take[t] || end_hit[t] || end_queue[t];
    assign arrival_first = (commit_take[t] || hold_take[t]) ?
        dec_frame_commit_i[t].first_round : end_q.first_round;
    assign arrival_last = (commit_take[t] || hold_take[t]) ?
        (dec_frame_commit_i[t].first_round + round_t'(dec_frame_commit_i[t].commit_layers) -
        round_t'(1)) : end_q.last_round;
    assign arrival_final = (commit_take[t] || hold_take[t]) ?
        dec_frame_commit_i[t].final_window : end_q.final_window;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q <= 1'b0;
        last_final_q <= 1'b0;
        last_round_q <= '0;
      end else if (arrival) begin
        seen_q <= 1'b1;
        last_final_q <= arrival_final;
        last_round_q <= arrival_last;
      end
    end

    assert_arrival_one :
    assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
        {commit_take[t], hold_take[t], end_hit[t], end_queue[t]}
    ));

    assert_arrival_next :
    assert property (@(posedge clk_i) disable iff (checks_off)
      arrival && seen_q && !last_final_q |-> (arrival_first == last_round_q + round_t'(1)));

    assert_arrival_after_final :
    assert property (@(posedge clk_i) disable iff (checks_off)
      arrival && seen_q && last_final_q |-> round_after(
        arrival_first, last_round_q
    ));
  end

  // Hold queues: a record or window end of a later patch, and every one behind a held one, is
  // held; only a record that holds a merge start or ends its patch, or an aborted final window,
  // takes an entry, never in a full queue; entries are drained only into an open patch
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_hold
    logic next_patch;

    assign next_patch = !live_q[t] || final_done_q[t] ||
        (commit_valid_q[t] && commit_q[t].final_window);

    assert_hold_when :
    assert property (@(posedge clk_i) disable iff (checks_off)
      hold_take[t] || end_queue[t] |-> next_patch || hold_busy[t]);

    assert_hold_direct :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_take[t] || end_hit[t] |-> !next_patch && !hold_busy[t]);

    assert_hold_flags :
    assert property (@(posedge clk_i) disable iff (checks_off)
      (hold_empty[t] == (hold_count[t] == '0)) &&
          (hold_full[t] == (hold_count[t] == $bits(
        hold_count[t]
    )'(FRAME_HOLD_DEPTH))));

    assert_hold_entry :
    assert property (@(posedge clk_i) disable iff (checks_off)
      hold_push[t] |-> hold_push_word[t].record.final_window ||
          hold_push_word[t].record.segment_valid);

    // The ring bounds the backlog, so a queue never fills
    assert_hold_room :
    assert property (@(posedge clk_i) disable iff (checks_off) hold_push[t] |-> !hold_full[t]);

    // A pushed round and the head's lie less than half the short round range apart, so the
    // queue extends the head's round without error
    assert_hold_span :
    assert property (@(posedge clk_i) disable iff (checks_off)
      hold_push[t] && !hold_empty[t] |-> round_after(
        hold_push_word[t].record.first_round, hold_head[t].record.first_round
    ) && ((hold_push_word[t].record.first_round - hold_head[t].record.first_round) <
          round_t'(2 ** (FRAME_PARK_ROUND_W - 1))));

    assert_drain_open_patch :
    assert property (@(posedge clk_i) disable iff (checks_off)
      drain_pop[t] || drain_open[t] |-> live_q[t] && !final_done_q[t] && !commit_valid_q[t]);

    assert_drain_order :
    assert property (@(posedge clk_i) disable iff (checks_off)
      drain_open[t] |-> hold_empty[t] && open_q[t].valid);

    assert_open_empty :
    assert property (@(posedge clk_i) disable iff (checks_off)
      !open_q[t].valid |-> (open_q[t] == '0));

    // Only a held record carries aborted windows
    assert_direct_trusted :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_take[t] |=> !commit_untrusted_q[t]);
  end

  // Compare every record that a hold queue gives back with the records and window ends that went
  // in: the parities of the items up to the one that ends at the record's last round, none of
  // them lost, none given twice, a merge start or a final window only at the end of the record
  localparam int unsigned ShadowDepth = 128;

  typedef struct packed {
    round_t last_round;
    logic final_window;
    logic segment_valid;
    logic untrusted;
    logic [NUM_GRAPHS-1:0] cut;
    logic [NUM_GRAPHS-1:0] cut_high;
    logic [NUM_GRAPHS-1:0] offset;
  } shadow_item_t;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_shadow
    shadow_item_t items_q[ShadowDepth];
    int unsigned head_q;
    int unsigned count_q;
    logic check_q;
    logic found_q;
    logic early_q;
    shadow_item_t expect_q;
    logic item_valid;
    shadow_item_t item;

    assign item_valid = hold_take[t] || end_queue[t];

    always_comb begin
      item = '0;
      if (hold_take[t]) begin
        item.last_round = dec_frame_commit_i[t].first_round +
            round_t'(dec_frame_commit_i[t].commit_layers) - round_t'(1);
        item.final_window = dec_frame_commit_i[t].final_window;
        item.segment_valid = dec_frame_commit_i[t].segment_valid;
        item.cut = dec_frame_commit_i[t].cut_parity ^ dec_frame_commit_i[t].cut_parity_late;
        item.cut_high = dec_frame_commit_i[t].cut_high ^ dec_frame_commit_i[t].cut_high_late;
        item.offset = dec_frame_commit_i[t].offset_parity;
      end else begin
        item.last_round = end_q.last_round;
        item.final_window = end_q.final_window;
        item.untrusted = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q   <= 0;
        count_q  <= 0;
        check_q  <= 1'b0;
        found_q  <= 1'b0;
        early_q  <= 1'b0;
        expect_q <= '0;
      end else begin
        automatic int unsigned head = head_q;
        automatic int unsigned count = count_q;

        check_q <= drain_pop[t] || drain_open[t];
        if (drain_pop[t] || drain_open[t]) begin
          automatic
          round_t
          target = commit_in[t].first_round + round_t'(commit_in[t].commit_layers) - round_t'(1);
          automatic shadow_item_t sum = '0;
          automatic logic found = 1'b0;
          automatic logic early = 1'b0;
          automatic int unsigned taken = 0;

          for (int unsigned i = 0; i < ShadowDepth; i++) begin
            if (!found && (i < count)) begin
              automatic shadow_item_t entry = items_q[(head+i)%ShadowDepth];
              early = early || sum.final_window || sum.segment_valid;
              sum.last_round = entry.last_round;
              sum.final_window = entry.final_window;
              sum.segment_valid = entry.segment_valid;
              sum.untrusted = sum.untrusted || entry.untrusted;
              sum.cut = sum.cut ^ entry.cut;
              sum.cut_high = sum.cut_high ^ entry.cut_high;
              sum.offset = sum.offset ^ entry.offset;
              taken = i + 1;
              found = (entry.last_round == target);
            end
          end
          found_q  <= found;
          early_q  <= early;
          expect_q <= sum;
          head  = (head + taken) % ShadowDepth;
          count = count - taken;
        end

        if (item_valid) begin
          items_q[(head+count)%ShadowDepth] <= item;
          count = count + 1;
        end
        head_q  <= head;
        count_q <= count;
      end
    end

    assert_shadow_room :
    assert property (@(posedge clk_i) disable iff (checks_off) count_q < ShadowDepth);

    assert_held_found :
    assert property (@(posedge clk_i) disable iff (checks_off) check_q |-> found_q && !early_q);

    assert_held_parities :
    assert property (@(posedge clk_i) disable iff (checks_off)
      check_q |-> (commit_last_q[t] == expect_q.last_round) &&
          (commit_q[t].final_window == expect_q.final_window) &&
          (commit_q[t].segment_valid == expect_q.segment_valid) &&
          (commit_untrusted_q[t] == expect_q.untrusted) &&
          ((commit_q[t].cut_parity ^ commit_q[t].cut_parity_late) == expect_q.cut) &&
          ((commit_q[t].cut_high ^ commit_q[t].cut_high_late) == expect_q.cut_high) &&
          (commit_q[t].offset_parity == expect_q.offset));

    // The hold is empty exactly when no item waits
    assert_held_none_left :
    assert property (@(posedge clk_i) disable iff (checks_off) !hold_busy[t] |-> (count_q == 0));
  end

  cover_hold_entry :
  cover property (@(posedge clk_i) disable iff (checks_off) hold_push != '0);

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_hold_cover
    cover_hold_segment :
    cover property (@(posedge clk_i) disable iff (checks_off)
      drain_pop[t] && hold_head[t].record.segment_valid);

    cover_hold_final :
    cover property (@(posedge clk_i) disable iff (checks_off)
      drain_pop[t] && hold_head[t].record.final_window && !hold_head[t].untrusted);

    cover_hold_end_final :
    cover property (@(posedge clk_i) disable iff (checks_off)
      drain_pop[t] && hold_head[t].record.final_window && hold_head[t].untrusted);
  end

  // The event port never waits after the sweep
  assert_event_ready :
  assert property (@(posedge clk_i) disable iff (checks_off) init_done_i && $past(
      init_done_i
  ) |-> frame_build_event_ready_o);

  // An owner's erased split round is logged before its next one arrives; its splits lie at
  // least two rounds apart
  assert_split_fault_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    split_fault |-> !split_fault_q[event_tile] || outcome_intake_split_fault_grant_i[event_tile]);

  cover_split_fault :
  cover property (@(posedge clk_i) disable iff (checks_off) split_fault);

  // Tell a repeated ALLOC or READOUT by a round not after the newest one of its tile and kind
  logic [NUM_TILES-1:0][1:0] kind_seen_q;
  round_t [NUM_TILES-1:0][1:0] kind_newest_q;
  logic take_kind;
  logic take_index;
  logic take_again;
  logic expect_repeat_q;
  tile_t take_tile;
  round_t take_round;

  assign take_tile = build_frame_event_i.tile;
  assign take_round = build_frame_event_i.round;
  assign take_kind = build_frame_event_valid_i && frame_build_event_ready_o &&
      ((build_frame_event_i.kind == RAW_ALLOC) || (build_frame_event_i.kind == RAW_READOUT));
  assign take_index = (build_frame_event_i.kind == RAW_READOUT);
  assign take_again = take_kind && kind_seen_q[take_tile][take_index] && !round_after(
      take_round, kind_newest_q[take_tile][take_index]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_seen_q <= '0;
      kind_newest_q <= '0;
      expect_repeat_q <= 1'b0;
    end else begin
      if (take_kind && !take_again) begin
        kind_seen_q[take_tile][take_index]   <= 1'b1;
        kind_newest_q[take_tile][take_index] <= take_round;
      end
      if (build_frame_event_valid_i && frame_build_event_ready_o) begin
        expect_repeat_q <= take_again;
      end
    end
  end

  // A repeated event always finds its earlier one, in one place, and a first one never does
  assert_repeat_found :
  assert property (@(posedge clk_i) disable iff (checks_off)
    event_valid_q && expect_repeat_q |-> event_repeat && (park_push == '0));

  assert_repeat_only :
  assert property (@(posedge clk_i) disable iff (checks_off)
    event_valid_q && !expect_repeat_q |-> !event_repeat);

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_repeat
    assert_repeat_one_place :
    assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
        {park_replace[t], readout_replace[t], alloc_replace[t]}
    ));

    // The earlier event has not been used: a held readout is not formed in the same cycle
    assert_readout_replace_unused :
    assert property (@(posedge clk_i) disable iff (checks_off) readout_replace[t] |-> !form[t]);

    // The fault of an allocation replaced by an erased one waits until it is logged
    assert_refault_kept :
    assert property (@(posedge clk_i) disable iff (checks_off)
      alloc_refault_q[t] && !outcome_intake_alloc_fault_grant_i[t] |=> alloc_refault_q[t]);
  end

  // Nothing is applied twice: every allocation and every held readout of a tile is a later
  // round than the one before
  logic   [NUM_TILES-1:0] alloc_applied_q;
  round_t [NUM_TILES-1:0] alloc_last_q;
  logic   [NUM_TILES-1:0] readout_taken_q;
  logic   [NUM_TILES-1:0] readout_held_q;
  round_t [NUM_TILES-1:0] readout_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_applied_q <= '0;
      alloc_last_q <= '0;
      readout_taken_q <= '0;
      readout_held_q <= '0;
      readout_last_q <= '0;
    end else begin
      readout_held_q <= readout_valid_q;
      for (int t = 0; t < NUM_TILES; t++) begin
        if (alloc_hit[t]) begin
          alloc_applied_q[t] <= 1'b1;
          alloc_last_q[t] <= alloc_info[t].round;
        end
        if (readout_valid_q[t] && !readout_held_q[t]) begin
          readout_taken_q[t] <= 1'b1;
          readout_last_q[t]  <= readout_round_q[t];
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_once
    assert_alloc_once :
    assert property (@(posedge clk_i) disable iff (checks_off)
      alloc_hit[t] && alloc_applied_q[t] |-> round_after(
        alloc_info[t].round, alloc_last_q[t]
    ));

    assert_readout_once :
    assert property (@(posedge clk_i) disable iff (checks_off)
      readout_valid_q[t] && !readout_held_q[t] && readout_taken_q[t] |-> round_after(
        readout_round_q[t], readout_last_q[t]
    ));
  end

  cover_readout_replace :
  cover property (@(posedge clk_i) disable iff (checks_off) readout_replace != '0);

  cover_alloc_replace :
  cover property (@(posedge clk_i) disable iff (checks_off) alloc_replace != '0);

  cover_park_replace :
  cover property (@(posedge clk_i) disable iff (checks_off) park_replace != '0);

endmodule

// Binding into every frame unit intake stage
bind psc_frame_intake psc_frame_intake_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_done_i(init_done_i),
    .dec_frame_commit_valid_i(dec_frame_commit_valid_i),
    .frame_dec_commit_ready_o(frame_dec_commit_ready_o),
    .dec_frame_commit_i(dec_frame_commit_i),
    .sched_frame_end_valid_i(sched_frame_end_valid_i),
    .frame_sched_end_ready_o(frame_sched_end_ready_o),
    .sched_frame_end_i(sched_frame_end_i),
    .build_frame_event_valid_i(build_frame_event_valid_i),
    .frame_build_event_ready_o(frame_build_event_ready_o),
    .build_frame_event_i(build_frame_event_i),
    .live_q(live_q),
    .readout_valid_q(readout_valid_q),
    .form(form),
    .commit_take(commit_take),
    .commit_load(commit_load),
    .commit_in(commit_in),
    .commit_valid_q(commit_valid_q),
    .commit_untrusted_q(commit_untrusted_q),
    .commit_hold(commit_hold),
    .commit_apply(commit_apply),
    .commit_q(commit_q),
    .commit_last_q(commit_last_q),
    .end_valid_q(end_valid_q),
    .end_hold(end_hold),
    .end_q(end_q),
    .end_hit(end_hit),
    .end_queue(end_queue),
    .final_done_q(final_done_q),
    .alloc_hit(alloc_hit),
    .park_head(park_head),
    .park_alloc(park_word.alloc),
    .event_tile(event_q.tile),
    .park_count(park_count),
    .park_empty(park_empty),
    .park_push(park_push),
    .park_pop(park_pop),
    .head_alloc(head_alloc),
    .head_readout(head_readout),
    .alloc_fault_request(alloc_fault_request),
    .readout_round_q(readout_round_q),
    .park_round(park_word.round),
    .split_fault(split_fault),
    .split_fault_q(split_fault_q),
    .outcome_intake_split_fault_grant_i(outcome_intake_split_fault_grant_i),
    .hold_take(hold_take),
    .hold_busy(hold_busy),
    .hold_empty(hold_empty),
    .hold_full(hold_full),
    .hold_count(hold_count),
    .hold_push(hold_push),
    .hold_push_word(hold_push_word),
    .hold_head(hold_head),
    .drain_pop(drain_pop),
    .drain_open(drain_open),
    .open_q(open_q),
    .event_valid_q(event_valid_q),
    .event_repeat(event_repeat),
    .park_hold(park_hold),
    .park_replace(park_replace),
    .readout_replace(readout_replace),
    .alloc_replace(alloc_replace),
    .alloc_refault_q(alloc_refault_q),
    .outcome_intake_alloc_fault_grant_i(outcome_intake_alloc_fault_grant_i),
    .alloc_info(intake_state_alloc_info_o)
);
