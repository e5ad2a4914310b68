// Ring slot states, release points and erasure

module psc_link_slots
  import psc_pkg::*;
#(
    localparam int unsigned Patches = LATER_PATCHES + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Timer and registers
    input round_t       timer_slots_round_i,
    input logic   [7:0] csr_slots_deadline_i,

    // Live patches of each tile
    input link_patch_t [NUM_TILES-1:0][Patches-1:0] replay_slots_patch_i,

    // Release points
    input  round_t [NUM_TILES-1:0] build_slots_released_i,
    input  round_t [NUM_TILES-1:0] sched_slots_released_i,
    output round_t [NUM_TILES-1:0] slots_link_released_o,
    output round_t [NUM_TILES-1:0] slots_scan_base_o,

    // Slot states, consistent with the release points of the same cycle
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] slots_link_held_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] slots_link_erased_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] slots_link_erasing_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] slots_build_valid_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] slots_scan_empty_o,

    // Slot reserved by a header check
    input logic               link_slots_reserve_i,
    input tile_t              link_slots_reserve_tile_i,
    input logic  [SLOT_W-1:0] link_slots_reserve_slot_i,

    // Reserved slot returned by a failed packet, erased past the deadline
    input logic               link_slots_unreserve_i,
    input logic               link_slots_unreserve_erase_i,
    input tile_t              link_slots_unreserve_tile_i,
    input logic  [SLOT_W-1:0] link_slots_unreserve_slot_i,

    // Payload of a reserved slot fully written
    input logic [NUM_TILES-1:0]             link_slots_written_i,
    input logic [NUM_TILES-1:0][SLOT_W-1:0] link_slots_written_slot_i,

    // Slots due for erasure by a scan
    input logic                                 scan_slots_erase_valid_i,
    input logic [NUM_TILES-1:0][RING_SLOTS-1:0] scan_slots_erase_i,

    // Erasure that needs a slot still held by an older round
    output logic   [NUM_TILES-1:0] slots_link_abort_o,
    output round_t [NUM_TILES-1:0] slots_link_abort_round_o,
    output logic                   slots_scan_rescan_o,

    // Counter event
    output logic slots_health_erased_o
);

  localparam int unsigned HighW = ROUND_W - SLOT_W;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_VALID   = 2'd2,
    SLOT_ERASED  = 2'd3
  } slot_state_e;

  typedef logic [RING_SLOTS-1:0] slot_mask_t;

  // Test whether round a has reached round b, modulo 2^24
  function automatic logic reached(round_t a, round_t b);
    round_t distance;
    distance = round_diff(a, b);
    return !distance[ROUND_W-1];
  endfunction

  // Release points
  round_t [NUM_TILES-1:0] release_in_q;
  round_t [NUM_TILES-1:0] release_pending_q;
  logic [NUM_TILES-1:0][HighW-1:0] release_pending_next_high_q;
  round_t [NUM_TILES-1:0] release_q;
  round_t [NUM_TILES-1:0] release_base_q;
  slot_mask_t [NUM_TILES-1:0] clear_mask_q;
  slot_mask_t [NUM_TILES-1:0] clear_mask_d;

  // Slot states
  slot_state_e [NUM_TILES-1:0][RING_SLOTS-1:0] state_q;
  slot_state_e [NUM_TILES-1:0][RING_SLOTS-1:0] state_d;
  slot_mask_t [NUM_TILES-1:0] erase_apply;

  // Erasure pulses
  slot_mask_t [NUM_TILES-1:0] erase_pulse_q;
  slot_mask_t [NUM_TILES-1:0] erase_pulse_d;
  slot_mask_t [NUM_TILES-1:0] erase_pick;
  logic erase_found;
  logic erased_q;

  // Erasure beyond the ring
  round_t abort_erase_round_q;
  logic [NUM_TILES-1:0] abort_q;
  logic [NUM_TILES-1:0] abort_d;
  logic [NUM_TILES-1:0] abort_last_q;
  round_t [NUM_TILES-1:0] abort_round_q;

  // ---------------------------------------------------------------------------
  // Release points
  // ---------------------------------------------------------------------------

  // Take the older of the two consumers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_in_q <= '1;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        release_in_q[t] <= reached(build_slots_released_i[t], sched_slots_released_i[t]) ?
            sched_slots_released_i[t] : build_slots_released_i[t];
      end
    end
  end

  // Clear the slots of rounds passed by a release point. The new point is less than a ring ahead
  // when its high bits equal the pending high bits plus the borrow of the low bits. A register
  // holds the pending high bits plus one, so that no 24-bit subtraction is needed.
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      logic [SLOT_W-1:0] oldest;
      logic [SLOT_W-1:0] newest;
      logic borrow;
      logic near;
      slot_mask_t after_oldest;
      slot_mask_t up_to_newest;
      oldest = release_pending_q[t][SLOT_W-1:0];
      newest = release_in_q[t][SLOT_W-1:0];
      borrow = (newest < oldest);
      near = borrow ? (release_in_q[t][ROUND_W-1:SLOT_W] == release_pending_next_high_q[t]) :
          (release_in_q[t][ROUND_W-1:SLOT_W] == release_pending_q[t][ROUND_W-1:SLOT_W]);
      for (int s = 0; s < RING_SLOTS; s++) begin
        after_oldest[s] = (SLOT_W'(s) > oldest);
        up_to_newest[s] = (SLOT_W'(s) <= newest);
      end
      if (!near) begin
        clear_mask_d[t] = '1;
      end else if (borrow) begin
        clear_mask_d[t] = after_oldest | up_to_newest;
      end else begin
        clear_mask_d[t] = after_oldest & up_to_newest;
      end
    end
  end

  // Move the pointer and clear its slots at the same edge. The first round after the pointer has
  // a register of its own, which keeps the increment off the scan's subtractions.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= '1;
      release_pending_next_high_q <= '0;
      release_q <= '1;
      release_base_q <= '0;
      clear_mask_q <= '0;
    end else begin
      release_pending_q <= release_in_q;
      release_q <= release_pending_q;
      for (int t = 0; t < NUM_TILES; t++) begin
        release_pending_next_high_q[t] <= release_in_q[t][ROUND_W-1:SLOT_W] + HighW'(1);
        release_base_q[t] <= release_pending_q[t] + ROUND_W'(1);
      end
      clear_mask_q <= clear_mask_d;
    end
  end

  assign slots_link_released_o = release_q;
  assign slots_scan_base_o = release_base_q;

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------

  // Erase only slots that are still empty; a reservation in the same cycle came first
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        logic reserving;
        reserving = link_slots_reserve_i && (link_slots_reserve_tile_i == tile_t'(t)) &&
            (link_slots_reserve_slot_i == SLOT_W'(s));
        erase_apply[t][s] = scan_slots_erase_valid_i && scan_slots_erase_i[t][s] &&
            (state_q[t][s] == SLOT_EMPTY) && !clear_mask_q[t][s] && !reserving;
      end
    end
  end

  always_comb begin
    state_d = state_q;
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (erase_apply[t][s]) begin
          state_d[t][s] = SLOT_ERASED;
        end
        if (link_slots_written_i[t] && (link_slots_written_slot_i[t] == SLOT_W'(s))) begin
          state_d[t][s] = SLOT_VALID;
        end
        if (link_slots_unreserve_i && (link_slots_unreserve_tile_i == tile_t'(t)) &&
            (link_slots_unreserve_slot_i == SLOT_W'(s))) begin
          state_d[t][s] = link_slots_unreserve_erase_i ? SLOT_ERASED : SLOT_EMPTY;
        end
        if (link_slots_reserve_i && (link_slots_reserve_tile_i == tile_t'(t)) &&
            (link_slots_reserve_slot_i == SLOT_W'(s))) begin
          state_d[t][s] = SLOT_FILLING;
        end
        if (clear_mask_q[t][s]) begin
          state_d[t][s] = SLOT_EMPTY;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {(NUM_TILES * RING_SLOTS) {SLOT_EMPTY}};
    end else begin
      state_q <= state_d;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        slots_link_held_o[t][s] = (state_q[t][s] == SLOT_FILLING) || (state_q[t][s] == SLOT_VALID);
        slots_link_erased_o[t][s] = (state_q[t][s] == SLOT_ERASED);
        slots_build_valid_o[t][s] = (state_q[t][s] == SLOT_VALID);
        slots_scan_empty_o[t][s] = (state_q[t][s] == SLOT_EMPTY);
      end
    end
  end

  assign slots_link_erasing_o = erase_apply;

  // ---------------------------------------------------------------------------
  // Erasure pulses, one a cycle
  // ---------------------------------------------------------------------------

  psc_link_pick #(
      .ROWS (NUM_TILES),
      .WIDTH(RING_SLOTS)
  ) u_erase_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mask_q_i(erase_pulse_q),
      .mask_d_i(erase_pulse_d),
      .found_o (erase_found),
      .pick_o  (erase_pick)
  );

  always_comb begin
    erase_pulse_d = (erase_pulse_q & ~erase_pick) | erase_apply;
    if (link_slots_unreserve_i && link_slots_unreserve_erase_i) begin
      erase_pulse_d[link_slots_unreserve_tile_i][link_slots_unreserve_slot_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_pulse_q <= '0;
      erased_q <= 1'b0;
    end else begin
      erase_pulse_q <= erase_pulse_d;
      erased_q <= erase_found;
    end
  end

  assign slots_health_erased_o = erased_q;

  // ---------------------------------------------------------------------------
  // Erasure beyond the ring
  // ---------------------------------------------------------------------------

  // Find the newest round due for erasure
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_erase_round_q <= '0;
    end else begin
      abort_erase_round_q <= timer_slots_round_i -
          ROUND_W'((csr_slots_deadline_i == '0) ? 8'd1 : csr_slots_deadline_i);
    end
  end

  // Abort while a live round due for erasure lies beyond the ring
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      round_t beyond;
      beyond = round_diff(abort_erase_round_q, release_q[t]);
      abort_d[t] = 1'b0;
      for (int p = 0; p < Patches; p++) begin
        round_t measure_beyond;
        measure_beyond = round_diff(replay_slots_patch_i[t][p].measure_round, release_q[t]);
        abort_d[t] = abort_d[t] || (replay_slots_patch_i[t][p].valid && !beyond[ROUND_W-1] &&
            (beyond > round_t'(RING_SLOTS)) &&
            reached(abort_erase_round_q, replay_slots_patch_i[t][p].alloc_round) &&
            (!replay_slots_patch_i[t][p].measure_valid ||
             (!measure_beyond[ROUND_W-1] && (measure_beyond > round_t'(RING_SLOTS)))));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
      abort_last_q <= '0;
      abort_round_q <= '0;
    end else begin
      abort_q <= abort_d;
      abort_last_q <= abort_q;
      for (int t = 0; t < NUM_TILES; t++) begin
        abort_round_q[t] <= abort_erase_round_q - round_t'(RING_SLOTS);
      end
    end
  end

  assign slots_link_abort_o = abort_q;
  assign slots_link_abort_round_o = abort_round_q;

  // Scan again once an abort ends. The edge is taken between two registers, a cycle after the
  // abort drops, to keep the live ranges' subtractions off the scan's load enables.
  assign slots_scan_rescan_o = |(abort_last_q & ~abort_q);

endmodule
