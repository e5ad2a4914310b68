// Detector builder lane, form stages

module psc_det_lane_form
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned TILE = 0,
    parameter int unsigned PAYLOAD_BITS = PAY_SYNDROME_USED
) (
    input logic clk_i,
    input logic rst_ni,

    // Round of the lane
    input logic                      lane_form_alloc_i,
    input round_t                    lane_form_alloc_round_i,
    input logic                      lane_form_round_start_i,
    input logic                      lane_form_round_done_i,
    input round_t                    lane_form_round_i,
    input round_t                    lane_form_round_next_i,
    input logic                      lane_form_starting_i,
    input logic                      lane_form_erased_i,
    input logic                      lane_form_uncorrectable_i,
    input logic                      lane_form_ready_i,
    input logic                      lane_form_capture_ready_i,
    input logic   [PAYLOAD_BITS-1:0] lane_form_payload_i,

    // Layout of the round
    input logic                              lane_form_latch_i,
    input layout_rec_t                       lane_form_active_i,
    input layout_rec_t                       lane_form_shadow_i,
    input logic                              lane_form_alloc_graph_i,
    input logic                              lane_form_readout_i,
    input logic                              lane_form_readout_graph_i,
    input logic                              lane_form_top_i,
    input logic                              lane_form_top_graph_i,
    input logic        [       MAX_ROWS-1:0] lane_form_row_mask_i,
    input logic        [PKT_STAB_STRIDE-1:0] lane_form_hcol_mask_i,
    input logic        [   MAX_DISTANCE-1:0] lane_form_qubit_mask_i,

    // Formed row and the history that fills an erased round
    output logic                                           form_lane_c1_o,
    output logic                                           form_lane_busy_o,
    output logic                                           form_lane_done_o,
    output layer_tag_t                                     form_lane_tag_o,
    output logic       [     ROW_WORDS-1:1][   WORD_W-1:0] form_lane_det_word_o,
    output logic       [     ROW_WORDS-1:1]                form_lane_summary_o,
    output logic       [    NUM_GRAPHS-1:0][STAB_BITS-1:0] form_lane_last_good_o,
    output logic       [SEAM_STAB_BITS-1:0]                form_lane_fill_seam_o,

    // Raw parity event
    output logic       lane_share_event_valid_o,
    input  logic       share_lane_event_taken_i,
    output raw_event_t lane_share_event_o,

    // Fault record
    output logic          lane_share_fault_valid_o,
    input  logic          share_lane_fault_taken_i,
    output fault_record_t lane_share_fault_o
);

  localparam int unsigned FormStepW = 3;

  localparam logic [FormStepW-1:0] FormIdle = FormStepW'(0);
  localparam logic [FormStepW-1:0] FormSummary = FormStepW'(1);
  localparam logic [FormStepW-1:0] FormParity = FormStepW'(2);
  localparam logic [FormStepW-1:0] FormEvent = FormStepW'(3);
  localparam logic [FormStepW-1:0] FormDone = FormStepW'(4);

  typedef logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_t;

  logic erased;

  // Form pipeline
  logic [FormStepW-1:0] form_step_q;
  logic form_c1;
  logic form_capture;
  logic form_c2;
  logic form_c3;
  logic form_end;
  logic event_needed;
  logic form_stall;
  stab_t stab;
  stab_t stab_q;
  logic [DATA_QUBITS-1:0] erasure;
  logic logical_q;
  logic [STAB_BITS-1:0] stab_mask;
  logic [DATA_QUBITS-1:0] readout_masked;
  logic logical;
  layer_tag_t tag;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word_q;
  logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] parity_part_q;
  logic [NUM_GRAPHS-1:0] parity_q;
  logic [ROW_WORDS-1:1] summary_q;

  // Merge state of the round
  seam_phase_e seam_phase;
  logic [1:0] seam_slot;
  side_e merged_side;
  logic seam_owner;
  logic [WORD_W-1:0] seam_word;
  logic [SEAM_STAB_BITS-1:0] fill_seam;
  logic seam_event;
  logic seam_event_start;
  basis_e seam_event_basis;
  logic seam_event_parity;
  logic [1:0] seam_event_closure;

  // Tile history
  stab_t last_good_q;
  logic unref_q;
  logic bottom_next_q;

  // Raw parity events of the round
  logic alloc_open_q;
  round_t alloc_round_q;
  logic alloc_late;
  logic alloc_due;
  logic own_due;
  logic event_issue;

  // Outputs held until taken
  logic event_valid_q;
  raw_event_t event_q;
  logic fault_valid_q;
  fault_record_t fault_q;

  // The last payload word's flag joins in the cycle it arrives, so the tag is final from C1 on
  assign erased = lane_form_erased_i;

  // Step the form stages
  assign event_needed = alloc_due || own_due;
  assign form_stall = (event_needed && event_valid_q)
      || (lane_form_uncorrectable_i && fault_valid_q);
  assign event_issue = (form_step_q == FormEvent) && !form_stall && event_needed;
  assign form_end = (form_step_q == FormEvent) && !form_stall && !(alloc_due && own_due);

  assign form_capture = (form_step_q == FormIdle) && lane_form_capture_ready_i;
  assign form_c1 = (form_step_q == FormIdle) && lane_form_ready_i;
  assign form_c2 = (form_step_q == FormSummary);
  assign form_c3 = (form_step_q == FormParity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_step_q <= FormIdle;
    end else begin
      if (lane_form_round_start_i) begin
        form_step_q <= FormIdle;
      end else if (form_c1 || form_c2 || form_c3 || form_end) begin
        form_step_q <= form_step_q + FormStepW'(1);
      end
    end
  end

  // C1: form the row
  psc_det_row u_row (
      .build_row_payload_i   (lane_form_payload_i[PAY_READOUT_USED-1:0]),
      .build_row_readout_i   (lane_form_readout_i),
      .build_row_starting_i  (lane_form_starting_i),
      .build_row_absent_i    (tag.absent),
      .build_row_blank_i     (tag.erased),
      .build_row_last_good_i (last_good_q),
      .build_row_row_mask_i  (lane_form_row_mask_i),
      .build_row_hcol_mask_i (lane_form_hcol_mask_i),
      .build_row_qubit_mask_i(lane_form_qubit_mask_i),
      .row_build_stab_o      (stab),
      .row_build_erasure_o   (erasure),
      .row_build_readout_o   (readout_masked),
      .row_build_stab_mask_o (stab_mask),
      .row_build_det_word_o  (det_word)
  );

  // Fold the measured logical's readouts
  always_comb begin
    logical = 1'b0;
    for (int k = 0; k < MAX_DISTANCE; k++) begin
      if (lane_form_readout_graph_i) begin
        logical ^= readout_masked[k];
      end else begin
        logical ^= readout_masked[k*MAX_DISTANCE];
      end
    end
  end

  // Set the layer tag
  // Its inputs hold from form C1 to the end of the round, when the history moves.
  always_comb begin
    tag = '0;
    tag.erased = erased;
    tag.readout = lane_form_readout_i;
    if (lane_form_starting_i || unref_q) begin
      tag.absent[!lane_form_alloc_graph_i] = 1'b1;
    end
    if (lane_form_readout_i) begin
      tag.absent[!lane_form_readout_graph_i] = 1'b1;
    end
    tag.bottom[!lane_form_alloc_graph_i] = bottom_next_q && !lane_form_starting_i;
    tag.top[lane_form_top_graph_i] = lane_form_top_i;

    // Keep time boundaries off absent layers, as when a MEASURE follows its ALLOC at once
    tag.bottom = tag.bottom & ~tag.absent;
    tag.top = tag.top & ~tag.absent;

    // Mark the rounds from S to E of a merge
    tag.seam_phase = seam_phase;
    tag.seam_slot = seam_slot;
    tag.merged_side = merged_side;
    tag.seam_owner = seam_owner;
  end

  // Seam fields, words and events of a merge
  if (SURGERY_EN) begin : g_seam
    psc_det_seam u_seam (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .lane_seam_round_i        (lane_form_round_i),
        .lane_seam_round_next_i   (lane_form_round_next_i),
        .lane_seam_latch_i        (lane_form_latch_i),
        .lane_seam_active_i       (lane_form_active_i),
        .lane_seam_shadow_i       (lane_form_shadow_i),
        .lane_seam_field_i        (lane_form_payload_i[PAY_SEAM_LSB+:SEAM_STAB_BITS]),
        .lane_seam_erasure_i      (lane_form_payload_i[PAY_SEAM_ERASURE_LSB+:SEAM_QUBITS]),
        .lane_seam_qubit_erasure_i(erasure),
        .lane_seam_row_mask_i     (lane_form_row_mask_i),
        .lane_seam_qubit_mask_i   (lane_form_qubit_mask_i),
        .lane_seam_capture_i      (form_capture),
        .lane_seam_c2_i           (form_c2),
        .lane_seam_round_done_i   (lane_form_round_done_i),
        .lane_seam_erased_i       (erased),
        .lane_seam_starting_i     (lane_form_starting_i),
        .lane_seam_readout_i      (lane_form_readout_i),
        .seam_lane_phase_o        (seam_phase),
        .seam_lane_slot_o         (seam_slot),
        .seam_lane_side_o         (merged_side),
        .seam_lane_owner_o        (seam_owner),
        .seam_lane_word_o         (seam_word),
        .seam_lane_fill_o         (fill_seam),
        .seam_lane_event_o        (seam_event),
        .seam_lane_event_start_o  (seam_event_start),
        .seam_lane_event_basis_o  (seam_event_basis),
        .seam_lane_event_parity_o (seam_event_parity),
        .seam_lane_event_closure_o(seam_event_closure)
    );
  end else begin : g_no_seam
    logic unused_seam;
    assign unused_seam = ^{lane_form_latch_i, lane_form_active_i, lane_form_shadow_i,
                           lane_form_round_next_i, erasure};
    assign seam_phase = SEAM_NONE;
    assign seam_slot = '0;
    assign merged_side = SIDE_WEST;
    assign seam_owner = 1'b0;
    assign seam_word = '0;
    assign fill_seam = '0;
    assign seam_event = 1'b0;
    assign seam_event_start = 1'b0;
    assign seam_event_basis = BASIS_Z;
    assign seam_event_parity = 1'b0;
    assign seam_event_closure = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stab_q <= '0;
      logical_q <= 1'b0;
      det_word_q <= '0;
    end else if (form_capture) begin
      stab_q <= stab;
      logical_q <= logical;
      det_word_q <= det_word;
    end else if (form_c2) begin
      det_word_q[ROW_WORD_SEAM] <= seam_word;
    end
  end

  // C2: summary bits and stabilizer products per row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
      parity_part_q <= '0;
    end else if (form_c2) begin
      for (int w = 1; w < ROW_WORD_SEAM; w++) begin
        summary_q[w] <= |det_word_q[w];
      end
      summary_q[ROW_WORD_SEAM] <= |seam_word;
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        for (int row = 0; row < MAX_ROWS; row++) begin
          parity_part_q[g][row] <= ^(stab_q[g][row*PKT_STAB_STRIDE+:PKT_STAB_STRIDE]
              & stab_mask[row*PKT_STAB_STRIDE+:PKT_STAB_STRIDE]);
        end
      end
    end
  end

  // C3: stabilizer products per graph
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= '0;
    end else if (form_c3) begin
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        parity_q[g] <= ^parity_part_q[g];
      end
    end
  end

  // Keep the last good row, the basis value at the allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_good_q <= '0;
      unref_q <= 1'b0;
      bottom_next_q <= 1'b0;
    end else if (lane_form_round_done_i) begin
      if (lane_form_starting_i) begin
        last_good_q <= erased ? '0 : stab_q;
        unref_q <= erased;
        bottom_next_q <= !erased;
      end else begin
        if (!erased && !lane_form_readout_i) begin
          last_good_q <= stab_q;
        end
        unref_q <= unref_q && erased;
        bottom_next_q <= unref_q && !erased;
      end
    end
  end

  // Hold the allocation event until the first round of the patch that is not erased
  // A merge start or the readout ends the wait, and the event then goes out erased, because
  // the other type's products are no longer those of round A.
  assign alloc_late = !lane_form_starting_i && (lane_form_readout_i || (seam_phase == SEAM_FIRST));
  assign alloc_due = alloc_open_q && (!erased || alloc_late);
  assign own_due = lane_form_readout_i || seam_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_open_q  <= 1'b0;
      alloc_round_q <= '0;
    end else begin
      if (lane_form_alloc_i) begin
        alloc_open_q  <= 1'b1;
        alloc_round_q <= lane_form_alloc_round_i;
      end else if (event_issue && alloc_due) begin
        alloc_open_q <= 1'b0;
      end
    end
  end

  // Raise the raw parity events and the fault record
  // A round with a held allocation event and an event of its own sends the allocation first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      if (event_issue) begin
        event_valid_q  <= 1'b1;
        event_q.tile   <= tile_t'(TILE);
        event_q.round  <= lane_form_round_i;
        event_q.erased <= erased;
        if (alloc_due) begin
          event_q.round <= alloc_round_q;
          event_q.erased <= erased || alloc_late;
          event_q.kind <= RAW_ALLOC;
          event_q.basis <= lane_form_alloc_graph_i ? BASIS_X : BASIS_Z;
          event_q.parity <= (erased || alloc_late) ? '0 : parity_q;
          event_q.closure <= '0;
        end else if (lane_form_readout_i) begin
          event_q.kind <= RAW_READOUT;
          event_q.basis <= lane_form_readout_graph_i ? BASIS_X : BASIS_Z;
          event_q.parity <= {1'b0, logical_q && !erased};
          event_q.closure <= '0;
        end else begin
          event_q.kind <= seam_event_start ? RAW_SEAM_START : RAW_SEAM_SPLIT;
          event_q.basis <= seam_event_basis;
          event_q.parity <= {1'b0, seam_event_parity && !erased};
          event_q.closure <= erased ? '0 : seam_event_closure;
        end
      end else if (share_lane_event_taken_i) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (form_end && lane_form_uncorrectable_i) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_LOG_UNCORRECTABLE;
        fault_q.tile  <= TILE_FIELD_W'(TILE);
        fault_q.round <= lane_form_round_i;
      end else if (share_lane_fault_taken_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign form_lane_c1_o = form_c1;
  assign form_lane_busy_o = (form_step_q != FormIdle);
  assign form_lane_done_o = (form_step_q == FormDone);
  assign form_lane_tag_o = tag;
  assign form_lane_det_word_o = det_word_q;
  assign form_lane_summary_o = summary_q;
  assign form_lane_last_good_o = last_good_q;
  assign form_lane_fill_seam_o = fill_seam;
  assign lane_share_event_valid_o = event_valid_q;
  assign lane_share_event_o = event_q;
  assign lane_share_fault_valid_o = fault_valid_q;
  assign lane_share_fault_o = fault_q;

endmodule
