// Detector row rebuild, form stage

module psc_det_rebuild_form
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned TILE = 0,
    parameter int unsigned PAYLOAD_BITS = PAY_SYNDROME_USED
) (
    input logic clk_i,
    input logic rst_ni,

    // Request and step of the rebuild
    input logic   rebuild_form_start_i,
    input round_t rebuild_form_first_round_i,
    input logic   rebuild_form_patch_first_i,
    input logic   rebuild_form_ready_i,
    input logic   rebuild_form_sum_i,
    input logic   rebuild_form_drain_i,
    input logic   rebuild_form_stop_i,
    input round_t rebuild_form_round_i,
    input logic   rebuild_form_prior_i,
    input logic   rebuild_form_starting_i,

    // Fetched row
    input layer_tag_t                    rebuild_form_tag_i,
    input logic                          rebuild_form_tag_bad_i,
    input logic                          rebuild_form_tag_lost_i,
    input layer_tag_t                    rebuild_form_next_tag_i,
    input logic                          rebuild_form_next_known_i,
    input logic                          rebuild_form_payload_bad_i,
    input logic       [PAYLOAD_BITS-1:0] rebuild_form_payload_i,

    // Masks of the window's distance
    input distance_t                       rebuild_form_distance_i,
    input logic      [       MAX_ROWS-1:0] rebuild_form_row_mask_i,
    input logic      [PKT_STAB_STRIDE-1:0] rebuild_form_hcol_mask_i,
    input logic      [   MAX_DISTANCE-1:0] rebuild_form_qubit_mask_i,

    // Steps taken
    output logic form_rebuild_row_o,
    output logic form_rebuild_prior_take_o,
    output logic form_rebuild_drained_o,
    output logic form_rebuild_send_idle_o,
    output logic form_rebuild_no_layout_o,

    // Words to write
    output logic       [               ROW_WORDS-1:1][WORD_W-1:0] form_rebuild_det_word_o,
    output logic       [               ROW_WORDS-1:1]             form_rebuild_summary_o,
    output layer_tag_t                                            form_rebuild_tag_o,
    output layer_tag_t                                            form_rebuild_raw_tag_o,
    output logic                                                  form_rebuild_raw_tag_write_o,
    output logic                                                  form_rebuild_erase_row_o,
    output logic       [RAW_PAYLOAD_WORDS*WORD_W-1:0]             form_rebuild_fill_o,

    // Raw parity event of a newly erased round
    output logic       rebuild_share_event_valid_o,
    input  logic       share_rebuild_event_taken_i,
    output raw_event_t rebuild_share_event_o,

    // Fault record
    output logic          rebuild_share_fault_valid_o,
    input  logic          share_rebuild_fault_taken_i,
    output fault_record_t rebuild_share_fault_o
);

  localparam int unsigned RawFillBits = RAW_PAYLOAD_WORDS * WORD_W;

  typedef logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_t;

  // Form
  logic newly_erased;
  logic header_lost;
  logic layout_unknown;
  logic form_stall;
  logic form_row;
  logic prior_take;
  logic drained;
  layer_tag_t tag_read;
  layer_tag_t tag_lost;
  layer_tag_t prev_tag_q;
  layer_tag_t tag;
  logic erased;
  logic blank;
  logic readout;
  logic seam_start;
  stab_t stab;
  logic [DATA_QUBITS-1:0] erasure;
  logic [DATA_QUBITS-1:0] readout_masked;
  logic [STAB_BITS-1:0] stab_mask;
  logic [ROW_WORDS-1:1][WORD_W-1:0] row_word;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word_q;
  logic [ROW_WORDS-1:1] summary_q;
  layer_tag_t tag_out_q;
  layer_tag_t raw_tag_q;
  logic raw_tag_write_q;
  logic erase_row_q;
  logic ref_lost_q;
  logic [WORD_W-1:0] seam_word;
  logic [SEAM_STAB_BITS-1:0] fill_seam;
  logic [RawFillBits-1:0] fill_row;
  stab_t last_good_q;

  // Layer tags derived again in a patch's first window
  logic derive_q;
  logic other_graph_q;
  logic unref_q;
  logic bottom_next_q;

  // Raw parity events of newly erased rounds
  round_t alloc_round_q;
  logic alloc_open_q;
  logic alloc_moved_q;
  logic alloc_late;
  logic alloc_send;
  logic own_send;
  logic send_alloc_q;
  logic send_alloc_erased_q;
  logic send_own_q;
  raw_event_e send_own_kind_q;
  basis_e send_own_basis_q;
  round_t send_round_q;
  logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] parity_part_q;
  logic send_busy;
  logic event_load;
  logic event_valid_q;
  raw_event_t event_q;

  // Fault record
  logic fault_valid_q;
  fault_record_t fault_q;

  // Hold a row while its events or a fault record wait
  // A lost raw header erases its round, and the detector header gives its tag. A round that
  // has lost both is newly erased, because no header says that it was erased before.
  assign send_busy = send_alloc_q || send_own_q || event_valid_q;
  assign header_lost = rebuild_form_tag_bad_i && rebuild_form_tag_lost_i;
  assign newly_erased = (rebuild_form_payload_bad_i || rebuild_form_tag_bad_i)
      && (header_lost || !rebuild_form_tag_i.erased);
  assign form_stall = (newly_erased && fault_valid_q) || send_alloc_q || send_own_q;
  assign prior_take = rebuild_form_ready_i && rebuild_form_prior_i
      && !(rebuild_form_payload_bad_i && fault_valid_q);
  assign form_row = rebuild_form_ready_i && !rebuild_form_prior_i && !form_stall && !layout_unknown;
  assign drained = rebuild_form_drain_i && !send_busy && !(alloc_open_q && alloc_moved_q);

  // Derive the tag of a round whose two headers are lost from the rounds around it
  // The layout can change only at the readout round, which a TOP flag before it announces, at
  // A, and at S and E, which the seam phases of the rounds before and after mark.
  logic prev_merged;
  logic next_merged;
  logic next_other;
  logic prev_known_q;
  logic layout_known;

  assign prev_merged = prev_tag_q.seam_phase inside {SEAM_FIRST, SEAM_MERGED};
  assign next_merged = rebuild_form_next_tag_i.seam_phase inside {SEAM_MERGED, SEAM_SPLIT};
  assign next_other  = rebuild_form_next_tag_i.absent[1] || rebuild_form_next_tag_i.bottom[1];

  // Only the seam fields, the READOUT flag and the other type's flags of the round after are read
  logic unused_next;
  assign unused_next = ^{rebuild_form_next_tag_i.reserved, rebuild_form_next_tag_i.top,
                         rebuild_form_next_tag_i.erased};

  // Derive a lost tag only where the rounds around it fix the layout
  // The round before must have a read header and no absent graph, because the lane masks a TOP
  // flag on an absent graph. The round after must have a read header and must not be M, whose
  // round before carries a TOP flag. A round that a TOP flag announces as M needs no round
  // after, unless a merge is open on either side of it. Any other lost pair fails the rebuild.
  always_comb begin
    if (rebuild_form_starting_i) begin
      layout_known = rebuild_form_next_known_i && !rebuild_form_next_tag_i.readout;
    end else if (prev_tag_q.top != '0) begin
      layout_known = !prev_merged && !(rebuild_form_next_known_i && next_merged);
    end else begin
      layout_known = rebuild_form_next_known_i && !rebuild_form_next_tag_i.readout;
    end
    layout_known = layout_known
        && (rebuild_form_starting_i || (prev_known_q && (prev_tag_q.absent == '0)));
  end

  assign layout_unknown = header_lost && !layout_known && !rebuild_form_prior_i;

  always_comb begin
    tag_lost = prev_tag_q;
    tag_lost.erased = 1'b1;
    tag_lost.readout = 1'b0;
    tag_lost.top = '0;
    tag_lost.bottom = '0;
    tag_lost.reserved = 1'b0;
    if (prev_tag_q.top != '0) begin
      tag_lost.readout = 1'b1;
      tag_lost.absent  = prev_tag_q.absent | prev_tag_q.top;
    end

    // Step the seam phase on from the round before, or place S and E by the round after
    if (rebuild_form_next_known_i && next_merged) begin
      tag_lost.seam_phase  = prev_merged ? SEAM_MERGED : SEAM_FIRST;
      tag_lost.seam_slot   = rebuild_form_next_tag_i.seam_slot;
      tag_lost.merged_side = rebuild_form_next_tag_i.merged_side;
      tag_lost.seam_owner  = rebuild_form_next_tag_i.seam_owner;
    end else if (rebuild_form_next_known_i && prev_merged) begin
      tag_lost.seam_phase = SEAM_SPLIT;
    end else if (rebuild_form_next_known_i || (prev_tag_q.seam_phase == SEAM_SPLIT)) begin
      tag_lost.seam_phase  = SEAM_NONE;
      tag_lost.seam_slot   = '0;
      tag_lost.merged_side = SIDE_WEST;
      tag_lost.seam_owner  = 1'b0;
    end else if (prev_tag_q.seam_phase == SEAM_FIRST) begin
      tag_lost.seam_phase = SEAM_MERGED;
    end

    // Round A: the other type is absent, named by the round after, which a derived A needs
    if (rebuild_form_starting_i) begin
      tag_lost = '0;
      tag_lost.erased = 1'b1;
      tag_lost.absent = {next_other, !next_other};
    end
  end

  assign tag_read = header_lost ? tag_lost : rebuild_form_tag_i;

  // Keep the tag of the round before, as read or derived; a prior row without one gives a
  // plain tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_tag_q <= '0;
    end else if (rebuild_form_start_i) begin
      prev_tag_q <= '0;
    end else if (prior_take) begin
      prev_tag_q <= header_lost ? layer_tag_t'('0) : rebuild_form_tag_i;
    end else if (form_row) begin
      prev_tag_q <= tag;
    end
  end

  // Mark the tag of the round before as read from a header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_known_q <= 1'b0;
    end else if (rebuild_form_start_i) begin
      prev_known_q <= 1'b0;
    end else if (prior_take || form_row) begin
      prev_known_q <= !header_lost;
    end
  end

  // Take the layout of the round from its raw tag; a lost word erases the round
  // In a patch's first window the other type's flags follow the erased flags again, because a
  // newly erased round A, or the first round after it that arrived, moves its bottom boundary.
  always_comb begin
    tag = tag_read;
    tag.erased = tag_read.erased || rebuild_form_payload_bad_i || rebuild_form_tag_bad_i;
    if (derive_q && !rebuild_form_starting_i) begin
      tag.absent[other_graph_q] = tag_read.absent[other_graph_q] || unref_q;
      tag.bottom[other_graph_q] = bottom_next_q && !tag.absent[other_graph_q];
    end
  end

  assign erased = tag.erased && !rebuild_form_prior_i;
  assign blank = erased || ref_lost_q;
  assign readout = tag.readout;
  assign seam_start = (tag.seam_phase == SEAM_FIRST);

  // Form the row
  psc_det_row u_row (
      .build_row_payload_i   (rebuild_form_payload_i[PAY_READOUT_USED-1:0]),
      .build_row_readout_i   (readout && !rebuild_form_prior_i),
      .build_row_starting_i  (rebuild_form_starting_i),
      .build_row_absent_i    (tag.absent),
      .build_row_blank_i     (blank),
      .build_row_last_good_i (last_good_q),
      .build_row_row_mask_i  (rebuild_form_row_mask_i),
      .build_row_hcol_mask_i (rebuild_form_hcol_mask_i),
      .build_row_qubit_mask_i(rebuild_form_qubit_mask_i),
      .row_build_stab_o      (stab),
      .row_build_erasure_o   (erasure),
      .row_build_readout_o   (readout_masked),
      .row_build_stab_mask_o (stab_mask),
      .row_build_det_word_o  (row_word)
  );

  always_comb begin
    det_word = row_word;
    det_word[ROW_WORD_SEAM] = seam_word;
  end

  // The rebuild sends no readout event with data, so it folds no logical
  logic unused_readout;
  assign unused_readout = ^readout_masked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_word_q <= '0;
      tag_out_q <= '0;
      raw_tag_q <= '0;
      raw_tag_write_q <= 1'b0;
      erase_row_q <= 1'b0;
    end else if (form_row) begin
      det_word_q <= det_word;
      tag_out_q <= tag;
      tag_out_q.erased <= blank;
      raw_tag_q <= tag;
      raw_tag_write_q <= header_lost || (tag != rebuild_form_tag_i);
      erase_row_q <= rebuild_form_payload_bad_i || rebuild_form_tag_bad_i;
    end
  end

  // Stabilizer products per row, for an allocation event sent again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_part_q <= '0;
    end else if (form_row) begin
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        for (int row = 0; row < MAX_ROWS; row++) begin
          parity_part_q[g][row] <= ^(stab[g][row*PKT_STAB_STRIDE+:PKT_STAB_STRIDE]
              & stab_mask[row*PKT_STAB_STRIDE+:PKT_STAB_STRIDE]);
        end
      end
    end
  end

  // Take the first round with data as the reference when the row before the window is lost
  // Its raw row stands, so only its detector row is written erased, which makes the time-like
  // edges that touch it weigh zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_lost_q <= 1'b0;
    end else if (rebuild_form_start_i) begin
      ref_lost_q <= 1'b0;
    end else if (prior_take) begin
      ref_lost_q <= rebuild_form_payload_bad_i;
    end else if (form_row) begin
      ref_lost_q <= ref_lost_q && erased;
    end
  end

  // Follow the other type's reference from round A
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_q <= 1'b0;
      other_graph_q <= 1'b0;
      unref_q <= 1'b0;
      bottom_next_q <= 1'b0;
    end else if (rebuild_form_start_i) begin
      derive_q <= rebuild_form_patch_first_i;
      unref_q <= 1'b0;
      bottom_next_q <= 1'b0;
    end else if (form_row) begin
      if (rebuild_form_starting_i) begin
        other_graph_q <= tag_read.absent[1];
        unref_q <= erased;
        bottom_next_q <= !erased;
      end else begin
        unref_q <= unref_q && erased;
        bottom_next_q <= unref_q && !erased;
      end
    end
  end

  // Fill an erased round's raw words with the history
  // An erased round leaves the history as the lane filled it, so the fill reads the history
  // after its update in form.
  always_comb begin
    fill_row = RawFillBits'(last_good_q);
    if (SURGERY_EN) begin
      fill_row[PAY_SEAM_LSB+:SEAM_STAB_BITS] = fill_seam;
    end
  end

  // Summary bits of the header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else if (rebuild_form_sum_i) begin
      for (int w = 1; w < ROW_WORDS; w++) begin
        summary_q[w] <= |det_word_q[w];
      end
    end
  end

  // Keep the last good row: the prior row's payload, then the rules of the lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_good_q <= '0;
    end else if (rebuild_form_start_i) begin
      last_good_q <= '0;
    end else if (prior_take) begin
      last_good_q <= rebuild_form_payload_bad_i ? '0 : stab;
    end else if (form_row) begin
      if (rebuild_form_starting_i) begin
        last_good_q <= erased ? '0 : stab;
      end else if (!erased && !readout) begin
        last_good_q <= stab;
      end
    end
  end

  // Seam word and seam history of a merge
  if (SURGERY_EN) begin : g_seam
    logic [SEAM_STAB_BITS-1:0] last_seam_q;
    logic [SEAM_STAB_BITS-1:0] field;
    logic [ROW_W-1:0] edge_row;
    logic [ROW_W-1:0] edge_col;
    logic [MAX_DISTANCE-1:0] edge_qubits;
    logic edge_erased;

    assign field = rebuild_form_payload_i[PAY_SEAM_LSB+:SEAM_STAB_BITS];

    // Select the qubit on the seam's boundary edge, as the lane does
    always_comb begin
      edge_row = '0;
      edge_col = '0;
      if (tag.merged_side inside {SIDE_WEST, SIDE_SOUTH}) begin
        edge_row = ROW_W'(rebuild_form_distance_i - distance_t'(1));
      end
      if (tag.merged_side inside {SIDE_EAST, SIDE_SOUTH}) begin
        edge_col = ROW_W'(rebuild_form_distance_i - distance_t'(1));
      end
      edge_qubits = '0;
      for (int i = 0; i < MAX_DISTANCE; i++) begin
        if (edge_row == ROW_W'(i)) begin
          edge_qubits = erasure[i*MAX_DISTANCE+:MAX_DISTANCE];
        end
      end
      edge_erased = 1'b0;
      for (int j = 0; j < MAX_DISTANCE; j++) begin
        if (edge_col == ROW_W'(j)) begin
          edge_erased = edge_qubits[j];
        end
      end
    end

    always_comb begin
      seam_word = '0;
      if (!blank && (tag.seam_phase != SEAM_NONE)) begin
        if (tag.seam_owner && (tag.seam_phase == SEAM_MERGED)) begin
          seam_word[SEAM_ROW_DET+:SEAM_STAB_BITS] = (field ^ last_seam_q) & rebuild_form_row_mask_i;
        end
        if (tag.seam_owner && (tag.seam_phase == SEAM_SPLIT)) begin
          seam_word[SEAM_ROW_DET+:SEAM_QUBITS] = field[SEAM_QUBITS-1:0] & rebuild_form_qubit_mask_i;
        end
        if (tag.seam_owner) begin
          seam_word[SEAM_ROW_ERASURE+:SEAM_QUBITS] =
              rebuild_form_payload_i[PAY_SEAM_ERASURE_LSB+:SEAM_QUBITS] & rebuild_form_qubit_mask_i;
        end
        seam_word[SEAM_ROW_EDGE_ERASURE] = edge_erased;
      end
    end

    // Keep the last good seam field; the seam stabilizers have no reference at S
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_seam_q <= '0;
      end else if (rebuild_form_start_i) begin
        last_seam_q <= '0;
      end else if (prior_take) begin
        last_seam_q <= rebuild_form_payload_bad_i ? '0 : field;
      end else if (form_row) begin
        if (rebuild_form_starting_i || seam_start) begin
          last_seam_q <= erased ? '0 : field;
        end else if (!erased && !readout) begin
          last_seam_q <= field;
        end
      end
    end

    assign fill_seam = last_seam_q;
  end else begin : g_no_seam
    logic unused_seam;
    assign unused_seam = ^{seam_start, rebuild_form_distance_i, erasure};
    assign seam_word   = '0;
    assign fill_seam   = '0;
  end

  // Send the events of a newly erased round again
  // The allocation event waits for the first round of the patch that is not erased, as in the
  // lane, and goes out only when that round moved. One still held at the window's end goes out
  // erased, because its round lies beyond the rows that this rebuild derives.
  assign alloc_late = !rebuild_form_starting_i && (readout || seam_start);
  assign alloc_send = alloc_open_q && (!erased || alloc_late) && (alloc_moved_q || newly_erased);
  assign own_send = newly_erased && (readout
      || (tag.seam_owner && (tag.seam_phase inside {SEAM_FIRST, SEAM_SPLIT})));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_round_q <= '0;
      alloc_open_q  <= 1'b0;
      alloc_moved_q <= 1'b0;
    end else if (rebuild_form_start_i) begin
      alloc_round_q <= rebuild_form_first_round_i;
      alloc_open_q  <= rebuild_form_patch_first_i;
      alloc_moved_q <= 1'b0;
    end else if (form_row && alloc_open_q) begin
      if (!erased || alloc_late) begin
        alloc_open_q <= 1'b0;
      end
      alloc_moved_q <= alloc_moved_q || newly_erased;
    end else if ((rebuild_form_drain_i || rebuild_form_stop_i) && !send_busy) begin
      alloc_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_alloc_q <= 1'b0;
      send_alloc_erased_q <= 1'b0;
      send_own_q <= 1'b0;
      send_own_kind_q <= RAW_READOUT;
      send_own_basis_q <= BASIS_Z;
      send_round_q <= '0;
    end else begin
      if (form_row) begin
        send_alloc_q <= alloc_send;
        send_alloc_erased_q <= erased || alloc_late;
        send_own_q <= own_send;
        send_own_kind_q <= RAW_READOUT;
        send_own_basis_q <= BASIS_Z;
        if (!readout) begin
          send_own_kind_q <= seam_start ? RAW_SEAM_START : RAW_SEAM_SPLIT;
        end else if (tag.absent[0] && tag.absent[1]) begin
          send_own_basis_q <= other_graph_q ? BASIS_X : BASIS_Z;
        end else if (tag.absent[0]) begin
          send_own_basis_q <= BASIS_X;
        end
        send_round_q <= rebuild_form_round_i;
      end else if (rebuild_form_drain_i && !send_busy && alloc_open_q && alloc_moved_q) begin
        send_alloc_q <= 1'b1;
        send_alloc_erased_q <= 1'b1;
      end else if (event_load) begin
        if (send_alloc_q) begin
          send_alloc_q <= 1'b0;
        end else begin
          send_own_q <= 1'b0;
        end
      end
    end
  end

  // Load the allocation event first, then the round's own event
  // A seam event carries no basis that the frame unit reads, and the raw tag holds none.
  assign event_load = (send_alloc_q || send_own_q)
      && (!event_valid_q || share_rebuild_event_taken_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      if (event_load) begin
        event_valid_q <= 1'b1;
        event_q.tile <= tile_t'(TILE);
        event_q.closure <= '0;
        if (send_alloc_q) begin
          event_q.round  <= alloc_round_q;
          event_q.kind   <= RAW_ALLOC;
          event_q.basis  <= other_graph_q ? BASIS_Z : BASIS_X;
          event_q.erased <= send_alloc_erased_q;
          for (int g = 0; g < NUM_GRAPHS; g++) begin
            event_q.parity[g] <= !send_alloc_erased_q && (^parity_part_q[g]);
          end
        end else begin
          event_q.round  <= send_round_q;
          event_q.kind   <= send_own_kind_q;
          event_q.basis  <= send_own_basis_q;
          event_q.erased <= 1'b1;
          event_q.parity <= '0;
        end
      end else if (share_rebuild_event_taken_i) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  // Log a round that a lost word erases, as its first build would, and a lost row before the
  // window; an erased round only gets its fill words again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if ((form_row && newly_erased) || (prior_take && rebuild_form_payload_bad_i)) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_LOG_UNCORRECTABLE;
        fault_q.tile  <= TILE_FIELD_W'(TILE);
        fault_q.round <= rebuild_form_round_i;
      end else if (share_rebuild_fault_taken_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign form_rebuild_row_o = form_row;
  assign form_rebuild_prior_take_o = prior_take;
  assign form_rebuild_drained_o = drained;
  assign form_rebuild_send_idle_o = !send_busy;
  assign form_rebuild_no_layout_o = layout_unknown;
  assign form_rebuild_det_word_o = det_word_q;
  assign form_rebuild_summary_o = summary_q;
  assign form_rebuild_tag_o = tag_out_q;
  assign form_rebuild_raw_tag_o = raw_tag_q;
  assign form_rebuild_raw_tag_write_o = raw_tag_write_q;
  assign form_rebuild_erase_row_o = erase_row_q;
  assign form_rebuild_fill_o = fill_row;
  assign rebuild_share_event_valid_o = event_valid_q;
  assign rebuild_share_event_o = event_q;
  assign rebuild_share_fault_valid_o = fault_valid_q;
  assign rebuild_share_fault_o = fault_q;

endmodule
