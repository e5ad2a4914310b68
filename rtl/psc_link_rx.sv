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
  localparam int unsigned EndDepth = 4;
  localparam int unsigned EndAddrW = $clog2(EndDepth);
  localparam int unsigned DiffW = PKT_ROUND_W;

  // Register after a good packet's data and its own CRC
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;

  typedef enum logic [1:0] {
    VERDICT_GOOD      = 2'd0,
    VERDICT_STRAY     = 2'd1,
    VERDICT_LATE      = 2'd2,
    VERDICT_DUPLICATE = 2'd3
  } verdict_e;

  // Header check result, held until the packet's end
  typedef struct packed {
    tile_t             tile;
    logic [SLOT_W-1:0] slot;
    round_t            round;
    round_t            next_round;
    logic              reserved;
    verdict_e          verdict;
    logic              anchor;
    logic              anchor_window;
  } checked_t;

  // Header fields between the checks
  typedef struct packed {
    tile_t                   tile;
    logic                    header_ok;
    packet_kind_e            kind;
    logic                    replay;
    round_t                  round;
    logic signed [DiffW-1:0] distance;
    logic [7:0]              late;
    logic [3:0]              ahead;
  } header_t;

  typedef struct packed {
    tile_t             tile;
    logic [SLOT_W-1:0] slot;
    round_t            round;
    round_t            next_round;
    logic              header_ok;
    logic              live_ok;
    logic              window_ok;
    logic              past_deadline;
    logic              replay;
  } candidate_t;

  // End of a packet, from the CRC pipeline to the verdict
  typedef struct packed {
    logic              has_header;
    logic              good;
    logic [EntryW-1:0] entry;
  } packet_end_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  // Intake
  logic init_done_q;
  logic tready_q;
  logic tready_d;
  logic take;
  logic [BeatW-1:0] beat_index_q;
  logic discard_q;
  logic take_beat;
  logic take_first;
  logic take_end;
  logic take_malformed;

  // Beat stage
  logic beat_valid_q;
  logic beat_first_q;
  logic beat_end_q;
  logic beat_malformed_q;
  logic [BeatW-1:0] beat_index_stage_q;
  logic [EntryW-1:0] beat_entry_q;
  logic [SYN_DATA_W-1:0] beat_data_q;
  round_t beat_round_q;
  logic [7:0] beat_late_q;
  logic [3:0] beat_ahead_q;

  // Packet buffers
  logic [EntryW-1:0] alloc_entry;
  logic [EntryW:0] free_count;

  // CRC pipeline
  logic crc_valid;
  logic [31:0] crc_value;
  logic end1_valid_q;
  logic end1_malformed_q;
  logic end1_has_header_q;
  logic [EntryW-1:0] end1_entry_q;
  logic end2_valid_q;
  logic end2_malformed_q;
  logic end2_has_header_q;
  logic [EntryW-1:0] end2_entry_q;

  // End queue
  packet_end_t [EndDepth-1:0] end_queue_q;
  logic [EndAddrW-1:0] end_write_q;
  logic [EndAddrW-1:0] end_read_q;
  logic [EndAddrW:0] end_count_q;
  logic end_push;
  logic end_pop;
  packet_end_t end_head;
  packet_end_t end_new;

  // Header checks
  logic header_valid_q;
  header_t header_q;
  header_t header_d;
  round_t header_alloc_q;
  round_t header_measure_q;
  logic header_measure_valid_q;
  logic header_live_q;
  link_patch_t [LATER_PATCHES-1:0] header_later_q;
  logic candidate_valid_q;
  candidate_t candidate_q;
  candidate_t candidate_d;
  logic candidate_kind_ok;
  logic check_valid_q;
  candidate_t check_q;
  logic check_load;
  logic check_done;
  logic check_blocked;
  tile_t snap_tile;
  logic [SLOT_W-1:0] snap_slot;
  round_t snap_round;
  logic snap_held_q;
  logic snap_erased_q;
  logic snap_released_q;
  logic snap_blocked_q;
  logic snap_held_d;
  logic snap_erased_d;
  logic snap_released_d;
  logic snap_blocked_d;
  checked_t checked_d;
  checked_t checked_q;
  logic checked_valid_q;
  logic checked_past_deadline;

  // Verdict
  logic verdict_fire;
  logic verdict_keep;
  logic verdict_unreserve;
  logic pulse_good_q;
  logic pulse_crc_q;
  logic pulse_stray_q;
  logic pulse_duplicate_q;
  logic pulse_late_q;

  // Raw log writes
  logic [NUM_TILES-1:0] written;
  logic [NUM_TILES-1:0][SLOT_W-1:0] written_slot;

  // Timer and replay
  round_t timer_round;
  logic timer_tick;
  logic timer_running;
  logic timer_anchor;
  round_t [NUM_TILES-1:0] released;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_held;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erased;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erasing;
  logic [NUM_TILES-1:0] replay_abort;
  round_t [NUM_TILES-1:0] replay_abort_round;

  // ---------------------------------------------------------------------------
  // Intake and framing
  // ---------------------------------------------------------------------------

  assign take = syn_tvalid_i && tready_q;
  assign take_beat = take && !discard_q;
  assign take_first = take_beat && (beat_index_q == '0);
  assign take_end = take_beat && (syn_tlast_i || (beat_index_q == BeatW'(PKT_BEATS - 1)));
  assign take_malformed = take_beat && (syn_tlast_i != (beat_index_q == BeatW'(PKT_BEATS - 1)));

  // Count beats, and drop up to TLAST after a fourth beat without it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      discard_q <= 1'b0;
    end else if (take) begin
      if (discard_q) begin
        discard_q <= !syn_tlast_i;
      end else if (take_end) begin
        beat_index_q <= '0;
        discard_q <= !syn_tlast_i;
      end else begin
        beat_index_q <= beat_index_q + BeatW'(1);
      end
    end
  end

  // Accept a first beat only with a free buffer, and nothing while a check waits
  always_comb begin
    logic next_discard;
    logic next_first;
    logic [EntryW:0] free_next;
    if (take) begin
      next_discard = discard_q ? !syn_tlast_i : (take_end && !syn_tlast_i);
      next_first   = !next_discard && (discard_q || take_end);
    end else begin
      next_discard = discard_q;
      next_first   = !discard_q && (beat_index_q == '0);
    end
    free_next = free_count - ((EntryW + 1)'(take_first));
    tready_d = init_done_q && !check_blocked && !(candidate_valid_q && check_valid_q) &&
        (end_count_q < (EndAddrW + 1)'(EndDepth - 1)) && (!next_first || (free_next != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      tready_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
      tready_q <= tready_d;
    end
  end

  assign syn_tready_o = tready_q;

  // Register the beat with the timer and registers of its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_end_q <= 1'b0;
      beat_malformed_q <= 1'b0;
    end else begin
      beat_valid_q <= take_beat;
      beat_first_q <= take_first;
      beat_end_q <= take_end;
      beat_malformed_q <= take_malformed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat) begin
      beat_data_q <= syn_tdata_i;
      beat_index_stage_q <= beat_index_q;
      beat_entry_q <= take_first ? alloc_entry : beat_entry_q;
      beat_round_q <= timer_round;
      beat_late_q <= (csr_link_replay_deadline_i == '0) ? 8'd1 : csr_link_replay_deadline_i;
      beat_ahead_q <= csr_link_ahead_rounds_i;
    end
  end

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
      .rx_buffer_fill_i            (beat_valid_q),
      .rx_buffer_fill_entry_i      (beat_entry_q),
      .rx_buffer_fill_beat_i       (beat_index_stage_q),
      .rx_buffer_fill_data_i       (beat_data_q),
      .rx_buffer_verdict_i         (verdict_fire),
      .rx_buffer_keep_i            (verdict_keep),
      .rx_buffer_entry_i           (end_head.entry),
      .rx_buffer_tile_i            (checked_q.tile),
      .rx_buffer_slot_i            (checked_q.slot),
      .link_store_write_valid_o    (link_store_write_valid_o),
      .store_link_write_ready_i    (store_link_write_ready_i),
      .link_store_write_addr_o     (link_store_write_addr_o),
      .link_store_write_data_o     (link_store_write_data_o),
      .buffer_replay_written_o     (written),
      .buffer_replay_written_slot_o(written_slot)
  );

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------

  psc_crc32 #(
      .DATA_W(SYN_DATA_W)
  ) u_crc32 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_q),
      .beat_first_i(beat_first_q),
      .beat_data_i (beat_data_q),
      .crc_valid_o (crc_valid),
      .crc_o       (crc_value)
  );

  // Carry the packet end alongside the CRC register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end1_valid_q <= 1'b0;
      end2_valid_q <= 1'b0;
    end else begin
      end1_valid_q <= beat_valid_q && beat_end_q;
      end2_valid_q <= end1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_end_q) begin
      end1_malformed_q <= beat_malformed_q;
      end1_has_header_q <= !beat_first_q;
      end1_entry_q <= beat_entry_q;
    end
    if (end1_valid_q) begin
      end2_malformed_q <= end1_malformed_q;
      end2_has_header_q <= end1_has_header_q;
      end2_entry_q <= end1_entry_q;
    end
  end

  // Queue the ends in packet order
  always_comb begin
    end_new.has_header = end2_has_header_q;
    end_new.good = !end2_malformed_q && crc_valid && (crc_value == CrcResidue);
    end_new.entry = end2_entry_q;
  end

  assign end_push = end2_valid_q;
  assign end_head = end_queue_q[end_read_q];
  assign end_pop  = verdict_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_write_q <= '0;
      end_read_q  <= '0;
      end_count_q <= '0;
    end else begin
      if (end_push) begin
        end_write_q <= end_write_q + EndAddrW'(1);
      end
      if (end_pop) begin
        end_read_q <= end_read_q + EndAddrW'(1);
      end
      if (end_push && !end_pop) begin
        end_count_q <= end_count_q + (EndAddrW + 1)'(1);
      end else if (end_pop && !end_push) begin
        end_count_q <= end_count_q - (EndAddrW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_push) begin
      end_queue_q[end_write_q] <= end_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Header checks, stage 1: expand the round against the timer
  // ---------------------------------------------------------------------------

  // Reserved header bits are covered by the CRC only
  packet_header_t beat_header;
  logic unused_reserved;

  assign beat_header = packet_header_t'(beat_data_q[PKT_HEADER_W-1:0]);
  assign unused_reserved = ^{beat_header.reserved_high, beat_header.reserved_low};

  always_comb begin
    logic [DiffW-1:0] difference;
    logic borrow;
    logic [ROUND_W-PKT_ROUND_W-1:0] high;
    {borrow, difference} = {1'b0, beat_header.round} - {1'b0, beat_round_q[PKT_ROUND_W-1:0]};
    high = beat_round_q[ROUND_W-1:PKT_ROUND_W];
    if (!difference[DiffW-1] && borrow) begin
      high = high + 1'b1;
    end else if (difference[DiffW-1] && !borrow) begin
      high = high - 1'b1;
    end
    header_d.tile = tile_t'(beat_header.tile);
    header_d.header_ok = (beat_header.tile < TILE_FIELD_W'(NUM_TILES)) &&
        ((beat_header.kind == PKT_SYNDROME) || (beat_header.kind == PKT_READOUT));
    header_d.kind = beat_header.kind;
    header_d.replay = beat_header.replay;
    header_d.round = {high, beat_header.round};
    header_d.distance = difference;
    header_d.late = beat_late_q;
    header_d.ahead = beat_ahead_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_q <= 1'b0;
    end else begin
      header_valid_q <= beat_valid_q && beat_first_q && !beat_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_first_q) begin
      header_q <= header_d;
      header_alloc_q <= layout_link_alloc_round_i[header_d.tile];
      header_measure_q <= layout_link_measure_round_i[header_d.tile];
      header_measure_valid_q <= layout_link_measure_valid_i[header_d.tile];
      header_live_q <= layout_link_live_i[header_d.tile];
      header_later_q <= layout_link_later_i[header_d.tile];
    end
  end

  // ---------------------------------------------------------------------------
  // Header checks, stage 2: live range, kind and receive window
  // ---------------------------------------------------------------------------

  // Accept the first patch and every patch queued behind it, which never overlap
  always_comb begin
    round_t since_alloc;
    round_t until_measure;
    logic   first_live;
    logic   readout_round;
    logic   later_live;
    since_alloc = header_q.round - header_alloc_q;
    until_measure = header_measure_q - header_q.round;
    first_live = header_live_q && !since_alloc[ROUND_W-1] &&
        (!header_measure_valid_q || !until_measure[ROUND_W-1]);
    readout_round = first_live && header_measure_valid_q && (until_measure == '0);
    later_live = 1'b0;
    for (int p = 0; p < LATER_PATCHES; p++) begin
      round_t since_later;
      round_t until_later;
      logic   in_later;
      since_later = header_q.round - header_later_q[p].alloc_round;
      until_later = header_later_q[p].measure_round - header_q.round;
      in_later = header_later_q[p].valid && !since_later[ROUND_W-1] &&
          (!header_later_q[p].measure_valid || !until_later[ROUND_W-1]);
      later_live = later_live || in_later;
      readout_round = readout_round ||
          (in_later && header_later_q[p].measure_valid && (until_later == '0));
    end
    candidate_kind_ok = (header_q.kind == PKT_READOUT) == readout_round;
    candidate_d.tile = header_q.tile;
    candidate_d.slot = header_q.round[SLOT_W-1:0];
    candidate_d.round = header_q.round;
    candidate_d.next_round = header_q.round + ROUND_W'(1);
    candidate_d.header_ok = header_q.header_ok;
    candidate_d.live_ok = (first_live || later_live) && candidate_kind_ok;
    candidate_d.window_ok = (header_q.distance >= -$signed({8'd0, header_q.late})) &&
        (header_q.distance <= $signed({12'd0, header_q.ahead}));
    candidate_d.past_deadline = (header_q.distance <= -$signed({8'd0, header_q.late}));
    candidate_d.replay = header_q.replay;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
    end else if (header_valid_q) begin
      candidate_valid_q <= 1'b1;
    end else if (check_load) begin
      candidate_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_valid_q) begin
      candidate_q <= candidate_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Header checks, stage 3: release point and slot, then reserve
  // ---------------------------------------------------------------------------

  // Check a packet only after the verdict of the one before it
  assign check_load = candidate_valid_q && (!check_valid_q || check_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else if (check_load) begin
      check_valid_q <= 1'b1;
    end else if (check_done) begin
      check_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_load) begin
      check_q <= candidate_q;
    end
  end

  // Sample the slot and the release point of one cycle, with the writes at its edge
  assign snap_tile  = check_load ? candidate_q.tile : check_q.tile;
  assign snap_slot  = check_load ? candidate_q.slot : check_q.slot;
  assign snap_round = check_load ? candidate_q.round : check_q.round;

  always_comb begin
    round_t ahead_of_release;
    logic   unreserve_hit;
    ahead_of_release = snap_round - released[snap_tile];
    unreserve_hit = verdict_unreserve && (checked_q.tile == snap_tile) &&
        (checked_q.slot == snap_slot);
    snap_held_d = slot_held[snap_tile][snap_slot] && !unreserve_hit;
    snap_erased_d = slot_erased[snap_tile][snap_slot] ||
        slot_erasing[snap_tile][snap_slot] ||
        (unreserve_hit && checked_past_deadline);
    snap_released_d = (ahead_of_release == '0) || ahead_of_release[ROUND_W-1];
    snap_blocked_d = !snap_released_d && (ahead_of_release > round_t'(RING_SLOTS));
  end

  always_ff @(posedge clk_i) begin
    snap_held_q <= snap_held_d;
    snap_erased_q <= snap_erased_d;
    snap_released_q <= snap_released_d;
    snap_blocked_q <= snap_blocked_d;
  end

  // Decide in packet check order; a slot held by an older round waits for an abort
  always_comb begin
    logic admissible;
    admissible = check_q.header_ok && check_q.live_ok && check_q.window_ok && !snap_released_q;
    check_blocked = check_valid_q && !checked_valid_q && admissible && snap_blocked_q;
    check_done = check_valid_q && !checked_valid_q && !check_blocked;
    checked_d.tile = check_q.tile;
    checked_d.slot = check_q.slot;
    checked_d.round = check_q.round;
    checked_d.next_round = check_q.next_round;
    checked_d.anchor = check_q.header_ok && check_q.live_ok && !check_q.replay;
    checked_d.anchor_window = check_q.window_ok && !snap_released_q;
    checked_d.reserved = 1'b0;
    if (!check_q.header_ok) begin
      checked_d.verdict = VERDICT_STRAY;
    end else if (!check_q.window_ok) begin
      checked_d.verdict = VERDICT_LATE;
    end else if (!check_q.live_ok) begin
      checked_d.verdict = VERDICT_STRAY;
    end else if (snap_released_q) begin
      checked_d.verdict = VERDICT_LATE;
    end else if (snap_held_q) begin
      checked_d.verdict = VERDICT_DUPLICATE;
    end else if (snap_erased_q || check_q.past_deadline) begin
      checked_d.verdict = VERDICT_LATE;
    end else begin
      checked_d.verdict  = VERDICT_GOOD;
      checked_d.reserved = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_valid_q <= 1'b0;
    end else if (check_done) begin
      checked_valid_q <= 1'b1;
    end else if (verdict_fire && end_head.has_header) begin
      checked_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_done) begin
      checked_q <= checked_d;
    end
  end

  // Test whether a bad CRC comes at or after the deadline
  always_comb begin
    round_t age;
    age = timer_round - checked_q.round;
    checked_past_deadline = !age[ROUND_W-1] &&
        (age >= ROUND_W'((csr_link_replay_deadline_i == '0) ? 8'd1 : csr_link_replay_deadline_i));
  end

  // ---------------------------------------------------------------------------
  // Verdict at the packet's end
  // ---------------------------------------------------------------------------

  assign verdict_fire = (end_count_q != '0) && (!end_head.has_header || checked_valid_q);
  assign verdict_keep = end_head.has_header && end_head.good && checked_q.reserved;
  assign verdict_unreserve = verdict_fire && end_head.has_header && !end_head.good &&
      checked_q.reserved;
  assign timer_anchor = verdict_fire && end_head.has_header && end_head.good && checked_q.anchor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_good_q <= 1'b0;
      pulse_crc_q <= 1'b0;
      pulse_stray_q <= 1'b0;
      pulse_duplicate_q <= 1'b0;
      pulse_late_q <= 1'b0;
    end else begin
      pulse_good_q <= verdict_keep && verdict_fire;
      pulse_crc_q <= verdict_fire && !end_head.good;
      pulse_stray_q <= verdict_fire && end_head.good && (checked_q.verdict == VERDICT_STRAY);
      pulse_duplicate_q <= verdict_fire && end_head.good &&
          (checked_q.verdict == VERDICT_DUPLICATE);
      pulse_late_q <= verdict_fire && end_head.good && (checked_q.verdict == VERDICT_LATE);
    end
  end

  assign link_health_pkt_good_o = pulse_good_q;
  assign link_health_pkt_crc_o = pulse_crc_q;
  assign link_health_pkt_stray_o = pulse_stray_q;
  assign link_health_pkt_duplicate_o = pulse_duplicate_q;
  assign link_health_pkt_late_o = pulse_late_q;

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
      .link_timer_anchor_window_i(checked_q.anchor_window),
      .link_timer_anchor_round_i (checked_q.next_round),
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
      .link_replay_reserve_i        (check_done && checked_d.reserved),
      .link_replay_reserve_tile_i   (check_q.tile),
      .link_replay_reserve_slot_i   (check_q.slot),
      .link_replay_unreserve_i      (verdict_unreserve),
      .link_replay_unreserve_erase_i(checked_past_deadline),
      .link_replay_unreserve_tile_i (checked_q.tile),
      .link_replay_unreserve_slot_i (checked_q.slot),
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
      if (check_blocked && (check_q.tile == tile_t'(t))) begin
        link_sched_abort_o[t] = 1'b1;
        link_sched_abort_round_o[t] = check_q.round - round_t'(RING_SLOTS);
      end else begin
        link_sched_abort_o[t] = replay_abort[t];
        link_sched_abort_round_o[t] = replay_abort_round[t];
      end
    end
  end

endmodule
