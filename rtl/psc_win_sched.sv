// Window scheduler

module psc_win_sched
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Timer and registers
    input round_t       link_sched_round_i,
    input logic   [7:0] csr_sched_soft_deadline_i,
    input logic   [7:0] csr_sched_hard_deadline_i,
    input logic   [7:0] csr_sched_replay_deadline_i,

    // Built rounds and the builder's release points
    input logic         [NUM_TILES-1:0] build_sched_built_valid_i,
    input built_round_t [NUM_TILES-1:0] build_sched_built_i,
    input round_t       [NUM_TILES-1:0] build_sched_released_round_i,

    // Readout round of the tile's open or next patch, once its MEASURE is accepted
    input logic   [NUM_TILES-1:0] layout_sched_measure_valid_i,
    input round_t [NUM_TILES-1:0] layout_sched_measure_round_i,

    // Tile decoders, decoder t serves tile t
    output logic      [NUM_TILES-1:0] sched_dec_job_valid_o,
    input  logic      [NUM_TILES-1:0] sched_dec_job_ready_i,
    output dec_job_t  [NUM_TILES-1:0] sched_dec_job_o,
    output logic      [NUM_TILES-1:0] sched_dec_abort_o,
    input  logic      [NUM_TILES-1:0] dec_sched_done_valid_i,
    output logic      [NUM_TILES-1:0] sched_dec_done_ready_o,
    input  dec_done_t [NUM_TILES-1:0] dec_sched_done_i,

    // Link receiver
    output round_t [NUM_TILES-1:0] sched_link_released_round_o,
    input  logic   [NUM_TILES-1:0] link_sched_abort_i,
    input  round_t [NUM_TILES-1:0] link_sched_abort_round_i,

    // Windows that ended without a commit record, to the frame unit
    output logic        sched_frame_end_valid_o,
    input  logic        frame_sched_end_ready_i,
    output window_end_t sched_frame_end_o,

    // Health
    output logic          [NUM_LATE_SOURCES-1:0] sched_health_late_o,
    output logic                                 sched_health_window_done_o,
    output logic                                 sched_health_window_late_o,
    output logic                                 sched_health_window_abort_o,
    output logic                                 sched_health_window_restart_o,
    output logic                                 sched_health_fault_valid_o,
    input  logic                                 health_sched_fault_ready_i,
    output fault_record_t                        sched_health_fault_o
);

  // Windows queued per tile. The link receiver never overwrites a round after the release point,
  // so the built rounds stay within RING_SLOTS - 2 rounds of the oldest window's first round, and
  // the first rounds of one tile's windows are at least 2 rounds apart: at most 31 windows. The
  // checker asserts that a window due for the queue always finds room.
  localparam int unsigned WindowSlots = 32;
  localparam int unsigned LateEventsW = $clog2(WindowSlots + 2);

  localparam int unsigned FaultDepth = 4;
  localparam int unsigned EndDepth = 4;
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);
  localparam int unsigned EndCountW = $clog2(EndDepth + 1);
  localparam int unsigned DoneCountW = $clog2(NUM_TILES + 1);
  localparam int unsigned LateCountW = $clog2(NUM_TILES * (WindowSlots + 1) + 1);
  localparam int unsigned PendingW = 10;
  localparam int unsigned FaultW = $bits(fault_record_t);
  localparam int unsigned EndW = $bits(window_end_t);

  typedef logic [LAYER_COUNT_W-1:0] layers_t;

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------

  // Take the register values in force at each round boundary
  round_t round_q;
  logic [7:0] soft_field_q;
  logic [7:0] hard_field_q;
  logic [8:0] hard_floor_q;
  logic [7:0] replay_deadline;

  assign replay_deadline = (csr_sched_replay_deadline_i == '0) ? 8'd1 : csr_sched_replay_deadline_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
      soft_field_q <= '0;
      hard_field_q <= '0;
      hard_floor_q <= 9'(REPLAY_DEADLINE_RESET) + 9'd2;
    end else begin
      round_q <= link_sched_round_i;
      if (link_sched_round_i != round_q) begin
        soft_field_q <= csr_sched_soft_deadline_i;
        hard_field_q <= csr_sched_hard_deadline_i;
        hard_floor_q <= 9'(replay_deadline) + 9'd2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------

  logic [NUM_TILES-1:0] done_accept;
  logic [NUM_TILES-1:0] retire_request;
  logic [NUM_TILES-1:0] retire_grant;
  round_t [NUM_TILES-1:0] head_first_round;
  layers_t [NUM_TILES-1:0] head_commit_layers;
  logic [NUM_TILES-1:0] head_final;
  logic [NUM_TILES-1:0] tile_late;
  logic [NUM_TILES-1:0][LateEventsW-1:0] tile_late_events;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    psc_sched_tile #(
        .TILE (tile_t'(t)),
        .SLOTS(WindowSlots)
    ) u_tile (
        .clk_i                          (clk_i),
        .rst_ni                         (rst_ni),
        .link_sched_round_i             (link_sched_round_i),
        .sched_soft_field_i             (soft_field_q),
        .sched_hard_field_i             (hard_field_q),
        .sched_hard_floor_i             (hard_floor_q),
        .build_sched_built_valid_i      (build_sched_built_valid_i[t]),
        .build_sched_built_i            (build_sched_built_i[t]),
        .build_sched_released_round_i   (build_sched_released_round_i[t]),
        .layout_sched_measure_valid_i   (layout_sched_measure_valid_i[t]),
        .layout_sched_measure_round_i   (layout_sched_measure_round_i[t]),
        .sched_dec_job_valid_o          (sched_dec_job_valid_o[t]),
        .sched_dec_job_ready_i          (sched_dec_job_ready_i[t]),
        .sched_dec_job_o                (sched_dec_job_o[t]),
        .sched_dec_abort_o              (sched_dec_abort_o[t]),
        .sched_tile_done_accept_i       (done_accept[t]),
        .sched_tile_done_status_i       (dec_sched_done_i[t].status),
        .tile_sched_retire_o            (retire_request[t]),
        .sched_tile_retire_i            (retire_grant[t]),
        .tile_sched_head_first_round_o  (head_first_round[t]),
        .tile_sched_head_commit_layers_o(head_commit_layers[t]),
        .tile_sched_head_final_o        (head_final[t]),
        .sched_link_released_round_o    (sched_link_released_round_o[t]),
        .link_sched_abort_i             (link_sched_abort_i[t]),
        .link_sched_abort_round_i       (link_sched_abort_round_i[t]),
        .tile_sched_late_o              (tile_late[t]),
        .tile_sched_late_events_o       (tile_late_events[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Done
  // ---------------------------------------------------------------------------

  // Commits are taken at once; restarts, aborts and windows retired here one per cycle, with room
  // for their records
  logic [NUM_TILES-1:0] done_ok;
  logic [NUM_TILES-1:0] done_other;
  logic [NUM_TILES-1:0] record_request;
  logic [FaultCountW-1:0] fault_count;
  logic [EndCountW-1:0] end_count;
  logic record_room;
  logic record_row;
  tile_t grant_pointer_q;
  logic grant_valid;
  tile_t grant_tile;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_done
    assign done_ok[t] = dec_sched_done_valid_i[t] && (dec_sched_done_i[t].status == DEC_OK);
    assign done_other[t] = dec_sched_done_valid_i[t] && (dec_sched_done_i[t].status != DEC_OK);
  end

  // A tile retires a window only with no window in flight, so never with a done waiting
  assign record_request = done_other | retire_request;

  // Pick the first waiting tile from the round-robin pointer
  always_comb begin
    grant_valid = 1'b0;
    grant_tile  = grant_pointer_q;
    for (int offset = NUM_TILES - 1; offset >= 0; offset--) begin
      tile_t candidate;
      candidate = grant_pointer_q + tile_t'(offset);
      if (record_request[candidate]) begin
        grant_valid = record_room && !record_row;
        grant_tile  = candidate;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_pointer_q <= '0;
    end else if (grant_valid) begin
      grant_pointer_q <= grant_tile + tile_t'(1);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      logic granted;
      granted = grant_valid && (grant_tile == tile_t'(t));
      sched_dec_done_ready_o[t] = done_ok[t] || (granted && done_other[t]);
      retire_grant[t] = granted && !done_other[t];
    end
  end

  assign done_accept = dec_sched_done_valid_i & sched_dec_done_ready_o;

  // Record stage: the restarted or ended window, an abort for a window retired here
  logic record_valid_q;
  tile_t record_tile_q;
  dec_status_e record_status_q;
  round_t record_first_round_q;
  layers_t record_commit_layers_q;
  logic record_final_q;
  logic record_restart;
  logic record_abort;
  logic row_abort_q;
  logic window_abort;
  logic fault_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_tile_q <= '0;
      record_status_q <= DEC_OK;
      record_first_round_q <= '0;
      record_commit_layers_q <= '0;
      record_final_q <= 1'b0;
    end else begin
      record_valid_q <= grant_valid;
      if (grant_valid) begin
        record_tile_q <= grant_tile;
        record_status_q <= done_other[grant_tile] ? dec_sched_done_i[grant_tile].status :
            DEC_ABORTED;
        record_first_round_q <= head_first_round[grant_tile];
        record_commit_layers_q <= head_commit_layers[grant_tile];
        record_final_q <= head_final[grant_tile];
      end
    end
  end

  assign record_restart = record_valid_q && (record_status_q == DEC_TABLE_UNCORRECTABLE);
  assign record_row = record_valid_q && (record_status_q == DEC_ROW_UNCORRECTABLE);
  assign record_abort = record_valid_q && (record_status_q == DEC_ABORTED);

  // End a window with a row error as aborted in the next cycle, after its ring fault. The stage
  // keeps the window because nothing is granted while it holds a row error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_abort_q <= 1'b0;
    end else begin
      row_abort_q <= record_row;
    end
  end

  assign window_abort = record_abort || row_abort_q;
  assign fault_push = record_valid_q || row_abort_q;

  // Leave room for the records pushed now and the two of a row error granted now
  assign record_room = (fault_count + FaultCountW'(fault_push) + FaultCountW'(1) <
      FaultCountW'(FaultDepth)) && (end_count + EndCountW'(window_abort) < EndCountW'(EndDepth));

  // ---------------------------------------------------------------------------
  // Fault records and window ends
  // ---------------------------------------------------------------------------

  fault_record_t fault_push_record;
  window_end_t end_push_record;
  logic [FaultW-1:0] fault_word;
  logic [EndW-1:0] end_word;

  always_comb begin
    fault_push_record.tile  = TILE_FIELD_W'(record_tile_q);
    fault_push_record.round = record_first_round_q;
    if (row_abort_q) begin
      fault_push_record.kind = FAULT_WINDOW_ABORT;
    end else begin
      unique case (record_status_q)
        DEC_TABLE_UNCORRECTABLE: fault_push_record.kind = FAULT_ENGINE_UNCORRECTABLE;
        DEC_ROW_UNCORRECTABLE: fault_push_record.kind = FAULT_RING_UNCORRECTABLE;
        default: fault_push_record.kind = FAULT_WINDOW_ABORT;
      endcase
    end
  end

  assign end_push_record = '{
          tile: record_tile_q,
          first_round: record_first_round_q,
          last_round: record_first_round_q + round_t'(record_commit_layers_q) - round_t'(1),
          final_window: record_final_q
      };

  logic fault_empty;
  logic end_empty;

  psc_reg_fifo #(
      .DATA_W(FaultW),
      .DEPTH (FaultDepth)
  ) u_fault_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fault_push),
      .data_i (fault_push_record),
      .pop_i  (sched_health_fault_valid_o && health_sched_fault_ready_i),
      .data_o (fault_word),
      .empty_o(fault_empty),
      .count_o(fault_count)
  );

  psc_reg_fifo #(
      .DATA_W(EndW),
      .DEPTH (EndDepth)
  ) u_end_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (window_abort),
      .data_i (end_push_record),
      .pop_i  (sched_frame_end_valid_o && frame_sched_end_ready_i),
      .data_o (end_word),
      .empty_o(end_empty),
      .count_o(end_count)
  );

  assign sched_health_fault_valid_o = !fault_empty;
  assign sched_frame_end_valid_o = !end_empty;
  assign sched_health_fault_o = fault_record_t'(fault_word);
  assign sched_frame_end_o = window_end_t'(end_word);

  // ---------------------------------------------------------------------------
  // Health
  // ---------------------------------------------------------------------------

  // Queue the commits and late windows of several tiles as single pulses
  logic [DoneCountW-1:0] done_events;
  logic [LateCountW-1:0] late_events;
  logic [  PendingW-1:0] done_pending;
  logic [  PendingW-1:0] late_pending;

  always_comb begin
    done_events = '0;
    late_events = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      done_events = done_events + DoneCountW'(done_ok[t]);
      late_events = late_events + LateCountW'(tile_late_events[t]);
    end
  end

  psc_sched_events #(
      .COUNT_W  (DoneCountW),
      .PENDING_W(PendingW)
  ) u_done_events (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i (done_events),
      .pulse_o  (sched_health_window_done_o),
      .pending_o(done_pending)
  );

  psc_sched_events #(
      .COUNT_W  (LateCountW),
      .PENDING_W(PendingW)
  ) u_late_events (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i (late_events),
      .pulse_o  (sched_health_window_late_o),
      .pending_o(late_pending)
  );

  assign sched_health_window_restart_o = record_restart;
  assign sched_health_window_abort_o = window_abort;

  // Tile windows only; the seam windows' flags stay low
  assign sched_health_late_o = {{(NUM_LATE_SOURCES - NUM_TILES) {1'b0}}, tile_late};

  // Engine cycles go to the health unit from the decoders; variant B differs only in seam windows
  logic unused_inputs;
  logic [NUM_TILES-1:0] unused_cycles;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_unused
    assign unused_cycles[t] = ^{dec_sched_done_i[t].cycles_z, dec_sched_done_i[t].cycles_x};
  end

  assign unused_inputs = ^{SURGERY_EN, unused_cycles, done_pending, late_pending};

endmodule
