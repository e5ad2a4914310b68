// Command and layout controller checker

module psc_cmd_ctrl_checker
  import psc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Command stream and result slots
    input logic             cmd_tvalid_i,
    input logic             cmd_tready_o,
    input logic [CMD_W-1:0] cmd_tdata_i,
    input logic             frame_cmd_slot_free_i,
    input logic             cmd_frame_slot_take_o,
    input logic             cmd_frame_valid_o,

    // Decision and queue pushes
    input logic                                 check_valid,
    input logic                                 check_accept,
    input logic                                 check_timed,
    input logic                                 commit,
    input logic                                 push_valid,
    input logic                                 push_two_tile,
    input tile_t                                push_tile_a,
    input tile_t                                push_tile_b,
    input round_t                               push_round,
    input logic    [NUM_TILES-1:0]              push,
    input logic    [NUM_TILES-1:0]              pop,
    input logic    [NUM_TILES-1:0][COUNT_W-1:0] count,
    input round_t  [NUM_TILES-1:0]              head_round,
    input opcode_e [NUM_TILES-1:0]              head_op,

    // Projected state
    input logic      [NUM_TILES-1:0] live_q,
    input distance_t [NUM_TILES-1:0] distance_q,
    input logic      [NUM_TILES-1:0] open_q,
    input tile_t     [NUM_TILES-1:0] partner_q,
    input round_t    [NUM_TILES-1:0] end_q,
    input logic      [NUM_TILES-1:0] closed_q,
    input tile_t     [NUM_TILES-1:0] closed_partner_q,
    input round_t    [NUM_TILES-1:0] closed_end_q,
    input round_t    [NUM_TILES-1:0] last_q,
    input logic      [NUM_TILES-1:0] close_tiles,
    input logic      [NUM_TILES-1:0] stale_open_tiles,
    input logic                      stale_closed,

    // Promote handshake and records
    input logic        [NUM_TILES-1:0] build_cmd_promote_i,
    input round_t      [NUM_TILES-1:0] build_cmd_promote_round_i,
    input logic        [NUM_TILES-1:0] cmd_build_promote_done_o,
    input logic        [NUM_TILES-1:0] cmd_build_promoted_o,
    input layout_rec_t [NUM_TILES-1:0] cmd_build_shadow_o,
    input layout_rec_t [NUM_TILES-1:0] cmd_build_active_o,

    // Live ranges for the link receiver
    input logic [NUM_TILES-1:0] layout_link_measure_valid_o,
    input round_t [NUM_TILES-1:0] layout_link_measure_round_o,
    input link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_link_later_o
);

  localparam int unsigned RoundMsb = ROUND_W - 1;

  // Assertions start four edges after reset, so that every $past reaches a reset value
  logic [3:0] warmup_q;
  logic checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q <= '0;
    end else begin
      warmup_q <= {warmup_q[2:0], 1'b1};
    end
  end

  assign checks_off = !warmup_q[3] || !rst_ni;

  function automatic logic round_after(input round_t r, input round_t x);
    round_t diff;
    diff = r - x;
    return (diff != '0) && !diff[RoundMsb];
  endfunction

  // Command stream rules of the sender, checked so that a bench fault shows at once
  assume_cmd_hold :
  assume property (@(posedge clk_i) disable iff (checks_off)
    cmd_tvalid_i && !cmd_tready_o |=> cmd_tvalid_i && $stable(
      cmd_tdata_i
  ));

  // No transfer before the sweep and no slot taken that is not free
  assert_ready_after_init :
  assert property (@(posedge clk_i) disable iff (checks_off) cmd_tready_o |-> $past(
      init_done_i, 2
  ) && $past(
      frame_cmd_slot_free_i
  ));

  assert_ready_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(cmd_tready_o));

  // One take pulse and one checked command for each transfer
  assert_take_follows_transfer :
  assert property (@(posedge clk_i) disable iff (checks_off) cmd_frame_slot_take_o == $past(
      cmd_tvalid_i && cmd_tready_o
  ));

  assert_event_follows_transfer :
  assert property (@(posedge clk_i) disable iff (checks_off) cmd_frame_valid_o == $past(
      cmd_tvalid_i && cmd_tready_o, 4
  ));

  // Every push comes from an accepted timed command, on each tile that it names at once
  assert_commit_is_accept :
  assert property (@(posedge clk_i) disable iff (checks_off)
    commit == (check_valid && check_accept && check_timed));

  assert_push_follows_commit :
  assert property (@(posedge clk_i) disable iff (checks_off) push_valid == $past(commit));

  assert_push_only_on_commit :
  assert property (@(posedge clk_i) disable iff (checks_off) (push != '0) |-> push_valid);

  // Push both tiles of a two-tile command in one cycle, and no other tile
  logic [NUM_TILES-1:0] push_expected;

  always_comb begin
    push_expected = '0;
    push_expected[push_tile_a] = 1'b1;
    if (push_two_tile) begin
      push_expected[push_tile_b] = 1'b1;
    end
  end

  assert_push_both_tiles :
  assert property (@(posedge clk_i) disable iff (checks_off) push_valid |-> push == push_expected);

  // A rejected command changes no projected state, except where the sweep forgets a stale merge
  localparam int unsigned ProjectedW = NUM_TILES * (3 + DIST_W + 2 * TILE_W + 3 * ROUND_W);

  logic [ProjectedW-1:0] projected;
  logic [ProjectedW-1:0] projected_q;

  assign projected = {
    live_q, distance_q, open_q, partner_q, end_q, closed_q, closed_partner_q, closed_end_q, last_q
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      projected_q <= '0;
    end else begin
      projected_q <= projected;
    end
  end

  assert_reject_keeps_state :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !commit && (stale_open_tiles == '0) && !stale_closed |=> (projected == projected_q));

  assert_close_needs_commit :
  assert property (@(posedge clk_i) disable iff (checks_off) (close_tiles != '0) |-> commit);

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    // Both tiles of an open merge name each other and the same E
    assert_open_pairs :
    assert property (@(posedge clk_i) disable iff (checks_off) open_q[t] |-> open_q[partner_q[t]]
      && (partner_q[partner_q[t]] == tile_t'(t)) && (end_q[partner_q[t]] == end_q[t])
      && (partner_q[t] != tile_t'(t)));

    // A closing command closes both tiles of a merge
    assert_close_both :
    assert property (@(posedge clk_i) disable iff (checks_off)
      close_tiles[t] |-> close_tiles[partner_q[t]]);

    // Queue never overflows or underflows
    assert_count_range :
    assert property (@(posedge clk_i) disable iff (checks_off) count[t] <= COUNT_W'(QUEUE_DEPTH));

    assert_no_overflow :
    assert property (@(posedge clk_i) disable iff (checks_off)
      push[t] |-> count[t] < COUNT_W'(QUEUE_DEPTH));

    assert_pop_not_empty :
    assert property (@(posedge clk_i) disable iff (checks_off) pop[t] |-> count[t] != '0);

    // Each push lies after the tail entry, so the rounds of a queue increase
    round_t tail_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q <= '0;
      end else if (push[t]) begin
        tail_q <= push_round;
      end
    end

    assert_rounds_increase :
    assert property (@(posedge clk_i) disable iff (checks_off)
      push[t] && (count[t] > COUNT_W'(pop[t])) |-> round_after(
        push_round, tail_q
    ));

    assert_shadow_is_head :
    assert property (@(posedge clk_i) disable iff (checks_off)
      cmd_build_shadow_o[t].valid == (count[t] != '0));

    // One promote request in flight, answered two cycles later
    assert_one_request :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_cmd_promote_i[t] |=> !build_cmd_promote_i[t]);

    assert_done_latency :
    assert property (@(posedge clk_i) disable iff (checks_off) cmd_build_promote_done_o[t] == $past(
        build_cmd_promote_i[t], 2
    ));

    // The active record changes only on a promote, and then to the shadow copy
    layout_rec_t active_q;
    layout_rec_t shadow_q;

    // Keep last cycle's records, since $stable of a wide bound net was unreliable in Verilator
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= '0;
        shadow_q <= '0;
      end else begin
        active_q <= cmd_build_active_o[t];
        shadow_q <= cmd_build_shadow_o[t];
      end
    end

    assert_active_on_promote :
    assert property (@(posedge clk_i) disable iff (checks_off)
      !pop[t] |=> (cmd_build_active_o[t] == active_q));

    assert_active_is_shadow :
    assert property (@(posedge clk_i) disable iff (checks_off)
      pop[t] |=> (cmd_build_active_o[t] == shadow_q));

    // Layout changes only at a round boundary: the builder sees a new active record only in the
    // cycle that ends its promote, and the command was due at the round that it asked for
    round_t request_round_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_round_q <= '0;
      end else if (build_cmd_promote_i[t]) begin
        request_round_q <= build_cmd_promote_round_i[t];
      end
    end

    assert_active_at_boundary :
    assert property (@(posedge clk_i) disable iff (checks_off)
      !cmd_build_promoted_o[t] |-> (cmd_build_active_o[t] == active_q));

    assert_promote_due :
    assert property (@(posedge clk_i) disable iff (checks_off)
      cmd_build_promoted_o[t] && cmd_build_active_o[t].valid |-> round_reached_by(
        cmd_build_active_o[t].round, request_round_q
    ));

    // The shadow record changes only on a promote or a push into an empty queue
    assert_shadow_on_promote :
    assert property (@(posedge clk_i) disable iff (checks_off)
      !pop[t] && !(push[t] && (count[t] == '0)) |=> (cmd_build_shadow_o[t] == shadow_q));

    // A shadow record names its queued command
    assert_shadow_command :
    assert property (@(posedge clk_i) disable iff (checks_off)
      cmd_build_shadow_o[t].valid |-> (cmd_build_shadow_o[t].round == head_round[t])
        && (cmd_build_shadow_o[t].op == head_op[t]));

    // Later patches follow the first range and each other, so no round is in two of them
    assert_later_after_first :
    assert property (@(posedge clk_i) disable iff (checks_off)
      layout_link_later_o[t][0].valid |-> layout_link_measure_valid_o[t] && round_after(
        layout_link_later_o[t][0].alloc_round, layout_link_measure_round_o[t]
    ));

    for (genvar p = 0; p < LATER_PATCHES; p++) begin : g_later
      assert_later_measure_after_alloc :
      assert property (@(posedge clk_i) disable iff (checks_off)
        layout_link_later_o[t][p].measure_valid |-> layout_link_later_o[t][p].valid && round_after(
          layout_link_later_o[t][p].measure_round, layout_link_later_o[t][p].alloc_round
      ));

      if (p > 0) begin : g_order
        assert_later_in_order :
        assert property (@(posedge clk_i) disable iff (checks_off)
          layout_link_later_o[t][p].valid |-> layout_link_later_o[t][p-1].measure_valid
            && round_after(
            layout_link_later_o[t][p].alloc_round, layout_link_later_o[t][p-1].measure_round
        ));
      end
    end
  end

endmodule

// Binding into every command controller
bind psc_cmd_ctrl psc_cmd_ctrl_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_done_i(init_done_i),
    .cmd_tvalid_i(cmd_tvalid_i),
    .cmd_tready_o(cmd_tready_o),
    .cmd_tdata_i(cmd_tdata_i),
    .frame_cmd_slot_free_i(frame_cmd_slot_free_i),
    .cmd_frame_slot_take_o(cmd_frame_slot_take_o),
    .cmd_frame_valid_o(cmd_frame_valid_o),
    .check_valid(check_valid),
    .check_accept(check_accept),
    .check_timed(check_timed),
    .commit(commit),
    .push_valid(push_q),
    .push_two_tile(push_two_tile_q),
    .push_tile_a(push_tile_a_q),
    .push_tile_b(push_tile_b_q),
    .push_round(push_round_q),
    .push(u_table.push),
    .pop(u_table.pop),
    .count(u_table.count_q),
    .head_round(u_table.head_round),
    .head_op(u_table.head_op),
    .live_q(live_q),
    .distance_q(distance_q),
    .open_q(open_q),
    .partner_q(partner_q),
    .end_q(end_q),
    .closed_q(closed_q),
    .closed_partner_q(closed_partner_q),
    .closed_end_q(closed_end_q),
    .last_q(last_q),
    .close_tiles(close_tiles),
    .stale_open_tiles(stale_open_tiles),
    .stale_closed(stale_closed),
    .build_cmd_promote_i(build_cmd_promote_i),
    .build_cmd_promote_round_i(build_cmd_promote_round_i),
    .cmd_build_promote_done_o(cmd_build_promote_done_o),
    .cmd_build_promoted_o(cmd_build_promoted_o),
    .cmd_build_shadow_o(cmd_build_shadow_o),
    .cmd_build_active_o(cmd_build_active_o),
    .layout_link_measure_valid_o(layout_link_measure_valid_o),
    .layout_link_measure_round_o(layout_link_measure_round_o),
    .layout_link_later_o(layout_link_later_o)
);
