// Frame unit outcome checker

module psc_frame_outcome_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot handshake and checked commands
    input logic                      frame_cmd_slot_free_o,
    input logic [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input logic                      cmd_frame_slot_take_i,
    input logic [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input logic                      cmd_frame_valid_i,
    input logic [RESULT_INDEX_W-1:0] cmd_frame_slot_i,
    input logic                      run,

    // Output streams
    input logic                         res_tvalid_o,
    input logic                         res_tready_i,
    input logic          [RESULT_W-1:0] res_tdata_o,
    input logic                         frame_health_fault_valid_o,
    input logic                         health_frame_fault_ready_i,
    input fault_record_t                frame_health_fault_o,

    // Readout outcomes
    input logic [NUM_TILES-1:0] form,
    input logic [NUM_TILES-1:0] head_valid,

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

  // Nothing offered before the sweep ends
  assert_idle_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !run |-> !res_tvalid_o && !frame_cmd_slot_free_o);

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
  end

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

  assert_measure_flags :
  assert property (@(posedge clk_i) disable iff (checks_off) (measure_q & ~outcome_q & pending_q) ==
      '0);

endmodule

// Binding into every frame unit outcome stage
bind psc_frame_outcome psc_frame_outcome_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .frame_cmd_slot_free_o(frame_cmd_slot_free_o),
    .frame_cmd_slot_o(frame_cmd_slot_o),
    .cmd_frame_slot_take_i(cmd_frame_slot_take_i),
    .cmd_frame_slot_take_index_i(cmd_frame_slot_take_index_i),
    .cmd_frame_valid_i(cmd_frame_valid_i),
    .cmd_frame_slot_i(cmd_frame_slot_i),
    .run(intake_outcome_run_i),
    .res_tvalid_o(res_tvalid_o),
    .res_tready_i(res_tready_i),
    .res_tdata_o(res_tdata_o),
    .frame_health_fault_valid_o(frame_health_fault_valid_o),
    .health_frame_fault_ready_i(health_frame_fault_ready_i),
    .frame_health_fault_o(frame_health_fault_o),
    .form(form),
    .head_valid(head_valid),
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
