// Test plan cover points

module psc_top_cover
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,
    input logic link_running,
    input round_t link_round,

    // Ports
    input logic                  syn_tvalid_i,
    input logic                  syn_tready_o,
    input logic [SYN_DATA_W-1:0] syn_tdata_i,
    input logic                  syn_tlast_i,
    input logic                  replay_tvalid_o,
    input logic                  replay_tready_i,
    input logic [  REPLAY_W-1:0] replay_tdata_o,
    input logic                  res_tvalid_o,
    input logic                  res_tready_i,
    input logic [  RESULT_W-1:0] res_tdata_o,
    input logic                  hold_logical_clock_o,

    // Commands and layout
    input logic                         checked_valid,
    input logic                         checked_accept,
    input cmd_word_t                    checked_cmd,
    input layout_rec_t [NUM_TILES-1:0] active_rec,

    // Link and builder events
    input logic   [NUM_COUNTERS-1:0] link_events,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erased,
    input logic                      build_round_erased,

    // Fault log inputs
    input logic          [NUM_FAULT_SOURCES-1:0] fault_valid,
    input logic          [NUM_FAULT_SOURCES-1:0] fault_ready,
    input fault_record_t [NUM_FAULT_SOURCES-1:0] fault,

    // ECC events
    input logic [NUM_TILES-1:0]                  ecc_corrected,
    input logic [NUM_TILES-1:0]                  ecc_uncorrectable,
    input logic [NUM_TILES-1:0] bank_read_ring_s3,
    input logic                                  seam_store_ecc_corrected,
    input logic                                  seam_store_ecc_uncorrectable,
    input logic [NUM_TILES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] dec_ecc_corrected,
    input logic [NUM_TILES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] dec_ecc_uncorrectable,
    input logic [NUM_SEAM_ENGINES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] seam_ecc_corrected,
    input logic [NUM_SEAM_ENGINES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] seam_ecc_uncorrectable,

    // Window events
    input logic window_abort_event,
    input logic window_restart_event,
    input logic window_late_event
);

  localparam int unsigned Graphs = NUM_GRAPHS;

  typedef enum int unsigned {
    RAM_RAW,
    RAM_DETECTOR,
    RAM_SEAM_STORE,
    RAM_NODE_TABLE,
    RAM_ENGINE_QUEUE,
    RAM_PEEL_QUEUE,
    RAM_DETECTOR_WORDS,
    RAM_TOUCHED_LIST,
    RAM_KINDS
  } ram_kind_e;

  // Result and command words
  result_word_t   result_word;
  error_info_t    result_error_info;
  outcome_info_t  result_outcome_info;
  logic           result_take;
  logic           cmd_accepted;
  packet_header_t syn_header;
  replay_req_t    replay_word;
  logic           syn_first_q;
  logic           syn_first_take;

  assign result_word = result_word_t'(res_tdata_o);
  assign result_error_info = error_info_t'(result_word.info);
  assign result_outcome_info = outcome_info_t'(result_word.info);
  assign result_take = res_tvalid_o && res_tready_i;
  assign cmd_accepted = checked_valid && checked_accept;
  assign syn_header = packet_header_t'(syn_tdata_i[63:0]);
  assign replay_word = replay_req_t'(replay_tdata_o);
  assign syn_first_take = syn_tvalid_i && syn_tready_o && syn_first_q;

  // Track packet starts
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      syn_first_q <= 1'b1;
    end else if (syn_tvalid_i && syn_tready_o) begin
      syn_first_q <= syn_tlast_i;
    end
  end

  // Fault records by kind
  logic [15:0] fault_kind_seen;

  always_comb begin
    fault_kind_seen = '0;
    for (int s = 0; s < NUM_FAULT_SOURCES; s++) begin
      if (fault_valid[s] && fault_ready[s]) begin
        fault_kind_seen[fault[s].kind] = 1'b1;
      end
    end
  end

  // Tell raw-log reads from detector-ring reads a stage ahead of their ECC events
  logic [NUM_TILES-1:0] ecc_ring_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_ring_q <= '0;
    end else begin
      ecc_ring_q <= bank_read_ring_s3;
    end
  end

  // ECC events by RAM kind
  logic [RAM_KINDS-1:0] ram_corrected;
  logic [RAM_KINDS-1:0] ram_uncorrectable;

  always_comb begin
    ram_corrected = '0;
    ram_uncorrectable = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (ecc_ring_q[t]) begin
        ram_corrected[RAM_DETECTOR] |= ecc_corrected[t];
        ram_uncorrectable[RAM_DETECTOR] |= ecc_uncorrectable[t];
      end else begin
        ram_corrected[RAM_RAW] |= ecc_corrected[t];
        ram_uncorrectable[RAM_RAW] |= ecc_uncorrectable[t];
      end
    end
    ram_corrected[RAM_SEAM_STORE] = seam_store_ecc_corrected;
    ram_uncorrectable[RAM_SEAM_STORE] = seam_store_ecc_uncorrectable;
    for (int g = 0; g < Graphs; g++) begin
      for (int t = 0; t < NUM_TILES; t++) begin
        ram_corrected[RAM_NODE_TABLE] |= dec_ecc_corrected[t][psc_uf_pkg::ECC_SOURCE_TABLE+g];
        ram_uncorrectable[RAM_NODE_TABLE] |=
            dec_ecc_uncorrectable[t][psc_uf_pkg::ECC_SOURCE_TABLE+g];
        ram_corrected[RAM_ENGINE_QUEUE] |=
            dec_ecc_corrected[t][psc_uf_pkg::ECC_SOURCE_LIST+g] ||
            dec_ecc_corrected[t][psc_uf_pkg::ECC_SOURCE_PARKED+g];
        ram_uncorrectable[RAM_ENGINE_QUEUE] |=
            dec_ecc_uncorrectable[t][psc_uf_pkg::ECC_SOURCE_LIST+g] ||
            dec_ecc_uncorrectable[t][psc_uf_pkg::ECC_SOURCE_PARKED+g];
        ram_corrected[RAM_PEEL_QUEUE] |= dec_ecc_corrected[t][psc_uf_pkg::ECC_SOURCE_PEEL+g];
        ram_uncorrectable[RAM_PEEL_QUEUE] |=
            dec_ecc_uncorrectable[t][psc_uf_pkg::ECC_SOURCE_PEEL+g];
        ram_corrected[RAM_DETECTOR_WORDS] |=
            dec_ecc_corrected[t][psc_uf_pkg::ECC_SOURCE_DEFECTS+g];
        ram_uncorrectable[RAM_DETECTOR_WORDS] |=
            dec_ecc_uncorrectable[t][psc_uf_pkg::ECC_SOURCE_DEFECTS+g];
        ram_corrected[RAM_TOUCHED_LIST] |= dec_ecc_corrected[t][psc_uf_pkg::ECC_SOURCE_TOUCHED+g];
        ram_uncorrectable[RAM_TOUCHED_LIST] |=
            dec_ecc_uncorrectable[t][psc_uf_pkg::ECC_SOURCE_TOUCHED+g];
      end
      for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
        ram_corrected[RAM_NODE_TABLE] |= seam_ecc_corrected[e][psc_uf_pkg::ECC_SOURCE_TABLE+g];
        ram_uncorrectable[RAM_NODE_TABLE] |=
            seam_ecc_uncorrectable[e][psc_uf_pkg::ECC_SOURCE_TABLE+g];
        ram_corrected[RAM_ENGINE_QUEUE] |=
            seam_ecc_corrected[e][psc_uf_pkg::ECC_SOURCE_LIST+g] ||
            seam_ecc_corrected[e][psc_uf_pkg::ECC_SOURCE_PARKED+g];
        ram_uncorrectable[RAM_ENGINE_QUEUE] |=
            seam_ecc_uncorrectable[e][psc_uf_pkg::ECC_SOURCE_LIST+g] ||
            seam_ecc_uncorrectable[e][psc_uf_pkg::ECC_SOURCE_PARKED+g];
        ram_corrected[RAM_PEEL_QUEUE] |= seam_ecc_corrected[e][psc_uf_pkg::ECC_SOURCE_PEEL+g];
        ram_uncorrectable[RAM_PEEL_QUEUE] |=
            seam_ecc_uncorrectable[e][psc_uf_pkg::ECC_SOURCE_PEEL+g];
        ram_corrected[RAM_DETECTOR_WORDS] |=
            seam_ecc_corrected[e][psc_uf_pkg::ECC_SOURCE_DEFECTS+g];
        ram_uncorrectable[RAM_DETECTOR_WORDS] |=
            seam_ecc_uncorrectable[e][psc_uf_pkg::ECC_SOURCE_DEFECTS+g];
        ram_corrected[RAM_TOUCHED_LIST] |=
            seam_ecc_corrected[e][psc_uf_pkg::ECC_SOURCE_TOUCHED+g];
        ram_uncorrectable[RAM_TOUCHED_LIST] |=
            seam_ecc_uncorrectable[e][psc_uf_pkg::ECC_SOURCE_TOUCHED+g];
      end
    end
  end

  // Replays outstanding per tile and ring slot, until the replayed packet or the erasure
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erased_q;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] erase_rise;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] replay_pending_q;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] replay_pending_d;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_erased_q <= '0;
    end else begin
      slot_erased_q <= slot_erased;
    end
  end

  assign erase_rise = slot_erased & ~slot_erased_q;

  always_comb begin
    replay_pending_d = replay_pending_q & ~erase_rise;
    if (syn_first_take && syn_header.replay && int'(syn_header.tile) < NUM_TILES) begin
      replay_pending_d[syn_header.tile[TILE_W-1:0]][syn_header.round[SLOT_W-1:0]] = 1'b0;
    end
    if (replay_tvalid_o && replay_tready_i && int'(replay_word.tile) < NUM_TILES) begin
      replay_pending_d[replay_word.tile[TILE_W-1:0]][replay_word.round[SLOT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      replay_pending_q <= '0;
    end else begin
      replay_pending_q <= replay_pending_d;
    end
  end

  // Merges of the accepted commands, the newest and the one before it per tile
  // Take the corner cases from the commands, because the active layout record changes only when
  // the builder reaches a round, which is after the current round has passed it.
  typedef struct packed {
    logic   valid;
    tile_t  partner;
    round_t start_round;
    round_t split_round;
    logic   split_sent;
  } merge_note_t;

  localparam int unsigned Notes = 2;

  merge_note_t [NUM_TILES-1:0][Notes-1:0] note_q;
  merge_note_t [NUM_TILES-1:0][Notes-1:0] note_d;
  logic [NUM_TILES-1:0] note_en;

  always_comb begin
    note_d = note_q;
    for (int t = 0; t < NUM_TILES; t++) begin
      logic named;
      named = cmd_accepted &&
          (int'(checked_cmd.tile_a) == t || int'(checked_cmd.tile_b) == t);

      // Mark the merge that a SPLIT closes
      if (named && checked_cmd.opcode == OP_SPLIT) begin
        for (int k = 0; k < Notes; k++) begin
          if (note_q[t][k].valid && note_q[t][k].split_round == checked_cmd.round) begin
            note_d[t][k].split_sent = 1'b1;
          end
        end
      end

      // Push a MERGE in front of the older note
      if (named && checked_cmd.opcode == OP_MERGE) begin
        note_d[t][1] = note_q[t][0];
        note_d[t][0].valid = 1'b1;
        note_d[t][0].partner = (int'(checked_cmd.tile_a) == t) ?
            tile_t'(checked_cmd.tile_b) : tile_t'(checked_cmd.tile_a);
        note_d[t][0].start_round = checked_cmd.round;
        note_d[t][0].split_round = checked_cmd.round + round_t'(checked_cmd.length);
        note_d[t][0].split_sent = 1'b0;
      end
      note_en[t] = named;
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_note
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        note_q[t] <= '0;
      end else if (note_en[t]) begin
        note_q[t] <= note_d[t];
      end
    end
  end

  // Merge corner cases per tile
  logic [NUM_TILES-1:0] merge_live;
  logic [NUM_TILES-1:0][Notes-1:0] merge_start_now;
  logic [NUM_TILES-1:0] merge_replay_hit;
  logic [NUM_TILES-1:0] merge_erased_first_hit;
  logic [NUM_TILES-1:0] split_at_d_hit;
  logic [NUM_TILES-1:0] back_to_back_hit;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      merge_live[t] = active_rec[t].merge_valid && !active_rec[t].split_valid &&
          link_round >= active_rec[t].merge_start;
      merge_erased_first_hit[t] = 1'b0;
      split_at_d_hit[t] = 1'b0;
      for (int k = 0; k < Notes; k++) begin
        merge_start_now[t][k] = note_q[t][k].valid && link_round == note_q[t][k].start_round;
        merge_erased_first_hit[t] |= note_q[t][k].valid &&
            erase_rise[t][note_q[t][k].start_round[SLOT_W-1:0]] &&
            link_round - note_q[t][k].start_round < round_t'(RING_SLOTS);
        split_at_d_hit[t] |= note_q[t][k].valid && note_q[t][k].split_sent &&
            link_round == note_q[t][k].split_round &&
            note_q[t][k].split_round - note_q[t][k].start_round ==
            round_t'(active_rec[t].distance);
      end
      merge_replay_hit[t] = |merge_start_now[t] && |replay_pending_q[t];
      back_to_back_hit[t] = merge_start_now[t][0] && note_q[t][1].valid &&
          note_q[t][1].split_sent && note_q[t][0].partner != note_q[t][1].partner &&
          note_q[t][0].start_round <= note_q[t][1].split_round + round_t'(1);
    end
  end

  // Accepted command opcodes
  cmd_alloc_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_accepted && checked_cmd.opcode == OP_ALLOC);
  cmd_merge_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_accepted && checked_cmd.opcode == OP_MERGE);
  cmd_split_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_accepted && checked_cmd.opcode == OP_SPLIT);
  cmd_measure_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_accepted && checked_cmd.opcode == OP_MEASURE);
  cmd_frame_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_accepted && checked_cmd.opcode == OP_FRAME);
  cmd_fence_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    cmd_accepted && checked_cmd.opcode == OP_FENCE);

  // Result kinds
  result_outcome :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_OUTCOME);
  result_outcome_untrusted :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_OUTCOME && result_outcome_info.untrusted);
  result_frame :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_FRAME);
  result_fence :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_FENCE);
  result_error :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR);

  // Error codes
  error_bad_opcode :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_BAD_OPCODE);
  error_bad_field :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_BAD_FIELD);
  error_bad_distance :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_BAD_DISTANCE);
  error_not_adjacent :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_NOT_ADJACENT);
  error_bad_basis :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_BAD_BASIS);
  error_tile_busy :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_TILE_BUSY);
  error_not_allocated :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_NOT_ALLOCATED);
  error_not_merged :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_NOT_MERGED);
  error_past_round :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_PAST_ROUND);
  error_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_QUEUE_FULL);
  error_unsupported :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    result_take && result_word.kind == RES_ERROR && result_error_info.code == ERR_UNSUPPORTED);

  // Fault log records
  fault_window_abort :
  cover property (@(posedge clk_i) disable iff (!rst_n) fault_kind_seen[FAULT_WINDOW_ABORT]);
  fault_log_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    fault_kind_seen[FAULT_LOG_UNCORRECTABLE]);
  fault_ring_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    fault_kind_seen[FAULT_RING_UNCORRECTABLE]);
  fault_engine_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    fault_kind_seen[FAULT_ENGINE_UNCORRECTABLE]);
  fault_seam_abort :
  cover property (@(posedge clk_i) disable iff (!rst_n) fault_kind_seen[FAULT_SEAM_ABORT]);
  fault_readout_erased :
  cover property (@(posedge clk_i) disable iff (!rst_n) fault_kind_seen[FAULT_READOUT_ERASED]);
  fault_split_erased :
  cover property (@(posedge clk_i) disable iff (!rst_n) fault_kind_seen[FAULT_SPLIT_ERASED]);
  fault_alloc_erased :
  cover property (@(posedge clk_i) disable iff (!rst_n) fault_kind_seen[FAULT_ALLOC_ERASED]);

  // Packet faults
  packet_bad_crc :
  cover property (@(posedge clk_i) disable iff (!rst_n) link_events[CNT_PKT_CRC]);
  packet_stray :
  cover property (@(posedge clk_i) disable iff (!rst_n) link_events[CNT_PKT_STRAY]);
  packet_duplicate :
  cover property (@(posedge clk_i) disable iff (!rst_n) link_events[CNT_PKT_DUPLICATE]);
  packet_late :
  cover property (@(posedge clk_i) disable iff (!rst_n) link_events[CNT_PKT_LATE]);
  packet_replay_request :
  cover property (@(posedge clk_i) disable iff (!rst_n) replay_tvalid_o && replay_tready_i);
  packet_replayed :
  cover property (@(posedge clk_i) disable iff (!rst_n) syn_first_take && syn_header.replay);
  packet_erased_at_deadline :
  cover property (@(posedge clk_i) disable iff (!rst_n) link_events[CNT_ROUND_ERASED]);
  packet_replay_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_n) link_events[CNT_REPLAY_DROP]);
  round_erased_raw_log :
  cover property (@(posedge clk_i) disable iff (!rst_n) build_round_erased);

  // Merge corner cases
  merge_replay_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_n) |merge_replay_hit);
  merge_erased_first_round :
  cover property (@(posedge clk_i) disable iff (!rst_n) |merge_erased_first_hit);
  split_at_distance :
  cover property (@(posedge clk_i) disable iff (!rst_n) |split_at_d_hit);
  merge_back_to_back_neighbours :
  cover property (@(posedge clk_i) disable iff (!rst_n) |back_to_back_hit);
  four_merges_live :
  cover property (@(posedge clk_i) disable iff (!rst_n) &merge_live);

  // RAM reads by kind
  ram_raw_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_RAW]);
  ram_raw_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_uncorrectable[RAM_RAW]);
  ram_detector_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_DETECTOR]);
  ram_detector_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_uncorrectable[RAM_DETECTOR]);
  ram_seam_store_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_SEAM_STORE]);
  ram_seam_store_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_uncorrectable[RAM_SEAM_STORE]);
  ram_node_table_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_NODE_TABLE]);
  ram_node_table_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_uncorrectable[RAM_NODE_TABLE]);
  ram_engine_queue_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_ENGINE_QUEUE]);
  ram_engine_queue_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_uncorrectable[RAM_ENGINE_QUEUE]);
  ram_peel_queue_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_PEEL_QUEUE]);
  ram_peel_queue_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_uncorrectable[RAM_PEEL_QUEUE]);
  ram_detector_words_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_DETECTOR_WORDS]);
  ram_touched_list_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_n) ram_corrected[RAM_TOUCHED_LIST]);

  // Deadlines, hold and reset
  hold_asserted :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(hold_logical_clock_o));
  window_late :
  cover property (@(posedge clk_i) disable iff (!rst_n) window_late_event);
  window_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_n) window_abort_event);
  window_restarted :
  cover property (@(posedge clk_i) disable iff (!rst_n) window_restart_event);
  reset_mid_traffic :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(link_running));

endmodule

bind psc_top psc_top_cover u_top_cover (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .rst_n                       (rst_n),
    .link_running                (link_running),
    .link_round                  (link_round),
    .syn_tvalid_i                (syn_tvalid_i),
    .syn_tready_o                (syn_tready_o),
    .syn_tdata_i                 (syn_tdata_i),
    .syn_tlast_i                 (syn_tlast_i),
    .replay_tvalid_o             (replay_tvalid_o),
    .replay_tready_i             (replay_tready_i),
    .replay_tdata_o              (replay_tdata_o),
    .res_tvalid_o                (res_tvalid_o),
    .res_tready_i                (res_tready_i),
    .res_tdata_o                 (res_tdata_o),
    .hold_logical_clock_o        (hold_logical_clock_o),
    .checked_valid               (checked_valid),
    .checked_accept              (checked_accept),
    .checked_cmd                 (checked_cmd),
    .active_rec                  (active_rec),
    .link_events                 (link_events),
    .slot_erased                 (slot_erased),
    .build_round_erased          (build_round_erased),
    .fault_valid                 (fault_valid),
    .fault_ready                 (fault_ready),
    .fault                       (fault),
    .ecc_corrected               (ecc_corrected),
    .ecc_uncorrectable           (ecc_uncorrectable),
    .bank_read_ring_s3           ({
        u_win_store.g_bank[7].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[6].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[5].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[4].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[3].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[2].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[1].u_bank.read_s3_q.addr[BANK_ADDR_W-1],
        u_win_store.g_bank[0].u_bank.read_s3_q.addr[BANK_ADDR_W-1]
    }),
    .seam_store_ecc_corrected    (seam_store_ecc_corrected),
    .seam_store_ecc_uncorrectable(seam_store_ecc_uncorrectable),
    .dec_ecc_corrected           (dec_ecc_corrected),
    .dec_ecc_uncorrectable       (dec_ecc_uncorrectable),
    .seam_ecc_corrected          (seam_ecc_corrected),
    .seam_ecc_uncorrectable      (seam_ecc_uncorrectable),
    .window_abort_event          (window_abort_event),
    .window_restart_event        (window_restart_event),
    .window_late_event           (window_late_event)
);
