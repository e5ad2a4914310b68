// Ring slot states, replay requests and erasure

module psc_link_replay
  import psc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Timer and registers
    input round_t       timer_replay_round_i,
    input logic         timer_replay_tick_i,
    input logic   [3:0] csr_replay_miss_rounds_i,
    input logic   [3:0] csr_replay_retry_rounds_i,
    input logic   [7:0] csr_replay_deadline_i,

    // Live range of each tile
    input logic [NUM_TILES-1:0] layout_replay_live_i,
    input round_t [NUM_TILES-1:0] layout_replay_alloc_round_i,
    input logic [NUM_TILES-1:0] layout_replay_measure_valid_i,
    input round_t [NUM_TILES-1:0] layout_replay_measure_round_i,
    input link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_replay_later_i,

    // Release points
    input  round_t [NUM_TILES-1:0] build_replay_released_i,
    input  round_t [NUM_TILES-1:0] sched_replay_released_i,
    output round_t [NUM_TILES-1:0] replay_link_released_o,

    // Slot states, consistent with the release points of the same cycle
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] replay_link_held_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] replay_link_erased_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] replay_link_erasing_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] replay_build_valid_o,

    // Slot reserved by a header check
    input logic               link_replay_reserve_i,
    input tile_t              link_replay_reserve_tile_i,
    input logic  [SLOT_W-1:0] link_replay_reserve_slot_i,

    // Reserved slot returned by a failed packet, erased past the deadline
    input logic               link_replay_unreserve_i,
    input logic               link_replay_unreserve_erase_i,
    input tile_t              link_replay_unreserve_tile_i,
    input logic  [SLOT_W-1:0] link_replay_unreserve_slot_i,

    // Payload of a reserved slot fully written
    input logic [NUM_TILES-1:0]             link_replay_written_i,
    input logic [NUM_TILES-1:0][SLOT_W-1:0] link_replay_written_slot_i,

    // Erasure that needs a slot still held by an older round
    output logic   [NUM_TILES-1:0] replay_link_abort_o,
    output round_t [NUM_TILES-1:0] replay_link_abort_round_o,

    // Replay request stream
    output logic                replay_tvalid_o,
    input  logic                replay_tready_i,
    output logic [REPLAY_W-1:0] replay_tdata_o,

    // Counter events
    output logic replay_health_request_o,
    output logic replay_health_drop_o,
    output logic replay_health_erased_o
);

  localparam int unsigned QueueAddrW = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned KW = SLOT_W + 1;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned WindowW = 190;
  localparam int unsigned WindowLow = 63;
  localparam int unsigned WindowHigh = 126;
  localparam int unsigned AgeW = 10;
  localparam int unsigned ScanDelay = 3;
  localparam int unsigned RetryValues = 16;
  localparam int unsigned Patches = LATER_PATCHES + 1;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_VALID   = 2'd2,
    SLOT_ERASED  = 2'd3
  } slot_state_e;

  typedef logic [RING_SLOTS-1:0] slot_mask_t;

  // Ages that are multiples of each retry interval
  function automatic logic [RetryValues-1:0][RING_SLOTS-1:0] build_retry_patterns();
    logic [RetryValues-1:0][RING_SLOTS-1:0] patterns;
    patterns = '0;
    for (int unsigned retry = 1; retry < RetryValues; retry++) begin
      for (int unsigned age = 0; age < RING_SLOTS; age += retry) begin
        patterns[retry][age] = 1'b1;
      end
    end
    return patterns;
  endfunction

  localparam logic [RetryValues-1:0][RING_SLOTS-1:0] RetryPatterns = build_retry_patterns();

  // Test whether round a has reached round b, modulo 2^24
  function automatic logic reached(round_t a, round_t b);
    round_t distance;
    distance = a - b;
    return !distance[ROUND_W-1];
  endfunction

  // Saturate a signed round distance into 0 to 64
  function automatic logic [KW-1:0] clamp_k(round_t distance);
    if (distance[ROUND_W-1]) begin
      return '0;
    end else if (distance >= round_t'(RING_SLOTS)) begin
      return KW'(RING_SLOTS);
    end else begin
      return KW'(distance);
    end
  endfunction

  // Slot states and release points
  slot_state_e [NUM_TILES-1:0][RING_SLOTS-1:0] state_q;
  slot_state_e [NUM_TILES-1:0][RING_SLOTS-1:0] state_d;
  round_t [NUM_TILES-1:0] release_in_q;
  round_t [NUM_TILES-1:0] release_pending_q;
  round_t [NUM_TILES-1:0] release_q;
  round_t [NUM_TILES-1:0] release_base_q;
  slot_mask_t [NUM_TILES-1:0] clear_mask_q;
  slot_mask_t [NUM_TILES-1:0] clear_mask_d;
  slot_mask_t [NUM_TILES-1:0] erase_apply;
  slot_mask_t [NUM_TILES-1:0] erase_pulse_q;
  slot_mask_t [NUM_TILES-1:0] erase_pulse_d;

  // Scan trigger
  logic armed_q;
  logic armed_requests_q;
  logic [1:0] scan_delay_q;
  round_t scan_round_q;
  logic [3:0] scan_miss_q;
  logic [3:0] scan_retry_q;
  logic [7:0] scan_deadline_q;
  logic scan_start;
  logic scan_busy;
  logic rescan;

  // Scan stage 1
  logic scan1_valid_q;
  logic scan1_requests_q;
  logic [RING_SLOTS-1:0] scan1_request_ages_q;
  logic [7:0] scan1_deadline_q;
  round_t [NUM_TILES-1:0] scan1_base_q;
  slot_mask_t [NUM_TILES-1:0] scan1_empty_q;
  logic [NUM_TILES-1:0] scan1_request_none_q;
  logic [NUM_TILES-1:0][ShiftW-1:0] scan1_request_shift_q;
  logic [NUM_TILES-1:0][AgeW-1:0] scan1_age_q;
  logic [NUM_TILES-1:0][Patches-1:0] scan1_live_q;
  logic [NUM_TILES-1:0][Patches-1:0][KW-1:0] scan1_live_from_q;
  logic [NUM_TILES-1:0][Patches-1:0][KW-1:0] scan1_live_to_q;
  logic [NUM_TILES-1:0][Patches-1:0] scan1_live_none_q;
  logic [RING_SLOTS-1:0] request_ages;

  // Scan stage 2
  logic scan2_valid_q;
  logic scan2_requests_q;
  round_t [NUM_TILES-1:0] scan2_base_q;
  slot_mask_t [NUM_TILES-1:0] scan2_request_q;
  slot_mask_t [NUM_TILES-1:0] scan2_erase_slots_q;
  slot_mask_t [NUM_TILES-1:0] scan2_request_d;
  slot_mask_t [NUM_TILES-1:0] scan2_erase_slots_d;

  // Request drain
  slot_mask_t [NUM_TILES-1:0] request_mask_q;
  slot_mask_t [NUM_TILES-1:0] request_mask_d;
  round_t [NUM_TILES-1:0] request_base_q;
  logic pick_valid_q;
  tile_t pick_tile_q;
  logic [SLOT_W-1:0] pick_k_q;
  logic pick_found;
  tile_t pick_tile;
  logic [SLOT_W-1:0] pick_k;
  replay_req_t pick_word;

  // Replay queue
  replay_req_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QueueAddrW-1:0] queue_write_q;
  logic [QueueAddrW-1:0] queue_read_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  logic request_q;
  logic drop_q;

  // Erasure pulses
  logic erased_q;
  logic erase_found;
  tile_t erase_tile;
  logic [SLOT_W-1:0] erase_slot;

  // Erasure beyond the ring
  round_t abort_erase_round_q;
  logic [NUM_TILES-1:0] abort_q;
  logic [NUM_TILES-1:0] abort_d;
  round_t [NUM_TILES-1:0] abort_round_q;

  // ---------------------------------------------------------------------------
  // Live patches of each tile, the first one and those queued behind it
  // ---------------------------------------------------------------------------

  link_patch_t [NUM_TILES-1:0][Patches-1:0] patch;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      patch[t][0].valid = layout_replay_live_i[t];
      patch[t][0].alloc_round = layout_replay_alloc_round_i[t];
      patch[t][0].measure_valid = layout_replay_measure_valid_i[t];
      patch[t][0].measure_round = layout_replay_measure_round_i[t];
      for (int p = 0; p < LATER_PATCHES; p++) begin
        patch[t][p+1] = layout_replay_later_i[t][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release points
  // ---------------------------------------------------------------------------

  // Take the older of the two consumers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_in_q <= '1;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        release_in_q[t] <= reached(build_replay_released_i[t], sched_replay_released_i[t]) ?
            sched_replay_released_i[t] : build_replay_released_i[t];
      end
    end
  end

  // Clear the slots of rounds passed by a release point
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      round_t step;
      logic [SLOT_W-1:0] first;
      step  = release_in_q[t] - release_pending_q[t];
      first = release_pending_q[t][SLOT_W-1:0] + SLOT_W'(1);
      for (int s = 0; s < RING_SLOTS; s++) begin
        logic [SLOT_W-1:0] offset;
        offset = SLOT_W'(s) - first;
        clear_mask_d[t][s] = (step >= round_t'(RING_SLOTS)) || (round_t'(offset) < step);
      end
    end
  end

  // Move the pointer and clear its slots at the same edge. The first round after the pointer has
  // a register of its own, which keeps the increment off the scan's subtractions.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q <= '1;
      release_q <= '1;
      release_base_q <= '0;
      clear_mask_q <= '0;
    end else begin
      release_pending_q <= release_in_q;
      release_q <= release_pending_q;
      for (int t = 0; t < NUM_TILES; t++) begin
        release_base_q[t] <= release_pending_q[t] + ROUND_W'(1);
      end
      clear_mask_q <= clear_mask_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot states
  // ---------------------------------------------------------------------------

  // Erase only slots that are still empty; a reservation in the same cycle came first
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        logic reserving;
        reserving = link_replay_reserve_i && (link_replay_reserve_tile_i == tile_t'(t)) &&
            (link_replay_reserve_slot_i == SLOT_W'(s));
        erase_apply[t][s] = scan2_valid_q && scan2_erase_slots_q[t][s] &&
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
        if (link_replay_written_i[t] && (link_replay_written_slot_i[t] == SLOT_W'(s))) begin
          state_d[t][s] = SLOT_VALID;
        end
        if (link_replay_unreserve_i && (link_replay_unreserve_tile_i == tile_t'(t)) &&
            (link_replay_unreserve_slot_i == SLOT_W'(s))) begin
          state_d[t][s] = link_replay_unreserve_erase_i ? SLOT_ERASED : SLOT_EMPTY;
        end
        if (link_replay_reserve_i && (link_replay_reserve_tile_i == tile_t'(t)) &&
            (link_replay_reserve_slot_i == SLOT_W'(s))) begin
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
        replay_link_held_o[t][s] = (state_q[t][s] == SLOT_FILLING) || (state_q[t][s] == SLOT_VALID);
        replay_link_erased_o[t][s] = (state_q[t][s] == SLOT_ERASED);
        replay_build_valid_o[t][s] = (state_q[t][s] == SLOT_VALID);
      end
    end
  end

  assign replay_link_erasing_o = erase_apply;
  assign replay_link_released_o = release_q;

  // ---------------------------------------------------------------------------
  // Scan trigger
  // ---------------------------------------------------------------------------

  // Wait until the packets checked before the boundary have reserved their slots
  assign scan_busy = scan1_valid_q || scan2_valid_q || pick_valid_q || (|request_mask_q);
  assign scan_start = armed_q && (scan_delay_q == '0) && !scan_busy;
  assign rescan = |(abort_q & ~abort_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      armed_requests_q <= 1'b0;
      scan_delay_q <= '0;
      scan_round_q <= '0;
      scan_miss_q <= '0;
      scan_retry_q <= '0;
      scan_deadline_q <= '0;
    end else begin
      if (timer_replay_tick_i || (rescan && !armed_q)) begin
        scan_round_q <= timer_replay_round_i;
        scan_miss_q <= csr_replay_miss_rounds_i;
        scan_retry_q <= csr_replay_retry_rounds_i;
        scan_deadline_q <= csr_replay_deadline_i;
      end
      if (timer_replay_tick_i) begin
        armed_q <= 1'b1;
        armed_requests_q <= 1'b1;
        scan_delay_q <= 2'(ScanDelay);
      end else if (rescan && !armed_q) begin
        armed_q <= 1'b1;
        armed_requests_q <= 1'b0;
        scan_delay_q <= '0;
      end else if (scan_start) begin
        armed_q <= 1'b0;
        armed_requests_q <= 1'b0;
      end else if (scan_delay_q != '0) begin
        scan_delay_q <= scan_delay_q - 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan stage 1: distances from the release point, slots in round order
  // ---------------------------------------------------------------------------

  // Form the request ages from the registers of the boundary
  always_comb begin
    logic [3:0] miss;
    logic [3:0] retry;
    logic [7:0] deadline;
    miss = (scan_miss_q == '0) ? 4'd1 : scan_miss_q;
    retry = (scan_retry_q == '0) ? 4'd1 : scan_retry_q;
    deadline = (scan_deadline_q == '0) ? 8'd1 : scan_deadline_q;
    request_ages = RetryPatterns[retry] << miss;
    for (int age = 0; age < RING_SLOTS; age++) begin
      if (8'(age) >= deadline) begin
        request_ages[age] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan1_valid_q <= 1'b0;
      scan1_requests_q <= 1'b0;
    end else begin
      scan1_valid_q <= scan_start;
      scan1_requests_q <= scan_start && armed_requests_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_start) begin
      scan1_request_ages_q <= request_ages;
      scan1_deadline_q <= (scan_deadline_q == '0) ? 8'd1 : scan_deadline_q;
      for (int t = 0; t < NUM_TILES; t++) begin
        round_t base;
        round_t age;
        slot_mask_t empty;
        base = release_base_q[t];
        age  = scan_round_q - base;
        for (int s = 0; s < RING_SLOTS; s++) begin
          empty[s] = (state_q[t][s] == SLOT_EMPTY);
        end
        scan1_base_q[t] <= base;
        scan1_empty_q[t] <= (empty >> base[SLOT_W-1:0]) |
            (empty << (KW'(RING_SLOTS) - KW'(base[SLOT_W-1:0])));
        scan1_request_none_q[t] <= age[ROUND_W-1] || (age > round_t'(WindowHigh));
        scan1_request_shift_q[t] <= ShiftW'(WindowHigh) - ShiftW'(age);
        scan1_age_q[t] <= age[ROUND_W-1] ? '0 : ((age >= round_t'(1 << AgeW)) ? '1 : AgeW'(age));
        for (int p = 0; p < Patches; p++) begin
          round_t from;
          round_t to;
          from = patch[t][p].alloc_round - base;
          to   = patch[t][p].measure_round - base;
          scan1_live_q[t][p] <= patch[t][p].valid && !age[ROUND_W-1];
          scan1_live_from_q[t][p] <= clamp_k(from);
          if (!patch[t][p].measure_valid) begin
            scan1_live_to_q[t][p]   <= KW'(RING_SLOTS - 1);
            scan1_live_none_q[t][p] <= 1'b0;
          end else begin
            scan1_live_to_q[t][p]   <= to[ROUND_W-1] ? '0 : clamp_k(to);
            scan1_live_none_q[t][p] <= to[ROUND_W-1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan stage 2: request masks in round order, erasure masks by slot
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [WindowW-1:0] window;
    window = '0;
    for (int m = WindowLow; m <= WindowHigh; m++) begin
      window[m] = scan1_request_ages_q[WindowHigh-m];
    end
    for (int t = 0; t < NUM_TILES; t++) begin
      slot_mask_t live;
      slot_mask_t due;
      slot_mask_t erase;
      logic [SLOT_W-1:0] shift;
      logic [AgeW:0] erase_limit;
      erase_limit = {1'b0, scan1_age_q[t]} - (AgeW + 1)'(scan1_deadline_q);
      for (int k = 0; k < RING_SLOTS; k++) begin
        live[k] = 1'b0;
        for (int p = 0; p < Patches; p++) begin
          live[k] = live[k] || (scan1_live_q[t][p] && !scan1_live_none_q[t][p] &&
              (KW'(k) >= scan1_live_from_q[t][p]) && (KW'(k) <= scan1_live_to_q[t][p]));
        end
        due[k] = !erase_limit[AgeW] && ((AgeW + 1)'(k) <= erase_limit);
      end
      scan2_request_d[t] = scan1_request_none_q[t] ? '0 :
          RING_SLOTS'(window >> scan1_request_shift_q[t]);
      scan2_request_d[t] = scan2_request_d[t] & live & scan1_empty_q[t];

      // Map erasures back to slots here, so that the rotation stays off the slot state's paths
      erase = due & live & scan1_empty_q[t];
      shift = scan1_base_q[t][SLOT_W-1:0];
      scan2_erase_slots_d[t] = (erase << shift) | (erase >> (KW'(RING_SLOTS) - KW'(shift)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan2_valid_q <= 1'b0;
      scan2_requests_q <= 1'b0;
    end else begin
      scan2_valid_q <= scan1_valid_q;
      scan2_requests_q <= scan1_requests_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan1_valid_q) begin
      scan2_base_q <= scan1_base_q;
      scan2_request_q <= scan2_request_d;
      scan2_erase_slots_q <= scan2_erase_slots_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Request drain, lowest tile first and oldest round first
  // ---------------------------------------------------------------------------

  always_comb begin
    pick_found = 1'b0;
    pick_tile = '0;
    pick_k = '0;
    for (int t = NUM_TILES - 1; t >= 0; t--) begin
      if (|request_mask_q[t]) begin
        pick_found = 1'b1;
        pick_tile  = tile_t'(t);
      end
    end
    for (int k = RING_SLOTS - 1; k >= 0; k--) begin
      if (request_mask_q[pick_tile][k]) begin
        pick_k = SLOT_W'(k);
      end
    end
  end

  always_comb begin
    request_mask_d = request_mask_q;
    if (pick_found) begin
      request_mask_d[pick_tile][pick_k] = 1'b0;
    end
    if (scan2_valid_q && scan2_requests_q) begin
      request_mask_d = scan2_request_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_mask_q <= '0;
      pick_valid_q   <= 1'b0;
    end else begin
      request_mask_q <= request_mask_d;
      pick_valid_q   <= pick_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan2_valid_q && scan2_requests_q) begin
      request_base_q <= scan2_base_q;
    end
    if (pick_found) begin
      pick_tile_q <= pick_tile;
      pick_k_q <= pick_k;
    end
  end

  always_comb begin
    pick_word = '0;
    pick_word.tile = TILE_FIELD_W'(pick_tile_q);
    pick_word.round = request_base_q[pick_tile_q] + ROUND_W'(pick_k_q);
  end

  // ---------------------------------------------------------------------------
  // Replay queue
  // ---------------------------------------------------------------------------

  assign queue_pop  = replay_tvalid_o && replay_tready_i;
  assign queue_push = pick_valid_q && (queue_count_q < QueueCountW'(QUEUE_DEPTH) || queue_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
      request_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_write_q <= (queue_write_q == QueueAddrW'(QUEUE_DEPTH - 1)) ? '0 :
            queue_write_q + QueueAddrW'(1);
      end
      if (queue_pop) begin
        queue_read_q <= (queue_read_q == QueueAddrW'(QUEUE_DEPTH - 1)) ? '0 :
            queue_read_q + QueueAddrW'(1);
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + QueueCountW'(1);
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - QueueCountW'(1);
      end
      request_q <= queue_push;
      drop_q <= pick_valid_q && !queue_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= pick_word;
    end
  end

  assign replay_tvalid_o = (queue_count_q != '0);
  assign replay_tdata_o = queue_q[queue_read_q];
  assign replay_health_request_o = request_q;
  assign replay_health_drop_o = drop_q;

  // ---------------------------------------------------------------------------
  // Erasure pulses, one a cycle
  // ---------------------------------------------------------------------------

  always_comb begin
    erase_found = 1'b0;
    erase_tile  = '0;
    erase_slot  = '0;
    for (int t = NUM_TILES - 1; t >= 0; t--) begin
      if (|erase_pulse_q[t]) begin
        erase_found = 1'b1;
        erase_tile  = tile_t'(t);
      end
    end
    for (int s = RING_SLOTS - 1; s >= 0; s--) begin
      if (erase_pulse_q[erase_tile][s]) begin
        erase_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    erase_pulse_d = erase_pulse_q;
    if (erase_found) begin
      erase_pulse_d[erase_tile][erase_slot] = 1'b0;
    end
    erase_pulse_d = erase_pulse_d | erase_apply;
    if (link_replay_unreserve_i && link_replay_unreserve_erase_i) begin
      erase_pulse_d[link_replay_unreserve_tile_i][link_replay_unreserve_slot_i] = 1'b1;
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

  assign replay_health_erased_o = erased_q;

  // ---------------------------------------------------------------------------
  // Erasure beyond the ring
  // ---------------------------------------------------------------------------

  // Find the newest round due for erasure
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_erase_round_q <= '0;
    end else begin
      abort_erase_round_q <= timer_replay_round_i -
          ROUND_W'((csr_replay_deadline_i == '0) ? 8'd1 : csr_replay_deadline_i);
    end
  end

  // Abort while a live round due for erasure lies beyond the ring
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      round_t beyond;
      beyond = abort_erase_round_q - release_q[t];
      abort_d[t] = 1'b0;
      for (int p = 0; p < Patches; p++) begin
        round_t measure_beyond;
        measure_beyond = patch[t][p].measure_round - release_q[t];
        abort_d[t] = abort_d[t] || (patch[t][p].valid && !beyond[ROUND_W-1] &&
            (beyond > round_t'(RING_SLOTS)) &&
            reached(abort_erase_round_q, patch[t][p].alloc_round) &&
            (!patch[t][p].measure_valid ||
             (!measure_beyond[ROUND_W-1] && (measure_beyond > round_t'(RING_SLOTS)))));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
      abort_round_q <= '0;
    end else begin
      abort_q <= abort_d;
      for (int t = 0; t < NUM_TILES; t++) begin
        abort_round_q[t] <= abort_erase_round_q - round_t'(RING_SLOTS);
      end
    end
  end

  assign replay_link_abort_o = abort_q;
  assign replay_link_abort_round_o = abort_round_q;

endmodule
