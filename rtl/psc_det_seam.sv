// Detector builder seam

module psc_det_seam
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Round and records, latched with the promote
    input round_t      lane_seam_round_i,
    input round_t      lane_seam_round_next_i,
    input logic        lane_seam_latch_i,
    input layout_rec_t lane_seam_active_i,
    input layout_rec_t lane_seam_shadow_i,

    // Payload fields and masks
    input logic [SEAM_STAB_BITS-1:0] lane_seam_field_i,
    input logic [   SEAM_QUBITS-1:0] lane_seam_erasure_i,
    input logic [   DATA_QUBITS-1:0] lane_seam_qubit_erasure_i,
    input logic [      MAX_ROWS-1:0] lane_seam_row_mask_i,
    input logic [  MAX_DISTANCE-1:0] lane_seam_qubit_mask_i,

    // Form steps and round state
    input logic lane_seam_capture_i,
    input logic lane_seam_c2_i,
    input logic lane_seam_round_done_i,
    input logic lane_seam_erased_i,
    input logic lane_seam_starting_i,
    input logic lane_seam_readout_i,

    // Layer tag fields
    output seam_phase_e       seam_lane_phase_o,
    output logic        [1:0] seam_lane_slot_o,
    output side_e             seam_lane_side_o,
    output logic              seam_lane_owner_o,

    // Seam word and fill field
    output logic [        WORD_W-1:0] seam_lane_word_o,
    output logic [SEAM_STAB_BITS-1:0] seam_lane_fill_o,

    // Raw parity event
    output logic         seam_lane_event_o,
    output logic         seam_lane_event_start_o,
    output basis_e       seam_lane_event_basis_o,
    output logic         seam_lane_event_parity_o,
    output logic   [1:0] seam_lane_event_closure_o
);

  seam_phase_e seam_phase;
  seam_phase_e seam_phase_q;
  logic [1:0] seam_slot_q;
  side_e merged_side_q;
  logic seam_owner_q;
  basis_e merge_basis_q;
  basis_e split_basis_q;
  logic [ROW_W-1:0] edge_row_q;
  logic [ROW_W-1:0] edge_col_q;
  logic start_next_q;
  logic start_q;
  logic [SEAM_STAB_BITS-1:0] seam_q;
  logic seam_parity_q;
  logic [1:0] closure_q;
  logic [SEAM_STAB_BITS-1:0] last_seam_q;

  // Find the merge phase of the round in the active record
  // A merge lasts at most 63 rounds, so the low bits of the offset from S give the phase.
  round_t merge_offset;
  logic [MERGE_LEN_W-1:0] merge_length;

  assign merge_offset = lane_seam_round_i - lane_seam_active_i.merge_start;
  assign merge_length = lane_seam_active_i.merge_end[MERGE_LEN_W-1:0]
      - lane_seam_active_i.merge_start[MERGE_LEN_W-1:0];

  always_comb begin
    seam_phase = SEAM_NONE;
    if (lane_seam_active_i.merge_valid && (merge_offset[ROUND_W-1:MERGE_LEN_W] == '0)) begin
      if (merge_offset[MERGE_LEN_W-1:0] == '0) begin
        seam_phase = SEAM_FIRST;
      end else if (merge_offset[MERGE_LEN_W-1:0] == merge_length) begin
        seam_phase = SEAM_SPLIT;
      end else if (merge_offset[MERGE_LEN_W-1:0] < merge_length) begin
        seam_phase = SEAM_MERGED;
      end
    end
  end

  // Latch the merge fields with the promote
  // The qubit on the seam's boundary edge is (0, d - 1) on an east side, (d - 1, 0) on a west
  // side, (d - 1, d - 1) on a south side and (0, 0) on a north side.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seam_phase_q <= SEAM_NONE;
      seam_slot_q <= '0;
      merged_side_q <= SIDE_WEST;
      seam_owner_q <= 1'b0;
      merge_basis_q <= BASIS_Z;
      split_basis_q <= BASIS_Z;
      edge_row_q <= '0;
      edge_col_q <= '0;
    end else if (lane_seam_latch_i) begin
      seam_phase_q <= seam_phase;
      seam_slot_q <= lane_seam_active_i.seam_slot;
      merged_side_q <= lane_seam_active_i.merged_side;
      seam_owner_q <= lane_seam_active_i.seam_owner;
      merge_basis_q <= lane_seam_active_i.merge_basis;
      split_basis_q <= lane_seam_active_i.split_basis;
      edge_row_q <= '0;
      edge_col_q <= '0;
      if (lane_seam_active_i.merged_side inside {SIDE_WEST, SIDE_SOUTH}) begin
        edge_row_q <= ROW_W'(lane_seam_active_i.distance - distance_t'(1));
      end
      if (lane_seam_active_i.merged_side inside {SIDE_EAST, SIDE_SOUTH}) begin
        edge_col_q <= ROW_W'(lane_seam_active_i.distance - distance_t'(1));
      end
    end
  end

  // Mark the next round as a merge start, which the shadow shows after the promote
  // An erased round S is filled before its own promote is answered, so the flag comes from the
  // round before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_next_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      if (lane_seam_latch_i) begin
        start_next_q <= lane_seam_shadow_i.valid && (lane_seam_shadow_i.op == OP_MERGE)
            && (lane_seam_shadow_i.round == lane_seam_round_next_i);
      end
      if (lane_seam_round_done_i) begin
        start_q <= start_next_q;
      end
    end
  end

  // Set the tag fields of the rounds from S to E
  always_comb begin
    seam_lane_phase_o = seam_phase_q;
    seam_lane_slot_o  = '0;
    seam_lane_side_o  = SIDE_WEST;
    seam_lane_owner_o = 1'b0;
    if (seam_phase_q != SEAM_NONE) begin
      seam_lane_slot_o  = seam_slot_q;
      seam_lane_side_o  = merged_side_q;
      seam_lane_owner_o = seam_owner_q;
    end
  end

  // Select the row of the edge qubit, then its column
  logic [MAX_DISTANCE-1:0] edge_row;
  logic edge_erased;

  always_comb begin
    edge_row = '0;
    for (int i = 0; i < MAX_DISTANCE; i++) begin
      if (edge_row_q == ROW_W'(i)) begin
        edge_row = lane_seam_qubit_erasure_i[i*MAX_DISTANCE+:MAX_DISTANCE];
      end
    end
    edge_erased = 1'b0;
    for (int j = 0; j < MAX_DISTANCE; j++) begin
      if (edge_col_q == ROW_W'(j)) begin
        edge_erased = edge_row[j];
      end
    end
  end

  // Form the seam word in C2: seam detectors or readouts and seam erasures in the owner's rows,
  // and the erasure of the tile's qubit on the seam's boundary edge in both tiles' rows
  // The seam erasure flags end in the last payload word, which is registered only after C1. Its
  // write needs no hold, since the raw tag and 14 detector words go out from C1 on before it.
  always_comb begin
    seam_lane_word_o = '0;
    if (!lane_seam_erased_i && (seam_phase_q != SEAM_NONE)) begin
      if (seam_owner_q && (seam_phase_q == SEAM_MERGED)) begin
        seam_lane_word_o[SEAM_ROW_DET+:SEAM_STAB_BITS] =
            (lane_seam_field_i ^ last_seam_q) & lane_seam_row_mask_i;
      end
      if (seam_owner_q && (seam_phase_q == SEAM_SPLIT)) begin
        seam_lane_word_o[SEAM_ROW_DET+:SEAM_QUBITS] =
            lane_seam_field_i[SEAM_QUBITS-1:0] & lane_seam_qubit_mask_i;
      end
      if (seam_owner_q) begin
        seam_lane_word_o[SEAM_ROW_ERASURE+:SEAM_QUBITS] =
            lane_seam_erasure_i & lane_seam_qubit_mask_i;
      end
      seam_lane_word_o[SEAM_ROW_EDGE_ERASURE] = edge_erased;
    end
  end

  // Capture the seam field with the C1 words, its product in C2
  // The closure parities of a split round are the readouts at the chain nodes of each tile,
  // readouts 0 to d - 2 for the nodes with even k' and 1 to d - 1 for those with odd k'.
  logic [SEAM_QUBITS-1:0] closure_even_mask;
  logic [SEAM_QUBITS-1:0] closure_odd_mask;

  assign closure_even_mask = lane_seam_qubit_mask_i >> 1;
  assign closure_odd_mask  = lane_seam_qubit_mask_i & ~SEAM_QUBITS'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seam_q <= '0;
      seam_parity_q <= 1'b0;
      closure_q <= '0;
    end else begin
      if (lane_seam_capture_i) begin
        seam_q <= lane_seam_field_i;
      end
      if (lane_seam_c2_i) begin
        seam_parity_q <= ^(seam_q & lane_seam_row_mask_i);
        closure_q[0]  <= ^(seam_q[SEAM_QUBITS-1:0] & closure_even_mask);
        closure_q[1]  <= ^(seam_q[SEAM_QUBITS-1:0] & closure_odd_mask);
      end
    end
  end

  // Keep the last good seam field
  // The seam stabilizers have no reference at S, so an erased round S leaves zero in place of
  // the seam readouts of an earlier split.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seam_q <= '0;
    end else if (lane_seam_round_done_i) begin
      if (lane_seam_starting_i || start_q) begin
        last_seam_q <= lane_seam_erased_i ? '0 : seam_q;
      end else if (!lane_seam_erased_i && !lane_seam_readout_i) begin
        last_seam_q <= seam_q;
      end
    end
  end

  assign seam_lane_fill_o = start_q ? '0 : last_seam_q;

  // Raise the seam start and split events in the owner's lane
  assign seam_lane_event_o = seam_owner_q
      && ((seam_phase_q == SEAM_FIRST) || (seam_phase_q == SEAM_SPLIT));
  assign seam_lane_event_start_o = (seam_phase_q == SEAM_FIRST);
  assign seam_lane_event_basis_o = (seam_phase_q == SEAM_FIRST) ? merge_basis_q : split_basis_q;
  assign seam_lane_event_parity_o = (seam_phase_q == SEAM_FIRST) ? seam_parity_q : seam_q[0];
  assign seam_lane_event_closure_o = (seam_phase_q == SEAM_SPLIT) ? closure_q : '0;

  // Records carry fields for the rest of the lane and the link receiver
  logic unused_record;
  assign unused_record = ^{lane_seam_active_i, lane_seam_shadow_i};

endmodule
