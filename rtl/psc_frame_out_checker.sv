// Frame and outcome unit checker

module psc_frame_out_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Slot handshake and checked commands
    input logic                      frame_cmd_slot_free_o,
    input logic [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input logic                      cmd_frame_slot_take_i,
    input logic [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input logic                      cmd_frame_valid_i,
    input logic [RESULT_INDEX_W-1:0] cmd_frame_slot_i,

    // Input streams
    input logic         [NUM_TILES-1:0] dec_frame_commit_valid_i,
    input logic         [NUM_TILES-1:0] frame_dec_commit_ready_o,
    input commit_rec_t  [NUM_TILES-1:0] dec_frame_commit_i,
    input logic                         sched_frame_end_valid_i,
    input logic                         frame_sched_end_ready_o,
    input window_end_t                  sched_frame_end_i,
    input logic                         build_frame_event_valid_i,
    input logic                         frame_build_event_ready_o,
    input raw_event_t                   build_frame_event_i,
    input logic                         sched_frame_seam_valid_i,
    input logic                         frame_sched_seam_ready_o,
    input seam_result_t                 sched_frame_seam_i,

    // Output streams
    input logic                         res_tvalid_o,
    input logic                         res_tready_i,
    input logic          [RESULT_W-1:0] res_tdata_o,
    input logic                         frame_health_fault_valid_o,
    input logic                         health_frame_fault_ready_i,
    input fault_record_t                frame_health_fault_o,

    // Tile state and readout outcomes
    input logic        [NUM_TILES-1:0] live_q,
    input logic        [NUM_TILES-1:0] readout_valid_q,
    input logic        [NUM_TILES-1:0] form,
    input logic        [NUM_TILES-1:0] commit_valid_q,
    input logic        [NUM_TILES-1:0] commit_hold,
    input logic        [NUM_TILES-1:0] commit_apply,
    input commit_rec_t [NUM_TILES-1:0] commit_q,
    input logic                        end_valid_q,
    input logic                        end_hold,
    input window_end_t                 end_q,
    input logic        [NUM_TILES-1:0] end_hit,
    input logic        [NUM_TILES-1:0] end_park,
    input logic        [NUM_TILES-1:0] end_pending_q,
    input logic        [NUM_TILES-1:0] head_valid,
    input logic        [NUM_TILES-1:0] final_done_q,
    input logic        [NUM_TILES-1:0] alloc_hit,
    input logic        [NUM_TILES-1:0] alloc_park,
    input logic        [NUM_TILES-1:0] alloc_pending_q,
    input round_t      [NUM_TILES-1:0] alloc_round_q,
    input logic        [NUM_TILES-1:0] readout_park,
    input logic        [NUM_TILES-1:0] readout_pending_q,
    input round_t      [NUM_TILES-1:0] readout_pending_round_q,
    input round_t      [NUM_TILES-1:0] readout_round_q,
    input logic                        event_stall,

    // Result queue
    input logic  [  RESULT_SLOTS-1:0]                   used_q,
    input logic  [  RESULT_SLOTS-1:0]                   pending_q,
    input logic  [  RESULT_SLOTS-1:0]                   outcome_q,
    input logic  [  RESULT_SLOTS-1:0][   NUM_TILES-1:0] slot_tiles_q,
    input logic  [     NUM_TILES-1:0]                   outcome_tiles_q,
    input logic  [  RESULT_SLOTS-1:0]                   measure_q,
    input logic  [  RESULT_SLOTS-1:0]                   formed_q,
    input tile_t [  RESULT_SLOTS-1:0]                   low_tile_q,
    input logic  [  RESULT_SLOTS-1:0][RESULT_SLOTS-1:0] wait_q,
    input logic  [  RESULT_SLOTS-1:0]                   unformed_head,
    input logic  [  RESULT_SLOTS-1:0]                   pick_mask,
    input logic                                         pick,
    input logic                                         check_push,
    input logic                                         pick_q,
    input logic  [  RESULT_SLOTS-1:0]                   pick_mask_q,
    input logic                                         order_push,
    input logic                                         order_push_two,
    input logic                                         order_pop,
    input logic  [  RESULT_INDEX_W:0]                   order_count,
    input logic  [  RESULT_SLOTS-1:0]                   release_q,
    input logic  [  RESULT_SLOTS-1:0]                   drain_q,
    input logic  [  RESULT_SLOTS-1:0]                   hold,
    input logic                                         next_valid_q,
    input logic  [RESULT_INDEX_W-1:0]                   next_slot_q,
    input logic                                         out_valid_q,
    input logic  [RESULT_INDEX_W-1:0]                   out_slot_q
);

  localparam int unsigned Slots = RESULT_SLOTS;
  localparam int unsigned CountW = RESULT_INDEX_W + 2;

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

  assume_seam_hold :
  assume property (@(posedge clk_i) disable iff (checks_off)
    sched_frame_seam_valid_i && !frame_sched_seam_ready_o |=> sched_frame_seam_valid_i && $stable(
      sched_frame_seam_i
  ));

  assume_event_hold :
  assume property (@(posedge clk_i) disable iff (checks_off)
    build_frame_event_valid_i && !frame_build_event_ready_o |=> build_frame_event_valid_i &&
        $stable(
      build_frame_event_i
  ));

  // Result and fault streams hold their word until it is taken
  assert_result_hold :
  assert property (@(posedge clk_i) disable iff (checks_off)
    res_tvalid_o && !res_tready_i |=> res_tvalid_o && $stable(
      res_tdata_o
  ));

  assert_fault_hold :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_health_fault_valid_o && !health_frame_fault_ready_i |=> frame_health_fault_valid_o &&
        $stable(
      frame_health_fault_o
  ));

  assert_result_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(
      res_tvalid_o
  ) && (!res_tvalid_o || !$isunknown(
      res_tdata_o
  )));

  // Nothing offered or taken before the sweep ends
  assert_idle_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !init_done_i |-> !res_tvalid_o && !frame_cmd_slot_free_o && (frame_dec_commit_ready_o == '0) &&
        !frame_sched_end_ready_o && !frame_build_event_ready_o);

  // Slot handshake of the command controller
  assert_offer_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
    frame_cmd_slot_free_o |-> !used_q[frame_cmd_slot_o]);

  assert_take_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
    cmd_frame_slot_take_i |-> !used_q[cmd_frame_slot_take_index_i]);

  assert_check_taken :
  assert property (@(posedge clk_i) disable iff (checks_off)
    cmd_frame_valid_i |-> used_q[cmd_frame_slot_i] && !pending_q[cmd_frame_slot_i]);

  // Every used slot is in flight, pending, in the ready order or in the output stage
  logic [ Slots-1:0] taken_q;
  logic [CountW-1:0] used_count;
  logic [CountW-1:0] held_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (cmd_frame_slot_take_i && (cmd_frame_slot_take_index_i == RESULT_INDEX_W'(s))) begin
          taken_q[s] <= 1'b1;
        end else if (cmd_frame_valid_i && (cmd_frame_slot_i == RESULT_INDEX_W'(s))) begin
          taken_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    used_count = '0;
    held_count = CountW'(order_count) + CountW'(next_valid_q) + CountW'(out_valid_q);
    for (int s = 0; s < Slots; s++) begin
      used_count = used_count + CountW'(used_q[s]);
      held_count = held_count + CountW'(taken_q[s]) + CountW'(pending_q[s]) + CountW'(release_q[s]) +
          CountW'(drain_q[s]);
    end
  end

  assert_slot_count :
  assert property (@(posedge clk_i) disable iff (checks_off) used_count == held_count);

  assert_pending_used :
  assert property (@(posedge clk_i) disable iff (checks_off) (pending_q & ~used_q) == '0);

  assert_out_used :
  assert property (@(posedge clk_i) disable iff (checks_off) out_valid_q |-> used_q[out_slot_q]);

  assert_next_used :
  assert property (@(posedge clk_i) disable iff (checks_off) next_valid_q |-> used_q[next_slot_q]);

  assert_release_used :
  assert property (@(posedge clk_i) disable iff (checks_off) (release_q & ~used_q) == '0);

  // A draining merge slot is used, transferred and still held by its record
  assert_drain_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
    ((drain_q & ~used_q) == '0) && ((drain_q & pending_q) == '0));

  assert_hold_used :
  assert property (@(posedge clk_i) disable iff (checks_off) (hold & ~used_q) == '0);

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

    // Every taken commit record reaches the frame exactly once
    logic record_taken_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_taken_q <= 1'b0;
      end else if (dec_frame_commit_valid_i[t] && frame_dec_commit_ready_o[t]) begin
        record_taken_q <= 1'b1;
      end else if (commit_apply[t]) begin
        record_taken_q <= 1'b0;
      end
    end

    assert_commit_applied_taken :
    assert property (@(posedge clk_i) disable iff (checks_off) commit_apply[t] |-> record_taken_q);

    assert_commit_not_lost :
    assert property (@(posedge clk_i) disable iff (checks_off)
      dec_frame_commit_valid_i[t] && frame_dec_commit_ready_o[t]
        |-> !record_taken_q || commit_apply[t]);
  end

  assert_end_held :
  assert property (@(posedge clk_i) disable iff (checks_off) end_hold |=> end_valid_q && $stable(
      end_q
  ));

  assert_end_behind_commit :
  assert property (@(posedge clk_i) disable iff (checks_off)
    end_hold |-> end_valid_q && commit_hold[end_q.tile]);

  // Ready order
  assert_order_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    order_push |-> ((CountW'(order_count) + CountW'(order_push) + CountW'(order_push_two)) <=
        (CountW'(Slots) + CountW'(order_pop))));

  assert_order_pop :
  assert property (@(posedge clk_i) disable iff (checks_off) order_pop |-> (order_count != '0));

  assert_push_two :
  assert property (@(posedge clk_i) disable iff (checks_off) order_push_two |-> check_push && pick_q);

  assert_pick_one :
  assert property (@(posedge clk_i) disable iff (checks_off) pick |-> $onehot(pick_mask));

  assert_pick_ready :
  assert property (@(posedge clk_i) disable iff (checks_off)
    pick |-> ((pick_mask & pending_q & formed_q & ~pick_mask_q) == pick_mask));

  // A picked slot leaves the slot state in the next cycle
  assert_picked_leaves :
  assert property (@(posedge clk_i) disable iff (checks_off) pick_q |=> (($past(
      pick_mask_q
  ) & pending_q) == '0));

  // A slot waits only for pending outcomes
  for (genvar s = 0; s < Slots; s++) begin : g_wait
    assert_wait_pending :
    assert property (@(posedge clk_i) disable iff (checks_off)
      (wait_q[s] & ~(pending_q & outcome_q)) == '0);
  end

  // One oldest unformed MEASURE per tile, and a readout only into it
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    logic [Slots-1:0] tile_head;

    for (genvar s = 0; s < Slots; s++) begin : g_slot
      assign tile_head[s] = unformed_head[s] && (low_tile_q[s] == tile_t'(t));
    end

    assert_one_head :
    assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(tile_head));

    assert_form_head :
    assert property (@(posedge clk_i) disable iff (checks_off) form[t] |-> head_valid[t]);

    // The next window of a tile belongs to its next patch, which starts after the readout
    assert_form_alone :
    assert property (@(posedge clk_i) disable iff (checks_off)
      form[t] |-> !commit_valid_q[t] && !end_hit[t]);

    assert_form_live :
    assert property (@(posedge clk_i) disable iff (checks_off)
      form[t] |-> live_q[t] && readout_valid_q[t]);
  end

  // Pending events: at most one ALLOC and one READOUT per tile, never overwritten, and each
  // for the patch after the held readout
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_pending
    assert_alloc_idle :
    assert property (@(posedge clk_i) disable iff (checks_off) alloc_hit[t] |-> !live_q[t]);

    assert_alloc_park_room :
    assert property (@(posedge clk_i) disable iff (checks_off)
      alloc_park[t] |-> !alloc_pending_q[t] && live_q[t]);

    assert_alloc_resume :
    assert property (@(posedge clk_i) disable iff (checks_off)
      alloc_pending_q[t] && !live_q[t] |=> !alloc_pending_q[t] && live_q[t]);

    assert_alloc_after_readout :
    assert property (@(posedge clk_i) disable iff (checks_off)
      alloc_pending_q[t] && readout_valid_q[t] |-> round_after(
        alloc_round_q[t], readout_round_q[t]
    ));

    assert_readout_park_room :
    assert property (@(posedge clk_i) disable iff (checks_off)
      readout_park[t] |-> !readout_pending_q[t] && readout_valid_q[t]);

    assert_readout_resume :
    assert property (@(posedge clk_i) disable iff (checks_off)
      readout_pending_q[t] && !readout_valid_q[t] |=> readout_valid_q[t] && !readout_pending_q[t]);

    assert_readout_pending_after :
    assert property (@(posedge clk_i) disable iff (checks_off)
      readout_pending_q[t] && readout_valid_q[t] |-> round_after(
        readout_pending_round_q[t], readout_round_q[t]
    ));

    // Nothing of the next patch lands between a final window and its readout outcome
    assert_commit_after_outcome :
    assert property (@(posedge clk_i) disable iff (checks_off)
      commit_valid_q[t] |-> !final_done_q[t]);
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

    // A parked end leaves only by being applied
    assert_end_park_kept :
    assert property (@(posedge clk_i) disable iff (checks_off)
      end_pending_q[t] && !end_hit[t] |=> end_pending_q[t]);
  end

  cover_end_park :
  cover property (@(posedge clk_i) disable iff (checks_off) end_park != '0);

  // The registered tiles of outstanding outcomes match the slot state
  logic [NUM_TILES-1:0] outcome_tiles;

  always_comb begin
    outcome_tiles = '0;
    for (int s = 0; s < Slots; s++) begin
      if (pending_q[s] && !pick_mask_q[s] && outcome_q[s]) begin
        outcome_tiles = outcome_tiles | slot_tiles_q[s];
      end
    end
  end

  assert_outcome_tiles :
  assert property (@(posedge clk_i) disable iff (checks_off) outcome_tiles_q == outcome_tiles);

  // Cover the stall of a tile that runs more than one patch ahead
  cover_event_stall :
  cover property (@(posedge clk_i) disable iff (checks_off) event_stall);

  assert_measure_flags :
  assert property (@(posedge clk_i) disable iff (checks_off) (measure_q & ~outcome_q & pending_q) ==
      '0);

endmodule

// Binding into every frame and outcome unit
bind psc_frame_out psc_frame_out_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_done_i(init_done_i),
    .frame_cmd_slot_free_o(frame_cmd_slot_free_o),
    .frame_cmd_slot_o(frame_cmd_slot_o),
    .cmd_frame_slot_take_i(cmd_frame_slot_take_i),
    .cmd_frame_slot_take_index_i(cmd_frame_slot_take_index_i),
    .cmd_frame_valid_i(cmd_frame_valid_i),
    .cmd_frame_slot_i(cmd_frame_slot_i),
    .dec_frame_commit_valid_i(dec_frame_commit_valid_i),
    .frame_dec_commit_ready_o(frame_dec_commit_ready_o),
    .dec_frame_commit_i(dec_frame_commit_i),
    .sched_frame_end_valid_i(sched_frame_end_valid_i),
    .frame_sched_end_ready_o(frame_sched_end_ready_o),
    .sched_frame_end_i(sched_frame_end_i),
    .build_frame_event_valid_i(build_frame_event_valid_i),
    .frame_build_event_ready_o(frame_build_event_ready_o),
    .build_frame_event_i(build_frame_event_i),
    .sched_frame_seam_valid_i(sched_frame_seam_valid_i),
    .frame_sched_seam_ready_o(frame_sched_seam_ready_o),
    .sched_frame_seam_i(sched_frame_seam_i),
    .res_tvalid_o(res_tvalid_o),
    .res_tready_i(res_tready_i),
    .res_tdata_o(res_tdata_o),
    .frame_health_fault_valid_o(frame_health_fault_valid_o),
    .health_frame_fault_ready_i(health_frame_fault_ready_i),
    .frame_health_fault_o(frame_health_fault_o),
    .live_q(live_q),
    .readout_valid_q(readout_valid_q),
    .form(form),
    .commit_valid_q(commit_valid_q),
    .commit_hold(commit_hold),
    .commit_apply(commit_apply),
    .commit_q(commit_q),
    .end_valid_q(end_valid_q),
    .end_hold(end_hold),
    .end_q(end_q),
    .end_hit(end_hit),
    .end_park(end_park),
    .end_pending_q(end_pending_q),
    .head_valid(head_valid),
    .final_done_q(final_done_q),
    .alloc_hit(alloc_hit),
    .alloc_park(alloc_park),
    .alloc_pending_q(alloc_pending_q),
    .alloc_round_q(alloc_round_q),
    .readout_park(readout_park),
    .readout_pending_q(readout_pending_q),
    .readout_pending_round_q(readout_pending_round_q),
    .readout_round_q(readout_round_q),
    .event_stall(event_stall),
    .used_q(u_queue.used_q),
    .pending_q(u_queue.pending_q),
    .outcome_q(u_queue.outcome_q),
    .slot_tiles_q(u_queue.tiles_q),
    .outcome_tiles_q(u_queue.outcome_tiles_q),
    .measure_q(u_queue.measure_q),
    .formed_q(u_queue.formed_q),
    .low_tile_q(u_queue.low_tile_q),
    .wait_q(u_queue.wait_q),
    .unformed_head(u_queue.unformed_head),
    .pick_mask(u_queue.pick_mask),
    .pick(u_queue.pick),
    .check_push(u_queue.check_push),
    .pick_q(u_queue.pick_q),
    .pick_mask_q(u_queue.pick_mask_q),
    .order_push(u_queue.order_push),
    .order_push_two(u_queue.order_push_two),
    .order_pop(u_queue.order_pop),
    .order_count(u_queue.order_count),
    .release_q(u_queue.release_q),
    .drain_q(u_queue.drain_q),
    .hold(u_queue.frame_queue_hold_i),
    .next_valid_q(u_queue.next_valid_q),
    .next_slot_q(u_queue.next_slot_q),
    .out_valid_q(u_queue.out_valid_q),
    .out_slot_q(u_queue.out_slot_q)
);
