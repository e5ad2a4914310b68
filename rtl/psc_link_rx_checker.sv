// Link receiver checker

module psc_link_rx_checker
  import psc_pkg::*;
#(
    parameter int unsigned POOL_ENTRIES = 8,
    parameter int unsigned END_DEPTH = 4,
    parameter int unsigned PICK_GROUP_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Streams
    input logic                    syn_tvalid_i,
    input logic                    syn_tready_o,
    input logic   [SYN_DATA_W-1:0] syn_tdata_i,
    input logic                    syn_tlast_i,
    input logic                    replay_tvalid_o,
    input logic                    replay_tready_i,
    input logic   [  REPLAY_W-1:0] replay_tdata_o,
    input round_t                  link_round_o,
    input logic                    link_round_tick_o,

    // Buffers and writers
    input logic  [   POOL_ENTRIES-1:0]                           pool_busy_q,
    input logic  [   POOL_ENTRIES-1:0]                           pool_good_q,
    input tile_t [   POOL_ENTRIES-1:0]                           pool_tile_q,
    input logic  [      NUM_TILES-1:0][$clog2(POOL_ENTRIES)-1:0] writer_entry_q,
    input logic  [      NUM_TILES-1:0][              SLOT_W-1:0] writer_slot,
    input logic  [      NUM_TILES-1:0]                           link_store_write_valid_o,
    input logic                                                  take_first,
    input logic                                                  header_valid_q,
    input logic                                                  candidate_valid_q,
    input logic                                                  check_load,
    input logic                                                  end_push,
    input logic                                                  end_pop,
    input logic  [$clog2(END_DEPTH):0]                           end_count_q,

    // Verdict pulses
    input logic link_health_pkt_good_o,
    input logic link_health_pkt_crc_o,
    input logic link_health_pkt_stray_o,
    input logic link_health_pkt_duplicate_o,
    input logic link_health_pkt_late_o,

    // Slot states
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0][1:0] state_q,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0][1:0] state_d,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0]      clear_mask_q,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0]      erase_apply,
    input round_t [NUM_TILES-1:0]                      release_q,
    input round_t [NUM_TILES-1:0]                      release_base_q,
    input round_t [NUM_TILES-1:0]                      scan2_base_q,
    input logic                                        reserve,
    input tile_t                                       reserve_tile,
    input round_t                                      reserve_round,

    // Masks of the request drain and the erasure pulses, with their group summaries
    input logic [NUM_TILES-1:0][             RING_SLOTS-1:0] request_mask_q,
    input logic [NUM_TILES-1:0][RING_SLOTS/PICK_GROUP_W-1:0] request_group_any_q,
    input logic [NUM_TILES-1:0][             RING_SLOTS-1:0] erase_pulse_q,
    input logic [NUM_TILES-1:0][RING_SLOTS/PICK_GROUP_W-1:0] erase_group_any_q
);

  localparam logic [1:0] SlotEmpty = 2'd0;
  localparam logic [1:0] SlotFilling = 2'd1;
  localparam logic [1:0] SlotValid = 2'd2;
  localparam logic [1:0] SlotErased = 2'd3;

  // Test whether a round lies in the ring after a release point
  function automatic logic in_ring(round_t round, round_t release_point);
    round_t distance;
    distance = round - release_point;
    return (distance != '0) && (distance <= round_t'(RING_SLOTS));
  endfunction

  // Assertions are off while reset is asserted and until the first edge after it
  logic checks_on;
  logic checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  assign checks_off = !checks_on || !rst_ni;

  // Round held by slot s of a scan that starts at base
  function automatic round_t slot_round(round_t base, logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] offset;
    offset = slot - base[SLOT_W-1:0];
    return base + round_t'(offset);
  endfunction

  // Stream rules, the sender's checked so that a bench fault shows at once
  a_syn_stable :
  assume property (@(posedge clk_i) disable iff (checks_off)
    syn_tvalid_i && !syn_tready_o |=> syn_tvalid_i && $stable(
      syn_tdata_i
  ) && $stable(
      syn_tlast_i
  ));

  a_replay_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    replay_tvalid_o && !replay_tready_i |=> replay_tvalid_o && $stable(
      replay_tdata_o
  ));

  a_idle_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !init_done_i |-> !syn_tready_o && !replay_tvalid_o);

  // The timer moves forward only
  round_t round_step;
  round_t round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
    end else begin
      round_q <= link_round_o;
    end
  end

  assign round_step = link_round_o - round_q;

  a_round_forward :
  assert property (@(posedge clk_i) disable iff (checks_off) !round_step[ROUND_W-1]);

  // A tick marks each cycle after the round moved
  a_tick_on_move :
  assert property (@(posedge clk_i) disable iff (checks_off)
    link_round_tick_o == (link_round_o != round_q));

  // Buffers and queues never overflow
  a_pool_free :
  assert property (@(posedge clk_i) disable iff (checks_off) take_first |-> !(&pool_busy_q));

  a_header_kept :
  assert property (@(posedge clk_i) disable iff (checks_off)
    header_valid_q |-> !candidate_valid_q || check_load);

  a_end_queue :
  assert property (@(posedge clk_i) disable iff (checks_off)
    end_push && !end_pop |-> (end_count_q < ($clog2(
      END_DEPTH
  ) + 1)'(END_DEPTH)));

  a_one_verdict :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {
        link_health_pkt_good_o,
        link_health_pkt_crc_o,
        link_health_pkt_stray_o,
        link_health_pkt_duplicate_o,
        link_health_pkt_late_o
      }
  ));

  // A raw write comes only from a good packet, into its reserved slot
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_writer
    a_write_good :
    assert property (@(posedge clk_i) disable iff (checks_off)
      link_store_write_valid_o[t] |-> pool_good_q[writer_entry_q[t]] &&
          (pool_tile_q[writer_entry_q[t]] == tile_t'(t)));

    a_write_reserved :
    assert property (@(posedge clk_i) disable iff (checks_off)
      link_store_write_valid_o[t] |-> (state_q[t][writer_slot[t]] == SlotFilling));
  end

  // Reserve only a slot that no older round still holds
  a_reserve_in_ring :
  assert property (@(posedge clk_i) disable iff (checks_off) reserve |-> in_ring(
      reserve_round, release_q[reserve_tile]
  ));

  // The register of the first unreleased round follows the release point
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_release
    a_release_base :
    assert property (@(posedge clk_i) disable iff (checks_off)
      release_base_q[t] == release_q[t] + ROUND_W'(1));
  end

  // Each tile-round ends received or erased, never both, until its slot is released
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
      a_received_not_erased :
      assert property (@(posedge clk_i) disable iff (checks_off)
        (state_q[t][s] == SlotValid) |-> (state_d[t][s] != SlotErased) &&
            (state_d[t][s] != SlotFilling));

      a_erased_stays :
      assert property (@(posedge clk_i) disable iff (checks_off)
        (state_q[t][s] == SlotErased) |-> (state_d[t][s] == SlotErased) || clear_mask_q[t][s]);

      a_reserve_empty :
      assert property (@(posedge clk_i) disable iff (checks_off)
        (state_q[t][s] != SlotFilling) && (state_d[t][s] == SlotFilling) |->
            (state_q[t][s] == SlotEmpty));

      a_erase_in_ring :
      assert property (@(posedge clk_i) disable iff (checks_off) erase_apply[t][s] |-> in_ring(
          slot_round(scan2_base_q[t], SLOT_W'(s)), release_q[t]
      ));
    end
  end

  // A group summary says whether its group of the mask holds a set bit
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_pick
    for (genvar g = 0; g < RING_SLOTS / PICK_GROUP_W; g++) begin : g_group
      a_request_group :
      assert property (@(posedge clk_i) disable iff (checks_off)
        request_group_any_q[t][g] == (|request_mask_q[t][g*PICK_GROUP_W+:PICK_GROUP_W]));

      a_erase_group :
      assert property (@(posedge clk_i) disable iff (checks_off)
        erase_group_any_q[t][g] == (|erase_pulse_q[t][g*PICK_GROUP_W+:PICK_GROUP_W]));
    end
  end

endmodule

// Binding into every link receiver
bind psc_link_rx psc_link_rx_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_done_i(init_done_i),
    .syn_tvalid_i(syn_tvalid_i),
    .syn_tready_o(syn_tready_o),
    .syn_tdata_i(syn_tdata_i),
    .syn_tlast_i(syn_tlast_i),
    .replay_tvalid_o(replay_tvalid_o),
    .replay_tready_i(replay_tready_i),
    .replay_tdata_o(replay_tdata_o),
    .link_round_o(link_round_o),
    .link_round_tick_o(link_round_tick_o),
    .pool_busy_q(u_link_buffer.pool_busy_q),
    .pool_good_q(u_link_buffer.pool_good_q),
    .pool_tile_q(u_link_buffer.pool_tile_q),
    .writer_entry_q(u_link_buffer.writer_entry_q),
    .writer_slot(u_link_buffer.writer_slot),
    .link_store_write_valid_o(link_store_write_valid_o),
    .take_first(u_frame.take_first),
    .header_valid_q(u_check.header_valid_q),
    .candidate_valid_q(u_check.candidate_valid_q),
    .check_load(u_check.check_load),
    .end_push(u_frame.end_push),
    .end_pop(u_frame.end_pop),
    .end_count_q(u_frame.end_count_q),
    .link_health_pkt_good_o(link_health_pkt_good_o),
    .link_health_pkt_crc_o(link_health_pkt_crc_o),
    .link_health_pkt_stray_o(link_health_pkt_stray_o),
    .link_health_pkt_duplicate_o(link_health_pkt_duplicate_o),
    .link_health_pkt_late_o(link_health_pkt_late_o),
    .state_q(u_link_replay.u_slots.state_q),
    .state_d(u_link_replay.u_slots.state_d),
    .clear_mask_q(u_link_replay.u_slots.clear_mask_q),
    .erase_apply(u_link_replay.u_slots.erase_apply),
    .release_q(u_link_replay.u_slots.release_q),
    .release_base_q(u_link_replay.u_slots.release_base_q),
    .scan2_base_q(u_link_replay.u_scan.scan2_base_q),
    .reserve(reserve),
    .reserve_tile(reserve_tile),
    .reserve_round(u_check.check_q.round),
    .request_mask_q(u_link_replay.request_mask_q),
    .request_group_any_q(u_link_replay.u_request_pick.group_any_q),
    .erase_pulse_q(u_link_replay.u_slots.erase_pulse_q),
    .erase_group_any_q(u_link_replay.u_slots.u_erase_pick.group_any_q)
);
