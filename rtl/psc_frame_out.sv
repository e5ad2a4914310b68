// Frame and outcome unit

module psc_frame_out
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Result slots and checked commands of the command controller
    output logic                           frame_cmd_slot_free_o,
    output logic      [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input  logic                           cmd_frame_slot_take_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input  logic                           cmd_frame_valid_i,
    input  cmd_word_t                      cmd_frame_cmd_i,
    input  logic                           cmd_frame_accept_i,
    input  error_e                         cmd_frame_error_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_i,

    // Commit records of the tile decoders
    input  logic        [NUM_TILES-1:0] dec_frame_commit_valid_i,
    output logic        [NUM_TILES-1:0] frame_dec_commit_ready_o,
    input  commit_rec_t [NUM_TILES-1:0] dec_frame_commit_i,

    // Windows that ended without a commit record
    input  logic        sched_frame_end_valid_i,
    output logic        frame_sched_end_ready_o,
    input  window_end_t sched_frame_end_i,

    // Raw parity events of the builder
    input  logic       build_frame_event_valid_i,
    output logic       frame_build_event_ready_o,
    input  raw_event_t build_frame_event_i,

    // Result stream
    output logic                res_tvalid_o,
    input  logic                res_tready_i,
    output logic [RESULT_W-1:0] res_tdata_o,

    // Health
    output logic          [NUM_TILES-1:0] frame_health_untrusted_set_o,
    output logic          [NUM_TILES-1:0] frame_health_alloc_o,
    output logic                          frame_health_fault_valid_o,
    input  logic                          health_frame_fault_ready_i,
    output fault_record_t                 frame_health_fault_o
);

  // Start after the initialization sweep
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= init_done_i;
    end
  end

  // Input registers
  logic [NUM_TILES-1:0] commit_take;
  logic [NUM_TILES-1:0] commit_valid_q;
  commit_rec_t [NUM_TILES-1:0] commit_q;
  logic end_take;
  logic end_valid_q;
  window_end_t end_q;
  logic event_take;
  logic event_valid_q;
  raw_event_t event_q;
  logic event_stall;
  logic [NUM_TILES-1:0] outcome_wait;

  // Take every window end and the commit records of a tile whose last outcome is formed; the
  // next window of a tile that waits for its readout outcome belongs to the next patch
  assign frame_dec_commit_ready_o = {NUM_TILES{run_q}} & ~outcome_wait;
  assign commit_take = dec_frame_commit_valid_i & frame_dec_commit_ready_o;
  assign frame_sched_end_ready_o = run_q;
  assign end_take = sched_frame_end_valid_i && frame_sched_end_ready_o;

  // Take every raw event unless its tile already holds a pending one of its kind
  assign frame_build_event_ready_o = run_q && !event_stall;
  assign event_take = build_frame_event_valid_i && frame_build_event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= '0;
      end_valid_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= commit_take;
      end_valid_q <= end_take;
      if (event_take) begin
        event_valid_q <= 1'b1;
      end else if (!event_stall) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_commit_in
    always_ff @(posedge clk_i) begin
      if (commit_take[t]) begin
        commit_q[t] <= dec_frame_commit_i[t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_take) begin
      end_q <= sched_frame_end_i;
    end
    if (event_take) begin
      event_q <= build_frame_event_i;
    end
  end

  // Tile state
  logic [NUM_TILES-1:0] frame_x_q;
  logic [NUM_TILES-1:0] frame_z_q;
  logic [NUM_TILES-1:0] untrusted_q;
  logic [NUM_TILES-1:0] live_q;
  round_t [NUM_TILES-1:0] committed_q;
  logic [NUM_TILES-1:0] final_done_q;
  logic [NUM_TILES-1:0] readout_valid_q;
  logic [NUM_TILES-1:0] readout_parity_q;
  logic [NUM_TILES-1:0] readout_erased_q;
  round_t [NUM_TILES-1:0] readout_round_q;

  // Pending events: one ALLOC that waits for the readout outcome of the last patch, and one
  // READOUT that waits behind the held one, so a tile may run one whole patch ahead
  logic [NUM_TILES-1:0] alloc_pending_q;
  round_t [NUM_TILES-1:0] alloc_round_q;
  logic [NUM_TILES-1:0] readout_pending_q;
  logic [NUM_TILES-1:0] readout_pending_parity_q;
  logic [NUM_TILES-1:0] readout_pending_erased_q;
  round_t [NUM_TILES-1:0] readout_pending_round_q;

  // Route the held raw event; seam events are taken without effect until merges are built
  logic event_alloc;
  logic event_readout;
  logic [NUM_TILES-1:0] event_tile;

  assign event_alloc = event_valid_q && (event_q.kind == RAW_ALLOC);
  assign event_readout = event_valid_q && (event_q.kind == RAW_READOUT);
  assign event_tile = NUM_TILES'(1) << event_q.tile;

  // Stall the port only when a tile runs more than one patch ahead of its outcomes
  assign event_stall = (event_alloc && alloc_pending_q[event_q.tile]) ||
      (event_readout && readout_pending_q[event_q.tile]);

  // Decode the inputs of each tile
  logic [NUM_TILES-1:0] alloc_now;
  logic [NUM_TILES-1:0] alloc_park;
  logic [NUM_TILES-1:0] alloc_resume;
  logic [NUM_TILES-1:0] alloc_hit;
  logic [NUM_TILES-1:0] readout_now;
  logic [NUM_TILES-1:0] readout_park;
  logic [NUM_TILES-1:0] readout_resume;
  logic [NUM_TILES-1:0] end_hit;
  logic [NUM_TILES-1:0] form;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_hit
    logic alloc_event;
    logic readout_event;

    assign alloc_event = event_alloc && !event_stall && event_tile[t];
    assign readout_event = event_readout && !event_stall && event_tile[t];

    // Start a free tile at once, park the ALLOC of a live one until its outcome is formed
    assign alloc_now[t] = alloc_event && !live_q[t];
    assign alloc_park[t] = alloc_event && live_q[t];
    assign alloc_resume[t] = alloc_pending_q[t] && !live_q[t];
    assign alloc_hit[t] = alloc_now[t] || alloc_resume[t];

    // Hold a readout while the tile holds none, else park it behind the held one
    assign readout_now[t] = readout_event && !readout_valid_q[t];
    assign readout_park[t] = readout_event && readout_valid_q[t];
    assign readout_resume[t] = readout_pending_q[t] && !readout_valid_q[t];

    assign end_hit[t] = end_valid_q && (end_q.tile == tile_t'(t));

    // Wait from the final window until the readout outcome is formed
    assign outcome_wait[t] = final_done_q[t] || (commit_valid_q[t] && commit_q[t].final_window) ||
        (end_hit[t] && end_q.final_window);
  end

  // Update the frames; a window end in the same cycle as a commit is the later window
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    round_t commit_last;
    round_t alloc_round;

    assign commit_last = commit_q[t].first_round +
        round_t'(commit_q[t].commit_layers) - round_t'(1);
    assign alloc_round = alloc_resume[t] ? alloc_round_q[t] : event_q.round;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frame_x_q[t] <= 1'b0;
        frame_z_q[t] <= 1'b0;
        untrusted_q[t] <= 1'b0;
        live_q[t] <= 1'b0;
        committed_q[t] <= '0;
        final_done_q[t] <= 1'b0;
      end else begin
        // Start a patch
        if (alloc_hit[t]) begin
          frame_x_q[t] <= 1'b0;
          frame_z_q[t] <= 1'b0;
          untrusted_q[t] <= 1'b0;
          live_q[t] <= 1'b1;
          committed_q[t] <= alloc_round - round_t'(1);
          final_done_q[t] <= 1'b0;
        end

        // Apply a commit record, on top of a start in the same cycle
        if (commit_valid_q[t]) begin
          frame_x_q[t]   <= (frame_x_q[t] && !alloc_hit[t]) ^ commit_q[t].cut_parity[GRAPH_Z];
          frame_z_q[t]   <= (frame_z_q[t] && !alloc_hit[t]) ^ commit_q[t].cut_parity[GRAPH_X];
          committed_q[t] <= commit_last;
          if (commit_q[t].final_window) begin
            final_done_q[t] <= 1'b1;
          end
        end

        // Apply an aborted window
        if (end_hit[t]) begin
          untrusted_q[t] <= 1'b1;
          committed_q[t] <= end_q.last_round;
          if (end_q.final_window) begin
            final_done_q[t] <= 1'b1;
          end
        end

        // End the patch with its readout outcome
        if (form[t]) begin
          live_q[t] <= 1'b0;
          final_done_q[t] <= 1'b0;
        end
      end
    end

    // Park an ALLOC
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_pending_q[t] <= 1'b0;
        alloc_round_q[t]   <= '0;
      end else begin
        if (alloc_park[t]) begin
          alloc_pending_q[t] <= 1'b1;
          alloc_round_q[t]   <= event_q.round;
        end else if (alloc_resume[t]) begin
          alloc_pending_q[t] <= 1'b0;
        end
      end
    end

    // Keep the readout event until the outcome is formed, and park the next one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        readout_valid_q[t] <= 1'b0;
        readout_parity_q[t] <= 1'b0;
        readout_erased_q[t] <= 1'b0;
        readout_round_q[t] <= '0;
        readout_pending_q[t] <= 1'b0;
        readout_pending_parity_q[t] <= 1'b0;
        readout_pending_erased_q[t] <= 1'b0;
        readout_pending_round_q[t] <= '0;
      end else begin
        if (readout_resume[t]) begin
          readout_valid_q[t]  <= 1'b1;
          readout_parity_q[t] <= readout_pending_parity_q[t];
          readout_erased_q[t] <= readout_pending_erased_q[t];
          readout_round_q[t]  <= readout_pending_round_q[t];
        end else if (readout_now[t]) begin
          readout_valid_q[t]  <= 1'b1;
          readout_parity_q[t] <= event_q.parity[0];
          readout_erased_q[t] <= event_q.erased;
          readout_round_q[t]  <= event_q.round;
        end else if (form[t]) begin
          readout_valid_q[t] <= 1'b0;
        end

        if (readout_park[t]) begin
          readout_pending_q[t] <= 1'b1;
          readout_pending_parity_q[t] <= event_q.parity[0];
          readout_pending_erased_q[t] <= event_q.erased;
          readout_pending_round_q[t] <= event_q.round;
        end else if (readout_resume[t]) begin
          readout_pending_q[t] <= 1'b0;
        end
      end
    end
  end

  // Flag untrusted frames and applied allocations to the health unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_health_untrusted_set_o <= '0;
      frame_health_alloc_o <= '0;
    end else begin
      frame_health_untrusted_set_o <= end_hit;
      frame_health_alloc_o <= alloc_hit;
    end
  end

  // Readout outcomes
  logic [NUM_TILES-1:0] head_valid;
  basis_e [NUM_TILES-1:0] head_basis;
  logic [NUM_TILES-1:0] form_ready;
  logic [NUM_TILES-1:0] form_erased;
  logic [NUM_TILES-1:0] erased_grant;
  logic [NUM_TILES-1:0] form_value;
  logic [NUM_TILES-1:0] form_untrusted;
  logic fault_valid_q;
  fault_record_t fault_q;

  assign form_ready = final_done_q & readout_valid_q & head_valid;
  assign form_erased = form_ready & readout_erased_q;

  // Grant the fault record to the lowest erased readout while the record register is empty
  assign erased_grant = fault_valid_q ? '0 : (form_erased & ~(form_erased - NUM_TILES'(1)));

  assign form = (form_ready & ~form_erased) | erased_grant;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_form
    logic frame_bit;

    // Read Z_L through the X frame bit, X_L through the Z frame bit
    assign frame_bit = (head_basis[t] == BASIS_X) ? frame_z_q[t] : frame_x_q[t];
    assign form_value[t] = !readout_erased_q[t] && (readout_parity_q[t] ^ frame_bit);
    assign form_untrusted[t] = untrusted_q[t] || readout_erased_q[t];
  end

  // Log an erased readout
  tile_t grant_tile;

  always_comb begin
    grant_tile = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (erased_grant[t]) begin
        grant_tile = tile_t'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (erased_grant != '0) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_READOUT_ERASED;
        fault_q.tile  <= TILE_FIELD_W'(grant_tile);
        fault_q.round <= readout_round_q[grant_tile];
      end else if (health_frame_fault_ready_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign frame_health_fault_valid_o = fault_valid_q;
  assign frame_health_fault_o = fault_q;

  // Checked commands
  tile_t check_tile_a;
  tile_t check_tile_b;
  logic check_measure;
  logic check_merge;
  logic check_frame;
  logic check_fence;
  logic check_release;
  logic [NUM_TILES-1:0] check_tiles;
  tile_t check_low_tile;
  result_word_t check_word;
  outcome_info_t check_outcome_info;
  frame_info_t check_frame_info;
  error_info_t check_error_info;

  assign check_tile_a = cmd_frame_cmd_i.tile_a[TILE_W-1:0];
  assign check_tile_b = cmd_frame_cmd_i.tile_b[TILE_W-1:0];

  // Accepted commands by opcode; merges exist in variant A only
  assign check_measure = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_MEASURE);
  assign check_merge = SURGERY_EN && cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_MERGE);
  assign check_frame = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_FRAME);
  assign check_fence = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_FENCE);
  assign check_release = cmd_frame_valid_i && cmd_frame_accept_i &&
      ((cmd_frame_cmd_i.opcode == OP_ALLOC) || (cmd_frame_cmd_i.opcode == OP_SPLIT));

  // Name the tiles of an outcome or FENCE; a merge outcome counts as its lower tile
  always_comb begin
    check_tiles = '0;
    check_tiles[check_tile_a] = 1'b1;
    if (check_merge || check_fence) begin
      check_tiles[check_tile_b] = 1'b1;
    end
    check_low_tile = (check_merge && (check_tile_b < check_tile_a)) ? check_tile_b : check_tile_a;
  end

  // Form the word of the command; a readout outcome gets its value later
  always_comb begin
    check_outcome_info = '0;
    check_outcome_info.readout = check_measure;
    check_outcome_info.basis = cmd_frame_cmd_i.basis;

    check_frame_info = '0;
    check_frame_info.frame_x = frame_x_q[check_tile_a];
    check_frame_info.frame_z = frame_z_q[check_tile_a];
    check_frame_info.untrusted = untrusted_q[check_tile_a];
    check_frame_info.live = live_q[check_tile_a];

    check_error_info = '0;
    check_error_info.code = cmd_frame_error_i;

    check_word = '0;
    check_word.id = cmd_frame_cmd_i.id;
    check_word.tile_a = cmd_frame_cmd_i.tile_a;
    check_word.tile_b = cmd_frame_cmd_i.tile_b;
    check_word.round = cmd_frame_cmd_i.round;
    if (!cmd_frame_accept_i) begin
      check_word.kind = RES_ERROR;
      check_word.info = check_error_info;
    end else if (check_frame) begin
      check_word.kind  = RES_FRAME;
      check_word.info  = check_frame_info;
      check_word.round = committed_q[check_tile_a];
    end else if (check_fence) begin
      check_word.kind = RES_FENCE;
    end else begin
      check_word.kind = RES_OUTCOME;
      check_word.info = check_outcome_info;
    end
  end

  psc_result_queue u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .frame_queue_run_i(run_q),
      .frame_cmd_slot_free_o(frame_cmd_slot_free_o),
      .frame_cmd_slot_o(frame_cmd_slot_o),
      .cmd_frame_slot_take_i(cmd_frame_slot_take_i),
      .cmd_frame_slot_take_index_i(cmd_frame_slot_take_index_i),
      .frame_queue_check_valid_i(cmd_frame_valid_i),
      .frame_queue_check_slot_i(cmd_frame_slot_i),
      .frame_queue_check_word_i(check_word),
      .frame_queue_check_release_i(check_release),
      .frame_queue_check_reply_i(!cmd_frame_accept_i || check_frame),
      .frame_queue_check_fence_i(check_fence),
      .frame_queue_check_outcome_i(check_measure || check_merge),
      .frame_queue_check_measure_i(check_measure),
      .frame_queue_check_tiles_i(check_tiles),
      .frame_queue_check_low_tile_i(check_low_tile),
      .queue_frame_head_valid_o(head_valid),
      .queue_frame_head_basis_o(head_basis),
      .frame_queue_form_i(form),
      .frame_queue_form_value_i(form_value),
      .frame_queue_form_untrusted_i(form_untrusted),
      .res_tvalid_o(res_tvalid_o),
      .res_tready_i(res_tready_i),
      .res_tdata_o(res_tdata_o)
  );

  // Each decoder commits its own tile, which the checker holds to the port, and the
  // controller has already checked the fields that no reply carries
  logic unused_inputs;
  logic [NUM_TILES-1:0] unused_commit_tiles;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_unused
    assign unused_commit_tiles[t] = ^commit_q[t].tile;
  end

  assign unused_inputs = ^{
    unused_commit_tiles,
    end_q.first_round,
    event_q.basis,
    event_q.parity[1],
    cmd_frame_cmd_i.distance,
    cmd_frame_cmd_i.length,
    cmd_frame_cmd_i.reserved
  };

endmodule
