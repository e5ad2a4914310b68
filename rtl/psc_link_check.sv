// Header checks and packet verdicts of the link receiver

module psc_link_check
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Header beat from the framing stage
    input logic                      frame_check_beat_valid_i,
    input logic                      frame_check_beat_first_i,
    input logic                      frame_check_beat_end_i,
    input logic   [PKT_HEADER_W-1:0] frame_check_beat_header_i,
    input round_t                    frame_check_beat_round_i,
    input logic   [             7:0] frame_check_beat_late_i,
    input logic   [             3:0] frame_check_beat_ahead_i,

    // Timer and registers
    input round_t       timer_check_round_i,
    input logic   [7:0] csr_check_deadline_i,

    // Live range of each tile
    input logic [NUM_TILES-1:0] layout_check_live_i,
    input round_t [NUM_TILES-1:0] layout_check_alloc_round_i,
    input logic [NUM_TILES-1:0] layout_check_measure_valid_i,
    input round_t [NUM_TILES-1:0] layout_check_measure_round_i,
    input link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_check_later_i,

    // Release points and slot states
    input round_t [NUM_TILES-1:0]                 replay_check_released_i,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0] replay_check_held_i,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0] replay_check_erased_i,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0] replay_check_erasing_i,

    // Head of the packet ends
    input  logic frame_check_end_valid_i,
    input  logic frame_check_end_has_header_i,
    input  logic frame_check_end_good_i,
    output logic check_frame_end_pop_o,

    // Header stages full
    output logic check_frame_stall_o,

    // Verdict of the packet at the head
    output logic               check_buffer_keep_o,
    output tile_t              check_verdict_tile_o,
    output logic  [SLOT_W-1:0] check_verdict_slot_o,

    // Slot reserved by a header, and returned by a failed packet
    output logic               check_replay_reserve_o,
    output tile_t              check_replay_reserve_tile_o,
    output logic  [SLOT_W-1:0] check_replay_reserve_slot_o,
    output logic               check_replay_unreserve_o,
    output logic               check_replay_unreserve_erase_o,

    // Timer anchor
    output logic   check_timer_anchor_o,
    output logic   check_timer_anchor_window_o,
    output round_t check_timer_anchor_round_o,

    // Packet that waits for a slot held by an older round
    output logic   check_sched_abort_o,
    output tile_t  check_sched_abort_tile_o,
    output round_t check_sched_abort_round_o,

    // Counter events
    output logic check_health_pkt_good_o,
    output logic check_health_pkt_crc_o,
    output logic check_health_pkt_stray_o,
    output logic check_health_pkt_duplicate_o,
    output logic check_health_pkt_late_o
);

  localparam int unsigned DiffW = PKT_ROUND_W;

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
    tile_t                tile;
    logic [NUM_TILES-1:0] tile_select;
    logic [SLOT_W-1:0]    slot;
    round_t               round;
    round_t               next_round;
    logic                 header_ok;
    logic                 live_ok;
    logic                 window_ok;
    logic                 past_deadline;
    logic                 replay;
  } candidate_t;

  // Slot and release point of the header in the check
  typedef struct packed {
    logic held;
    logic erased;
    logic released;
    logic blocked;
  } snapshot_t;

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
  snapshot_t [1:0] snap_source;
  snapshot_t snap_d;
  snapshot_t snap_q;
  checked_t checked_d;
  checked_t checked_q;
  logic checked_valid_q;
  logic checked_past_deadline;

  // Verdict
  logic end_header;
  logic end_good;
  logic verdict_fire;
  logic verdict_keep;
  logic verdict_unreserve;
  logic timer_anchor;
  logic pulse_good_q;
  logic pulse_crc_q;
  logic pulse_stray_q;
  logic pulse_duplicate_q;
  logic pulse_late_q;

  // ---------------------------------------------------------------------------
  // Header checks, stage 1: expand the round against the timer
  // ---------------------------------------------------------------------------

  // Reserved header bits are covered by the CRC only
  packet_header_t beat_header;
  logic unused_reserved;

  assign beat_header = packet_header_t'(frame_check_beat_header_i);
  assign unused_reserved = ^{beat_header.reserved_high, beat_header.reserved_low};

  always_comb begin
    logic [DiffW-1:0] difference;
    logic borrow;
    logic [ROUND_W-PKT_ROUND_W-1:0] high;
    {borrow, difference} = {1'b0, beat_header.round} -
        {1'b0, frame_check_beat_round_i[PKT_ROUND_W-1:0]};
    high = frame_check_beat_round_i[ROUND_W-1:PKT_ROUND_W];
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
    header_d.late = frame_check_beat_late_i;
    header_d.ahead = frame_check_beat_ahead_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_q <= 1'b0;
    end else begin
      header_valid_q <= frame_check_beat_valid_i && frame_check_beat_first_i &&
          !frame_check_beat_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_check_beat_valid_i && frame_check_beat_first_i) begin
      header_q <= header_d;
      header_alloc_q <= layout_check_alloc_round_i[header_d.tile];
      header_measure_q <= layout_check_measure_round_i[header_d.tile];
      header_measure_valid_q <= layout_check_measure_valid_i[header_d.tile];
      header_live_q <= layout_check_live_i[header_d.tile];
      header_later_q <= layout_check_later_i[header_d.tile];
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
    candidate_d.tile_select = '0;
    candidate_d.tile_select[header_q.tile] = 1'b1;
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

  // Sample the slot and the release point of one cycle, with the writes at its edge. Both the
  // waiting header and the header in the check are looked up, and the load picks one of them
  // last, which keeps the load off the selects of the wide slot and release muxes. The tile
  // muxes take a one-hot select registered with the header, which keeps the tile decode out of
  // the path ahead of the release subtraction.
  always_comb begin
    for (int source = 0; source < 2; source++) begin
      tile_t tile;
      logic [NUM_TILES-1:0] tile_select;
      logic [SLOT_W-1:0] slot;
      round_t release_point;
      logic slot_held;
      logic slot_erased;
      round_t ahead_of_release;
      logic unreserve_hit;
      tile = (source == 0) ? check_q.tile : candidate_q.tile;
      tile_select = (source == 0) ? check_q.tile_select : candidate_q.tile_select;
      slot = (source == 0) ? check_q.slot : candidate_q.slot;

      // Select the tile's release point and slot state
      release_point = '0;
      slot_held = 1'b0;
      slot_erased = 1'b0;
      for (int t = 0; t < NUM_TILES; t++) begin
        release_point = release_point | (replay_check_released_i[t] & {ROUND_W{tile_select[t]}});
        slot_held = slot_held || (tile_select[t] && replay_check_held_i[t][slot]);
        slot_erased = slot_erased || (tile_select[t] &&
            (replay_check_erased_i[t][slot] || replay_check_erasing_i[t][slot]));
      end

      ahead_of_release =
          round_diff((source == 0) ? check_q.round : candidate_q.round, release_point);
      unreserve_hit = verdict_unreserve && (checked_q.tile == tile) && (checked_q.slot == slot);
      snap_source[source].held = slot_held && !unreserve_hit;
      snap_source[source].erased = slot_erased || (unreserve_hit && checked_past_deadline);
      snap_source[source].released = (ahead_of_release == '0) || ahead_of_release[ROUND_W-1];
      snap_source[source].blocked = !snap_source[source].released &&
          (ahead_of_release > round_t'(RING_SLOTS));
    end
  end

  assign snap_d = check_load ? snap_source[1] : snap_source[0];

  always_ff @(posedge clk_i) begin
    snap_q <= snap_d;
  end

  // Decide in packet check order; a slot held by an older round waits for an abort
  always_comb begin
    logic admissible;
    admissible = check_q.header_ok && check_q.live_ok && check_q.window_ok && !snap_q.released;
    check_blocked = check_valid_q && !checked_valid_q && admissible && snap_q.blocked;
    check_done = check_valid_q && !checked_valid_q && !check_blocked;
    checked_d.tile = check_q.tile;
    checked_d.slot = check_q.slot;
    checked_d.round = check_q.round;
    checked_d.next_round = check_q.next_round;
    checked_d.anchor = check_q.header_ok && check_q.live_ok && !check_q.replay;
    checked_d.anchor_window = check_q.window_ok && !snap_q.released;
    checked_d.reserved = 1'b0;
    if (!check_q.header_ok) begin
      checked_d.verdict = VERDICT_STRAY;
    end else if (!check_q.window_ok) begin
      checked_d.verdict = VERDICT_LATE;
    end else if (!check_q.live_ok) begin
      checked_d.verdict = VERDICT_STRAY;
    end else if (snap_q.released) begin
      checked_d.verdict = VERDICT_LATE;
    end else if (snap_q.held) begin
      checked_d.verdict = VERDICT_DUPLICATE;
    end else if (snap_q.erased || check_q.past_deadline) begin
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
    end else if (verdict_fire && end_header) begin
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
    age = round_diff(timer_check_round_i, checked_q.round);
    checked_past_deadline = !age[ROUND_W-1] &&
        (age >= ROUND_W'((csr_check_deadline_i == '0) ? 8'd1 : csr_check_deadline_i));
  end

  // ---------------------------------------------------------------------------
  // Verdict at the packet's end
  // ---------------------------------------------------------------------------

  assign end_header = frame_check_end_has_header_i;
  assign end_good = frame_check_end_good_i;
  assign verdict_fire = frame_check_end_valid_i && (!end_header || checked_valid_q);
  assign verdict_keep = end_header && end_good && checked_q.reserved;
  assign verdict_unreserve = verdict_fire && end_header && !end_good && checked_q.reserved;
  assign timer_anchor = verdict_fire && end_header && end_good && checked_q.anchor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_good_q <= 1'b0;
      pulse_crc_q <= 1'b0;
      pulse_stray_q <= 1'b0;
      pulse_duplicate_q <= 1'b0;
      pulse_late_q <= 1'b0;
    end else begin
      pulse_good_q <= verdict_keep && verdict_fire;
      pulse_crc_q <= verdict_fire && !end_good;
      pulse_stray_q <= verdict_fire && end_good && (checked_q.verdict == VERDICT_STRAY);
      pulse_duplicate_q <= verdict_fire && end_good && (checked_q.verdict == VERDICT_DUPLICATE);
      pulse_late_q <= verdict_fire && end_good && (checked_q.verdict == VERDICT_LATE);
    end
  end

  assign check_health_pkt_good_o = pulse_good_q;
  assign check_health_pkt_crc_o = pulse_crc_q;
  assign check_health_pkt_stray_o = pulse_stray_q;
  assign check_health_pkt_duplicate_o = pulse_duplicate_q;
  assign check_health_pkt_late_o = pulse_late_q;

  // Hold the stream while a check waits for its slot or both header stages are full
  assign check_frame_stall_o = check_blocked || (candidate_valid_q && check_valid_q);
  assign check_frame_end_pop_o = verdict_fire;
  assign check_buffer_keep_o = verdict_keep;
  assign check_verdict_tile_o = checked_q.tile;
  assign check_verdict_slot_o = checked_q.slot;

  assign check_replay_reserve_o = check_done && checked_d.reserved;
  assign check_replay_reserve_tile_o = check_q.tile;
  assign check_replay_reserve_slot_o = check_q.slot;
  assign check_replay_unreserve_o = verdict_unreserve;
  assign check_replay_unreserve_erase_o = checked_past_deadline;

  assign check_timer_anchor_o = timer_anchor;
  assign check_timer_anchor_window_o = checked_q.anchor_window;
  assign check_timer_anchor_round_o = checked_q.next_round;

  assign check_sched_abort_o = check_blocked;
  assign check_sched_abort_tile_o = check_q.tile;
  assign check_sched_abort_round_o = check_q.round - round_t'(RING_SLOTS);

endmodule
