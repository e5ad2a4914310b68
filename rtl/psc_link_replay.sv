// Replay requests of the link receiver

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

  localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned Patches = LATER_PATCHES + 1;

  typedef logic [RING_SLOTS-1:0] slot_mask_t;

  // Live patches
  link_patch_t [NUM_TILES-1:0][Patches-1:0] patch;

  // Slots and scan
  round_t [NUM_TILES-1:0] scan_base;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_empty;
  logic rescan;
  logic scan_busy;
  logic erase_valid;
  slot_mask_t [NUM_TILES-1:0] erase_slots;
  logic scan_request_valid;
  round_t [NUM_TILES-1:0] scan_request_base;
  slot_mask_t [NUM_TILES-1:0] scan_request;

  // Request drain
  slot_mask_t [NUM_TILES-1:0] request_mask_q;
  slot_mask_t [NUM_TILES-1:0] request_mask_d;
  slot_mask_t [NUM_TILES-1:0] request_pick;
  round_t [NUM_TILES-1:0] request_base_q;
  logic pick_valid_q;
  tile_t pick_tile_q;
  logic [SLOT_W-1:0] pick_k_q;
  logic pick_found;
  tile_t pick_tile;
  logic [SLOT_W-1:0] pick_k;
  replay_req_t pick_word;

  // Replay queue
  logic [QueueCountW-1:0] queue_count;
  logic queue_empty;
  logic queue_push;
  logic queue_pop;
  logic request_q;
  logic drop_q;

  // ---------------------------------------------------------------------------
  // Live patches of each tile, the first one and those queued behind it
  // ---------------------------------------------------------------------------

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
  // Slot states and scan
  // ---------------------------------------------------------------------------

  psc_link_slots u_slots (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .timer_slots_round_i         (timer_replay_round_i),
      .csr_slots_deadline_i        (csr_replay_deadline_i),
      .replay_slots_patch_i        (patch),
      .build_slots_released_i      (build_replay_released_i),
      .sched_slots_released_i      (sched_replay_released_i),
      .slots_link_released_o       (replay_link_released_o),
      .slots_scan_base_o           (scan_base),
      .slots_link_held_o           (replay_link_held_o),
      .slots_link_erased_o         (replay_link_erased_o),
      .slots_link_erasing_o        (replay_link_erasing_o),
      .slots_build_valid_o         (replay_build_valid_o),
      .slots_scan_empty_o          (slot_empty),
      .link_slots_reserve_i        (link_replay_reserve_i),
      .link_slots_reserve_tile_i   (link_replay_reserve_tile_i),
      .link_slots_reserve_slot_i   (link_replay_reserve_slot_i),
      .link_slots_unreserve_i      (link_replay_unreserve_i),
      .link_slots_unreserve_erase_i(link_replay_unreserve_erase_i),
      .link_slots_unreserve_tile_i (link_replay_unreserve_tile_i),
      .link_slots_unreserve_slot_i (link_replay_unreserve_slot_i),
      .link_slots_written_i        (link_replay_written_i),
      .link_slots_written_slot_i   (link_replay_written_slot_i),
      .scan_slots_erase_valid_i    (erase_valid),
      .scan_slots_erase_i          (erase_slots),
      .slots_link_abort_o          (replay_link_abort_o),
      .slots_link_abort_round_o    (replay_link_abort_round_o),
      .slots_scan_rescan_o         (rescan),
      .slots_health_erased_o       (replay_health_erased_o)
  );

  psc_link_scan u_scan (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .timer_scan_round_i         (timer_replay_round_i),
      .timer_scan_tick_i          (timer_replay_tick_i),
      .csr_scan_miss_rounds_i     (csr_replay_miss_rounds_i),
      .csr_scan_retry_rounds_i    (csr_replay_retry_rounds_i),
      .csr_scan_deadline_i        (csr_replay_deadline_i),
      .replay_scan_patch_i        (patch),
      .slots_scan_base_i          (scan_base),
      .slots_scan_empty_i         (slot_empty),
      .slots_scan_rescan_i        (rescan),
      .replay_scan_busy_i         (scan_busy),
      .scan_slots_erase_valid_o   (erase_valid),
      .scan_slots_erase_o         (erase_slots),
      .scan_replay_request_valid_o(scan_request_valid),
      .scan_replay_base_o         (scan_request_base),
      .scan_replay_request_o      (scan_request)
  );

  // ---------------------------------------------------------------------------
  // Request drain, lowest tile first and oldest round first
  // ---------------------------------------------------------------------------

  assign scan_busy = pick_valid_q || pick_found;

  psc_link_pick #(
      .ROWS (NUM_TILES),
      .WIDTH(RING_SLOTS)
  ) u_request_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mask_q_i(request_mask_q),
      .mask_d_i(request_mask_d),
      .found_o (pick_found),
      .pick_o  (request_pick)
  );

  // Encode the picked tile and round offset for the request word
  always_comb begin
    slot_mask_t column;
    pick_tile = '0;
    pick_k = '0;
    column = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (|request_pick[t]) begin
        pick_tile = pick_tile | tile_t'(t);
      end
      column = column | request_pick[t];
    end
    for (int k = 0; k < RING_SLOTS; k++) begin
      if (column[k]) begin
        pick_k = pick_k | SLOT_W'(k);
      end
    end
  end

  assign request_mask_d = scan_request_valid ? scan_request : (request_mask_q & ~request_pick);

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
    if (scan_request_valid) begin
      request_base_q <= scan_request_base;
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
  assign queue_push = pick_valid_q && (queue_count < QueueCountW'(QUEUE_DEPTH) || queue_pop);

  psc_reg_fifo #(
      .DATA_W(REPLAY_W),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (queue_push),
      .data_i (pick_word),
      .pop_i  (queue_pop),
      .data_o (replay_tdata_o),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      request_q <= queue_push;
      drop_q <= pick_valid_q && !queue_push;
    end
  end

  assign replay_tvalid_o = !queue_empty;
  assign replay_health_request_o = request_q;
  assign replay_health_drop_o = drop_q;

endmodule
