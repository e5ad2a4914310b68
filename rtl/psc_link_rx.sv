// Syndrome link receiver

module psc_link_rx
  import psc_pkg::*;
#(
    parameter int unsigned REPLAY_QUEUE_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Syndrome stream
    input  logic                  syn_tvalid_i,
    output logic                  syn_tready_o,
    input  logic [SYN_DATA_W-1:0] syn_tdata_i,
    input  logic                  syn_tlast_i,

    // Replay request stream
    output logic                replay_tvalid_o,
    input  logic                replay_tready_i,
    output logic [REPLAY_W-1:0] replay_tdata_o,

    // Registers
    input logic        csr_link_start_i,
    input logic [15:0] csr_link_round_period_i,
    input logic [ 3:0] csr_link_miss_rounds_i,
    input logic [ 3:0] csr_link_retry_rounds_i,
    input logic [ 7:0] csr_link_replay_deadline_i,
    input logic [ 3:0] csr_link_ahead_rounds_i,

    // Current-round timer
    output round_t link_round_o,
    output logic   link_round_tick_o,
    output logic   link_running_o,

    // Live range of each tile
    input logic [NUM_TILES-1:0] layout_link_live_i,
    input round_t [NUM_TILES-1:0] layout_link_alloc_round_i,
    input logic [NUM_TILES-1:0] layout_link_measure_valid_i,
    input round_t [NUM_TILES-1:0] layout_link_measure_round_i,
    input link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_link_later_i,

    // Consumption of the raw ring
    input  round_t [NUM_TILES-1:0] build_link_released_round_i,
    input  round_t [NUM_TILES-1:0] sched_link_released_round_i,
    output logic   [NUM_TILES-1:0] link_sched_abort_o,
    output round_t [NUM_TILES-1:0] link_sched_abort_round_o,

    // Raw log writes, one port per tile bank
    output logic [NUM_TILES-1:0]                  link_store_write_valid_o,
    input  logic [NUM_TILES-1:0]                  store_link_write_ready_i,
    output logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] link_store_write_addr_o,
    output logic [NUM_TILES-1:0][     WORD_W-1:0] link_store_write_data_o,

    // Raw slot states for the builder
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_valid_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_erased_o,
    output logic [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_held_o,
    output round_t [NUM_TILES-1:0] link_build_released_round_o,

    // Counter events
    output logic link_health_pkt_good_o,
    output logic link_health_pkt_crc_o,
    output logic link_health_pkt_stray_o,
    output logic link_health_pkt_duplicate_o,
    output logic link_health_pkt_late_o,
    output logic link_health_replay_request_o,
    output logic link_health_replay_drop_o,
    output logic link_health_round_erased_o
);

  localparam int unsigned PoolEntries = 8;
  localparam int unsigned EntryW = $clog2(PoolEntries);
  localparam int unsigned BeatW = $clog2(PKT_BEATS);

  // Framing and beats
  logic take_first;
  logic [EntryW-1:0] alloc_entry;
  logic [EntryW:0] free_count;
  logic beat_valid;
  logic beat_first;
  logic beat_end;
  logic [BeatW-1:0] beat_index;
  logic [EntryW-1:0] beat_entry;
  logic [SYN_DATA_W-1:0] beat_data;
  round_t beat_round;
  logic [7:0] beat_late;
  logic [3:0] beat_ahead;
  logic end_valid;
  logic end_has_header;
  logic end_good;
  logic [EntryW-1:0] end_entry;

  // Header checks and verdict
  logic check_stall;
  logic verdict_fire;
  logic verdict_keep;
  tile_t verdict_tile;
  logic [SLOT_W-1:0] verdict_slot;
  logic reserve;
  tile_t reserve_tile;
  logic [SLOT_W-1:0] reserve_slot;
  logic unreserve;
  logic unreserve_erase;
  logic timer_anchor;
  logic timer_anchor_window;
  round_t timer_anchor_round;
  logic check_abort;
  tile_t check_abort_tile;
  round_t check_abort_round;

  // Raw log writes
  logic [NUM_TILES-1:0] written;
  logic [NUM_TILES-1:0][SLOT_W-1:0] written_slot;

  // Timer and replay
  round_t timer_round;
  logic timer_tick;
  logic timer_running;
  round_t [NUM_TILES-1:0] released;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_held;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erased;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erasing;
  logic [NUM_TILES-1:0] replay_abort;
  round_t [NUM_TILES-1:0] replay_abort_round;

  // ---------------------------------------------------------------------------
  // Framing, beats and CRC
  // ---------------------------------------------------------------------------

  psc_link_frame #(
      .POOL_ENTRIES(PoolEntries)
  ) u_frame (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .init_done_i                 (init_done_i),
      .syn_tvalid_i                (syn_tvalid_i),
      .syn_tready_o                (syn_tready_o),
      .syn_tdata_i                 (syn_tdata_i),
      .syn_tlast_i                 (syn_tlast_i),
      .timer_frame_round_i         (timer_round),
      .csr_frame_deadline_i        (csr_link_replay_deadline_i),
      .csr_frame_ahead_rounds_i    (csr_link_ahead_rounds_i),
      .check_frame_stall_i         (check_stall),
      .frame_buffer_alloc_o        (take_first),
      .buffer_frame_alloc_entry_i  (alloc_entry),
      .buffer_frame_free_count_i   (free_count),
      .frame_beat_valid_o          (beat_valid),
      .frame_beat_first_o          (beat_first),
      .frame_beat_end_o            (beat_end),
      .frame_beat_index_o          (beat_index),
      .frame_beat_entry_o          (beat_entry),
      .frame_beat_data_o           (beat_data),
      .frame_beat_round_o          (beat_round),
      .frame_beat_late_o           (beat_late),
      .frame_beat_ahead_o          (beat_ahead),
      .frame_check_end_valid_o     (end_valid),
      .frame_check_end_has_header_o(end_has_header),
      .frame_check_end_good_o      (end_good),
      .frame_buffer_end_entry_o    (end_entry),
      .check_frame_end_pop_i       (verdict_fire)
  );

  // ---------------------------------------------------------------------------
  // Packet buffers and raw log writers
  // ---------------------------------------------------------------------------

  psc_link_buffer #(
      .ENTRIES(PoolEntries)
  ) u_link_buffer (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .rx_buffer_alloc_i           (take_first),
      .buffer_rx_alloc_entry_o     (alloc_entry),
      .buffer_rx_free_count_o      (free_count),
      .rx_buffer_fill_i            (beat_valid),
      .rx_buffer_fill_entry_i      (beat_entry),
      .rx_buffer_fill_beat_i       (beat_index),
      .rx_buffer_fill_data_i       (beat_data),
      .rx_buffer_verdict_i         (verdict_fire),
      .rx_buffer_keep_i            (verdict_keep),
      .rx_buffer_entry_i           (end_entry),
      .rx_buffer_tile_i            (verdict_tile),
      .rx_buffer_slot_i            (verdict_slot),
      .link_store_write_valid_o    (link_store_write_valid_o),
      .store_link_write_ready_i    (store_link_write_ready_i),
      .link_store_write_addr_o     (link_store_write_addr_o),
      .link_store_write_data_o     (link_store_write_data_o),
      .buffer_replay_written_o     (written),
      .buffer_replay_written_slot_o(written_slot)
  );

  // ---------------------------------------------------------------------------
  // Header checks and verdict
  // ---------------------------------------------------------------------------

  psc_link_check u_check (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .frame_check_beat_valid_i      (beat_valid),
      .frame_check_beat_first_i      (beat_first),
      .frame_check_beat_end_i        (beat_end),
      .frame_check_beat_header_i     (beat_data[PKT_HEADER_W-1:0]),
      .frame_check_beat_round_i      (beat_round),
      .frame_check_beat_late_i       (beat_late),
      .frame_check_beat_ahead_i      (beat_ahead),
      .timer_check_round_i           (timer_round),
      .csr_check_deadline_i          (csr_link_replay_deadline_i),
      .layout_check_live_i           (layout_link_live_i),
      .layout_check_alloc_round_i    (layout_link_alloc_round_i),
      .layout_check_measure_valid_i  (layout_link_measure_valid_i),
      .layout_check_measure_round_i  (layout_link_measure_round_i),
      .layout_check_later_i          (layout_link_later_i),
      .replay_check_released_i       (released),
      .replay_check_held_i           (slot_held),
      .replay_check_erased_i         (slot_erased),
      .replay_check_erasing_i        (slot_erasing),
      .frame_check_end_valid_i       (end_valid),
      .frame_check_end_has_header_i  (end_has_header),
      .frame_check_end_good_i        (end_good),
      .check_frame_end_pop_o         (verdict_fire),
      .check_frame_stall_o           (check_stall),
      .check_buffer_keep_o           (verdict_keep),
      .check_verdict_tile_o          (verdict_tile),
      .check_verdict_slot_o          (verdict_slot),
      .check_replay_reserve_o        (reserve),
      .check_replay_reserve_tile_o   (reserve_tile),
      .check_replay_reserve_slot_o   (reserve_slot),
      .check_replay_unreserve_o      (unreserve),
      .check_replay_unreserve_erase_o(unreserve_erase),
      .check_timer_anchor_o          (timer_anchor),
      .check_timer_anchor_window_o   (timer_anchor_window),
      .check_timer_anchor_round_o    (timer_anchor_round),
      .check_sched_abort_o           (check_abort),
      .check_sched_abort_tile_o      (check_abort_tile),
      .check_sched_abort_round_o     (check_abort_round),
      .check_health_pkt_good_o       (link_health_pkt_good_o),
      .check_health_pkt_crc_o        (link_health_pkt_crc_o),
      .check_health_pkt_stray_o      (link_health_pkt_stray_o),
      .check_health_pkt_duplicate_o  (link_health_pkt_duplicate_o),
      .check_health_pkt_late_o       (link_health_pkt_late_o)
  );

  // ---------------------------------------------------------------------------
  // Timer, slot states and replay
  // ---------------------------------------------------------------------------

  psc_round_timer u_round_timer (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .init_done_i               (init_done_i),
      .csr_timer_start_i         (csr_link_start_i),
      .csr_timer_period_i        (csr_link_round_period_i),
      .link_timer_anchor_i       (timer_anchor),
      .link_timer_anchor_window_i(timer_anchor_window),
      .link_timer_anchor_round_i (timer_anchor_round),
      .timer_link_round_o        (timer_round),
      .timer_link_tick_o         (timer_tick),
      .timer_link_running_o      (timer_running)
  );

  psc_link_replay #(
      .QUEUE_DEPTH(REPLAY_QUEUE_DEPTH)
  ) u_link_replay (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .timer_replay_round_i         (timer_round),
      .timer_replay_tick_i          (timer_tick),
      .csr_replay_miss_rounds_i     (csr_link_miss_rounds_i),
      .csr_replay_retry_rounds_i    (csr_link_retry_rounds_i),
      .csr_replay_deadline_i        (csr_link_replay_deadline_i),
      .layout_replay_live_i         (layout_link_live_i),
      .layout_replay_alloc_round_i  (layout_link_alloc_round_i),
      .layout_replay_measure_valid_i(layout_link_measure_valid_i),
      .layout_replay_measure_round_i(layout_link_measure_round_i),
      .layout_replay_later_i        (layout_link_later_i),
      .build_replay_released_i      (build_link_released_round_i),
      .sched_replay_released_i      (sched_link_released_round_i),
      .replay_link_released_o       (released),
      .replay_link_held_o           (slot_held),
      .replay_link_erased_o         (slot_erased),
      .replay_link_erasing_o        (slot_erasing),
      .replay_build_valid_o         (link_build_valid_o),
      .link_replay_reserve_i        (reserve),
      .link_replay_reserve_tile_i   (reserve_tile),
      .link_replay_reserve_slot_i   (reserve_slot),
      .link_replay_unreserve_i      (unreserve),
      .link_replay_unreserve_erase_i(unreserve_erase),
      .link_replay_unreserve_tile_i (verdict_tile),
      .link_replay_unreserve_slot_i (verdict_slot),
      .link_replay_written_i        (written),
      .link_replay_written_slot_i   (written_slot),
      .replay_link_abort_o          (replay_abort),
      .replay_link_abort_round_o    (replay_abort_round),
      .replay_tvalid_o              (replay_tvalid_o),
      .replay_tready_i              (replay_tready_i),
      .replay_tdata_o               (replay_tdata_o),
      .replay_health_request_o      (link_health_replay_request_o),
      .replay_health_drop_o         (link_health_replay_drop_o),
      .replay_health_erased_o       (link_health_round_erased_o)
  );

  assign link_build_erased_o = slot_erased;
  assign link_build_held_o = slot_held;
  assign link_build_released_round_o = released;
  assign link_round_o = timer_round;
  assign link_round_tick_o = timer_tick;
  assign link_running_o = timer_running;

  // Abort the oldest window of a tile whose packet or erasure waits for a slot
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      if (check_abort && (check_abort_tile == tile_t'(t))) begin
        link_sched_abort_o[t] = 1'b1;
        link_sched_abort_round_o[t] = check_abort_round;
      end else begin
        link_sched_abort_o[t] = replay_abort[t];
        link_sched_abort_round_o[t] = replay_abort_round[t];
      end
    end
  end

endmodule
