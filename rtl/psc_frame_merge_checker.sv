// Merge outcome checker

module psc_frame_merge_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Inputs of the merge unit
    input logic                        frame_merge_check_valid_i,
    input logic   [RESULT_INDEX_W-1:0] frame_merge_check_slot_i,
    input logic                        frame_merge_check_merge_i,
    input logic                        frame_merge_check_split_i,
    input logic                        frame_merge_check_close_i,
    input logic                        frame_merge_start_valid_i,
    input logic                        frame_merge_split_valid_i,
    input logic                        event_parity_x,
    input tile_t                       event_tile,
    input round_t                      event_round,
    input logic                        event_erased,
    input logic                        merge_frame_split_quiet_o,
    input logic   [     NUM_TILES-1:0] frame_merge_seg_request_i,
    input logic   [     NUM_TILES-1:0] frame_merge_live_i,
    input round_t [     NUM_TILES-1:0] frame_merge_live_round_i,

    // Record state
    input logic   [RESULT_SLOTS-1:0]      active_q,
    input logic   [RESULT_SLOTS-1:0]      formed_q,
    input logic   [RESULT_SLOTS-1:0]      folded_q,
    input logic   [RESULT_SLOTS-1:0]      closed_q,
    input logic   [RESULT_SLOTS-1:0]      split_seen_q,
    input logic   [RESULT_SLOTS-1:0]      seam_done_q,
    input logic   [RESULT_SLOTS-1:0][1:0] sampled_q,
    input logic   [RESULT_SLOTS-1:0]      split_find,
    input logic   [RESULT_SLOTS-1:0]      close_find,
    input logic   [RESULT_SLOTS-1:0]      start_hit,
    input logic   [RESULT_SLOTS-1:0]      split_hit,
    input logic   [RESULT_SLOTS-1:0]      start_repeat,
    input logic   [RESULT_SLOTS-1:0]      split_repeat,
    input logic   [RESULT_SLOTS-1:0]      split_erased_q,
    input logic                           seam_valid_q,
    input logic   [RESULT_SLOTS-1:0]      seam_hit,
    input logic                           seg_grant_valid,
    input logic   [RESULT_SLOTS-1:0]      seg_match,
    input logic   [   NUM_TILES-1:0]      seg_grant,
    input logic   [RESULT_SLOTS-1:0]      fold_mask,
    input logic   [RESULT_SLOTS-1:0]      aborted_q,
    input logic                           fold_valid,
    input tile_t                          fold_owner,
    input tile_t                          fold_partner,
    input logic                           fold_value,
    input logic   [             1:0]      fold_closure,
    input logic   [RESULT_SLOTS-1:0]      fold_add_owner,
    input logic   [RESULT_SLOTS-1:0]      fold_add_partner,
    input logic   [RESULT_SLOTS-1:0]      form,
    input logic   [RESULT_SLOTS-1:0]      retire,
    input logic                           tail_write,
    input tile_t                          tail_owner,
    input tile_t                          tail_partner,
    input round_t                         tail_split,
    input logic   [   NUM_TILES-1:0]      tail_take,
    input logic   [   NUM_TILES-1:0]      tail_valid_q,
    input round_t [   NUM_TILES-1:0]      tail_split_q,
    input logic   [RESULT_SLOTS-1:0]      end_lost,
    input logic   [RESULT_SLOTS-1:0]      match_mask_q,
    input tile_t                          match_tile_q,
    input tile_t  [RESULT_SLOTS-1:0]      owner_q,
    input logic   [RESULT_SLOTS-1:0][1:0] side_ahead,
    input logic   [RESULT_SLOTS-1:0][1:0] lost_wait_q,
    input logic                           end_tail_lost
);

  // Assertions start two edges after reset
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

  // A MERGE opens a record in a slot that no record holds
  assert_merge_slot_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_merge_check_valid_i && frame_merge_check_merge_i |->
        !active_q[frame_merge_check_slot_i]);

  // An accepted SPLIT closes exactly one open merge
  assert_split_finds_merge :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_merge_check_valid_i && frame_merge_check_split_i |-> $onehot(
      split_find
  ));

  // A SPLIT is accepted before the builder starts round E, so a merge never folds before it
  for (genvar s = 0; s < RESULT_SLOTS; s++) begin : g_split_early
    assert_split_before_readout :
    assert property (@(posedge clk_i) disable iff (checks_off) split_find[s] |-> !split_seen_q[s]);
  end

  // A MERGE or MEASURE closes at most one merge of each tile that it names
  assert_close_count :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_merge_check_valid_i && frame_merge_check_close_i |->
        ($countones(
      close_find
  ) <= (frame_merge_check_merge_i ? 2 : 1)));

  // Every seam parity of the builder, first or repeated, and every seam result belongs to exactly
  // one record
  assert_start_event_hit :
  assert property (@(posedge clk_i) disable iff (checks_off) frame_merge_start_valid_i |-> $onehot(
      start_hit | start_repeat
  ));

  assert_split_event_hit :
  assert property (@(posedge clk_i) disable iff (checks_off) frame_merge_split_valid_i |-> $onehot(
      split_hit | split_repeat
  ));

  assert_seam_event_parity :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_merge_start_valid_i || frame_merge_split_valid_i |->
        !event_parity_x);

  assert_seam_result_hit :
  assert property (@(posedge clk_i) disable iff (checks_off) seam_valid_q |-> $onehot(seam_hit));

  // A commit record that holds a merge start samples exactly one side of one record
  assert_segment_hit :
  assert property (@(posedge clk_i) disable iff (checks_off) seg_grant_valid |-> $onehot(
      seg_match
  ));

  assert_segment_grant :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (seg_grant & ~frame_merge_seg_request_i) == '0);

  // A byproduct folds once, after the seam readouts and the last seam window, and after its
  // owner's frame was sampled
  for (genvar s = 0; s < RESULT_SLOTS; s++) begin : g_record
    assert_fold_once :
    assert property (@(posedge clk_i) disable iff (checks_off)
      fold_mask[s] |-> active_q[s] && !folded_q[s] && split_seen_q[s] && seam_done_q[s] &&
          sampled_q[s][0]);

    assert_form_once :
    assert property (@(posedge clk_i) disable iff (checks_off)
      form[s] |-> active_q[s] && !formed_q[s] && (&sampled_q[s]));

    assert_retire_done :
    assert property (@(posedge clk_i) disable iff (checks_off)
      retire[s] |-> formed_q[s] && folded_q[s]);
  end

  assert_fold_one :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(fold_mask));

  // A fold names two tiles and takes nothing from an aborted seam window
  assert_fold_tiles :
  assert property (@(posedge clk_i) disable iff (checks_off)
    fold_valid |-> (fold_owner != fold_partner));

  assert_fold_aborted :
  assert property (@(posedge clk_i) disable iff (checks_off)
    fold_valid && ((fold_mask & aborted_q) != '0) |-> !fold_value && (fold_closure == '0));

  // A tail comes from one retiring record of two tiles, and it never replaces the tail of a
  // later merge, so a tile window of an earlier patch always finds its own merge
  assert_retire_one :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(retire));

  assert_tail_write :
  assert property (@(posedge clk_i) disable iff (checks_off)
    tail_write |-> (retire != '0) && ((retire & active_q & formed_q & folded_q) == retire) &&
        (tail_owner != tail_partner));

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tail
    assert_tail_later :
    assert property (@(posedge clk_i) disable iff (checks_off)
      tail_take[t] && tail_valid_q[t] |-> round_after(
        tail_split, tail_split_q[t]
    ));

    // A tail of a tile is kept until that tile starts a patch after the merge
    assert_tail_kept :
    assert property (@(posedge clk_i) disable iff (checks_off)
      tail_valid_q[t] && !tail_take[t] && !(frame_merge_live_i[t] && round_after(
        frame_merge_live_round_i[t], tail_split_q[t]
    )) |=> tail_valid_q[t]);
  end

  // A commit record samples a side only within the merge's own patch, so a side that is ahead
  // is never sampled by one, and a retiring record has no lost mark waiting
  for (genvar s = 0; s < RESULT_SLOTS; s++) begin : g_ahead
    assert_sample_not_ahead :
    assert property (@(posedge clk_i) disable iff (checks_off)
      match_mask_q[s] |-> !side_ahead[s][(owner_q[s] == match_tile_q) ? 0 : 1]);

    assert_retire_marked :
    assert property (@(posedge clk_i) disable iff (checks_off)
      retire[s] |-> (lost_wait_q[s] == '0));
  end

  cover_lost_wait :
  cover property (@(posedge clk_i) disable iff (checks_off) lost_wait_q != '0);

  // Cover a merge outcome, a fold and a record retiring
  cover_form :
  cover property (@(posedge clk_i) disable iff (checks_off) form != '0);

  cover_fold :
  cover property (@(posedge clk_i) disable iff (checks_off) fold_mask != '0);

  cover_fold_closure :
  cover property (@(posedge clk_i) disable iff (checks_off) fold_valid && (fold_closure != '0));

  cover_retire :
  cover property (@(posedge clk_i) disable iff (checks_off) retire != '0);

  // Cover a merge that folds without a SPLIT, and a closing command that waits for the fold
  cover_fold_unclosed :
  cover property (@(posedge clk_i) disable iff (checks_off) (fold_mask & ~closed_q) != '0);

  cover_close_pending :
  cover property (@(posedge clk_i) disable iff (checks_off) (close_find & ~folded_q) != '0);

  // Cover a fold added to a merge that sampled before it, on each side; the slots of other
  // commands compute a sum that no outcome uses
  cover_fold_add_owner :
  cover property (@(posedge clk_i) disable iff (checks_off) (fold_add_owner & active_q) != '0);

  cover_fold_add_partner :
  cover property (@(posedge clk_i) disable iff (checks_off) (fold_add_partner & active_q) != '0);

  // Tell a repeated seam event by a round not after the newest one of its owner and kind
  function automatic logic round_after(input round_t a, input round_t b);
    round_t diff;
    diff = a - b;
    return (diff != '0) && !diff[$bits(round_t)-1];
  endfunction

  logic [NUM_TILES-1:0] start_seen_tile_q;
  logic [NUM_TILES-1:0] split_seen_tile_q;
  round_t [NUM_TILES-1:0] start_newest_q;
  round_t [NUM_TILES-1:0] split_newest_q;
  logic start_again;
  logic split_again;

  assign start_again = frame_merge_start_valid_i && start_seen_tile_q[event_tile] && !round_after(
      event_round, start_newest_q[event_tile]
  );
  assign split_again = frame_merge_split_valid_i && split_seen_tile_q[event_tile] && !round_after(
      event_round, split_newest_q[event_tile]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_tile_q <= '0;
      split_seen_tile_q <= '0;
      start_newest_q <= '0;
      split_newest_q <= '0;
    end else begin
      if (frame_merge_start_valid_i && !start_again) begin
        start_seen_tile_q[event_tile] <= 1'b1;
        start_newest_q[event_tile] <= event_round;
      end
      if (frame_merge_split_valid_i && !split_again) begin
        split_seen_tile_q[event_tile] <= 1'b1;
        split_newest_q[event_tile] <= event_round;
      end
    end
  end

  // A rebuild sends a seam event again only for a newly erased round
  assume_repeat_erased :
  assume property (@(posedge clk_i) disable iff (checks_off)
    start_again || split_again |-> event_erased);

  // A repeated event always finds the record of its earlier one, and a first one never does
  assert_start_repeat_found :
  assert property (@(posedge clk_i) disable iff (checks_off) start_again |-> $onehot(
      start_repeat
  ) && (start_hit == '0));

  assert_start_repeat_only :
  assert property (@(posedge clk_i) disable iff (checks_off) !start_again |-> start_repeat == '0);

  assert_split_repeat_found :
  assert property (@(posedge clk_i) disable iff (checks_off) split_again |-> $onehot(
      split_repeat
  ) && (split_hit == '0));

  assert_split_repeat_only :
  assert property (@(posedge clk_i) disable iff (checks_off) !split_again |-> split_repeat == '0);

  // The earlier event has not been used: the outcome is not formed and the byproduct not folded
  assert_start_repeat_unused :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (start_repeat & (formed_q | form)) == '0);

  assert_split_repeat_unused :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (split_repeat & (folded_q | fold_mask)) == '0);

  // The fault of an erased split round is logged once
  assert_split_quiet :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_merge_split_valid_i |->
        (merge_frame_split_quiet_o == ((split_repeat & split_erased_q) != '0)));

  cover_split_repeat :
  cover property (@(posedge clk_i) disable iff (checks_off) split_repeat != '0);

  cover_start_repeat :
  cover property (@(posedge clk_i) disable iff (checks_off) start_repeat != '0);

  // Cover a lost tile window found in a record and after its record retired
  cover_end_lost :
  cover property (@(posedge clk_i) disable iff (checks_off) end_lost != '0);

  cover_end_tail_lost :
  cover property (@(posedge clk_i) disable iff (checks_off) end_tail_lost && (end_lost == '0));

endmodule

// Binding into every merge unit
bind psc_frame_merge psc_frame_merge_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .frame_merge_check_valid_i(frame_merge_check_valid_i),
    .frame_merge_check_slot_i(frame_merge_check_slot_i),
    .frame_merge_check_merge_i(frame_merge_check_merge_i),
    .frame_merge_check_split_i(frame_merge_check_split_i),
    .frame_merge_check_close_i(frame_merge_check_close_i),
    .frame_merge_start_valid_i(frame_merge_start_valid_i),
    .frame_merge_split_valid_i(frame_merge_split_valid_i),
    .event_parity_x(frame_merge_event_i.parity[GRAPH_X]),
    .event_tile(frame_merge_event_i.tile),
    .event_round(frame_merge_event_i.round),
    .event_erased(frame_merge_event_i.erased),
    .merge_frame_split_quiet_o(merge_frame_split_quiet_o),
    .frame_merge_seg_request_i(frame_merge_seg_request_i),
    .frame_merge_live_i(frame_merge_live_i),
    .frame_merge_live_round_i(frame_merge_live_round_i),
    .active_q(active_q),
    .formed_q(formed_q),
    .folded_q(folded_q),
    .closed_q(closed_q),
    .split_seen_q(split_seen_q),
    .seam_done_q(seam_done_q),
    .sampled_q(sampled_q),
    .split_find(split_find),
    .close_find(close_find),
    .start_hit(start_hit),
    .split_hit(split_hit),
    .start_repeat(start_repeat),
    .split_repeat(split_repeat),
    .split_erased_q(split_erased_q),
    .seam_valid_q(seam_valid_q),
    .seam_hit(seam_hit),
    .seg_grant_valid(seg_grant_valid),
    .seg_match(seg_match),
    .seg_grant(seg_grant),
    .fold_mask(fold_mask),
    .aborted_q(aborted_q),
    .fold_valid(fold_valid),
    .fold_owner(fold_owner),
    .fold_partner(fold_partner),
    .fold_value(fold_value),
    .fold_closure(fold_closure),
    .fold_add_owner(fold_add_owner),
    .fold_add_partner(fold_add_partner),
    .form(form),
    .retire(retire),
    .tail_write(tail_write),
    .tail_owner(tail_owner),
    .tail_partner(tail_partner),
    .tail_split(tail_split),
    .tail_take(tail_take),
    .tail_valid_q(tail_valid_q),
    .tail_split_q(tail_split_q),
    .end_lost(end_lost),
    .match_mask_q(match_mask_q),
    .match_tile_q(match_tile_q),
    .owner_q(owner_q),
    .side_ahead(side_ahead),
    .lost_wait_q(lost_wait_q),
    .end_tail_lost(end_tail_lost)
);
