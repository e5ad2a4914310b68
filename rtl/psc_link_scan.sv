// Request and erasure scan of the ring slots

module psc_link_scan
  import psc_pkg::*;
#(
    localparam int unsigned Patches = LATER_PATCHES + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Timer and registers
    input round_t       timer_scan_round_i,
    input logic         timer_scan_tick_i,
    input logic   [3:0] csr_scan_miss_rounds_i,
    input logic   [3:0] csr_scan_retry_rounds_i,
    input logic   [7:0] csr_scan_deadline_i,

    // Live patches of each tile
    input link_patch_t [NUM_TILES-1:0][Patches-1:0] replay_scan_patch_i,

    // Slot states and the first round after each release point
    input round_t [NUM_TILES-1:0]                 slots_scan_base_i,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0] slots_scan_empty_i,
    input logic                                   slots_scan_rescan_i,

    // Requests of the last scan still draining
    input logic replay_scan_busy_i,

    // Slots due for erasure
    output logic                                 scan_slots_erase_valid_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] scan_slots_erase_o,

    // Request masks in round order from each base
    output logic                                   scan_replay_request_valid_o,
    output round_t [NUM_TILES-1:0]                 scan_replay_base_o,
    output logic   [NUM_TILES-1:0][RING_SLOTS-1:0] scan_replay_request_o
);

  localparam int unsigned KW = SLOT_W + 1;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned WindowW = 190;
  localparam int unsigned WindowLow = 63;
  localparam int unsigned WindowHigh = 126;
  localparam int unsigned AgeW = 10;
  localparam int unsigned ScanDelay = 3;
  localparam int unsigned RetryValues = 16;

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

  // ---------------------------------------------------------------------------
  // Scan trigger
  // ---------------------------------------------------------------------------

  // Wait until the packets checked before the boundary have reserved their slots
  assign scan_busy  = scan1_valid_q || scan2_valid_q || replay_scan_busy_i;
  assign scan_start = armed_q && (scan_delay_q == '0) && !scan_busy;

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
      if (timer_scan_tick_i || (slots_scan_rescan_i && !armed_q)) begin
        scan_round_q <= timer_scan_round_i;
        scan_miss_q <= csr_scan_miss_rounds_i;
        scan_retry_q <= csr_scan_retry_rounds_i;
        scan_deadline_q <= csr_scan_deadline_i;
      end
      if (timer_scan_tick_i) begin
        armed_q <= 1'b1;
        armed_requests_q <= 1'b1;
        scan_delay_q <= 2'(ScanDelay);
      end else if (slots_scan_rescan_i && !armed_q) begin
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
  // Scan stage 1: distances from the release point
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
        base = slots_scan_base_i[t];
        age  = round_diff(scan_round_q, base);
        scan1_base_q[t] <= base;
        scan1_empty_q[t] <= slots_scan_empty_i[t];
        scan1_request_none_q[t] <= age[ROUND_W-1] || (age > round_t'(WindowHigh));
        scan1_request_shift_q[t] <= ShiftW'(WindowHigh) - ShiftW'(age);
        scan1_age_q[t] <= age[ROUND_W-1] ? '0 : ((age >= round_t'(1 << AgeW)) ? '1 : AgeW'(age));
        for (int p = 0; p < Patches; p++) begin
          round_t from;
          round_t to;
          from = round_diff(replay_scan_patch_i[t][p].alloc_round, base);
          to   = round_diff(replay_scan_patch_i[t][p].measure_round, base);
          scan1_live_q[t][p] <= replay_scan_patch_i[t][p].valid && !age[ROUND_W-1];
          scan1_live_from_q[t][p] <= clamp_k(from);
          if (!replay_scan_patch_i[t][p].measure_valid) begin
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
      slot_mask_t empty;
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
      // Put the empty slots in round order here rather than at the scan's start. There the
      // base's low bits would drive the rotation as well as the distances, a fan-out that misses
      // the clock.
      shift = scan1_base_q[t][SLOT_W-1:0];
      empty = (scan1_empty_q[t] >> shift) | (scan1_empty_q[t] << (KW'(RING_SLOTS) - KW'(shift)));
      scan2_request_d[t] = scan1_request_none_q[t] ? '0 :
          RING_SLOTS'(window >> scan1_request_shift_q[t]);
      scan2_request_d[t] = scan2_request_d[t] & live & empty;

      // Map erasures back to slots here, so that the rotation stays off the slot state's paths.
      // The empty slots join after the rotation, as they are still in slot order.
      erase = due & live;
      scan2_erase_slots_d[t] = ((erase << shift) | (erase >> (KW'(RING_SLOTS) - KW'(shift))))
          & scan1_empty_q[t];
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

  assign scan_slots_erase_valid_o = scan2_valid_q;
  assign scan_slots_erase_o = scan2_erase_slots_q;
  assign scan_replay_request_valid_o = scan2_valid_q && scan2_requests_q;
  assign scan_replay_base_o = scan2_base_q;
  assign scan_replay_request_o = scan2_request_q;

endmodule
