// Detector builder lane

module psc_det_lane
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned TILE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Raw slot states and release point
    input  logic   [RING_SLOTS-1:0] link_build_valid_i,
    input  logic   [RING_SLOTS-1:0] link_build_erased_i,
    input  round_t                  link_build_released_round_i,
    output round_t                  build_link_released_round_o,

    // Promote handshake
    output logic   build_cmd_promote_o,
    output round_t build_cmd_promote_round_o,
    input  logic   cmd_build_promote_done_i,

    // Shadow and active records
    input layout_rec_t cmd_build_shadow_i,
    input layout_rec_t cmd_build_active_i,

    // Bank port
    output logic                   build_store_req_valid_o,
    input  logic                   store_build_req_ready_i,
    output logic                   build_store_req_write_o,
    output logic [BANK_ADDR_W-1:0] build_store_req_addr_o,
    output logic [     WORD_W-1:0] build_store_req_wdata_o,
    input  logic                   store_build_rsp_valid_i,
    input  logic [     WORD_W-1:0] store_build_rsp_data_i,
    input  logic                   store_build_rsp_uncorrectable_i,

    // Built round
    output logic         build_sched_built_valid_o,
    output built_round_t build_sched_built_o,

    // Raw parity event
    output logic       lane_share_event_valid_o,
    input  logic       share_lane_event_taken_i,
    output raw_event_t lane_share_event_o,

    // Fault record
    output logic          lane_share_fault_valid_o,
    input  logic          share_lane_fault_taken_i,
    output fault_record_t lane_share_fault_o
);

  localparam int unsigned PayloadBits = SURGERY_EN ? PAY_SYNDROME_USED : PAY_READOUT_USED;
  localparam int unsigned PayloadWords = (PayloadBits + WORD_W - 1) / WORD_W;
  localparam int unsigned RawFillBits = RAW_PAYLOAD_WORDS * WORD_W;
  localparam int unsigned ErasureBits = ERASURE_WORDS * WORD_W;
  localparam int unsigned StepW = 5;
  localparam int unsigned RspCountW = 4;
  localparam int unsigned FormStepW = 3;

  // Request steps: reads and fills share the raw payload steps
  localparam logic [StepW-1:0] StepFill = StepW'(0);
  localparam logic [StepW-1:0] StepLastRead = StepW'(RAW_PAYLOAD_WORDS - 1);
  localparam logic [StepW-1:0] StepRawTag = StepW'(RAW_PAYLOAD_WORDS);
  localparam logic [StepW-1:0] StepDetFirst = StepW'(RAW_PAYLOAD_WORDS + 1);
  localparam logic [StepW-1:0] StepDetHeader = StepW'(RAW_PAYLOAD_WORDS + ROW_WORDS);
  localparam logic [RspCountW-1:0] RspLast = RspCountW'(RAW_PAYLOAD_WORDS - 1);

  // Form steps
  localparam logic [FormStepW-1:0] FormIdle = FormStepW'(0);
  localparam logic [FormStepW-1:0] FormSummary = FormStepW'(1);
  localparam logic [FormStepW-1:0] FormParity = FormStepW'(2);
  localparam logic [FormStepW-1:0] FormEvent = FormStepW'(3);
  localparam logic [FormStepW-1:0] FormDone = FormStepW'(4);

  typedef enum logic [1:0] {
    LANE_FREE  = 2'd0,
    LANE_WAIT  = 2'd1,
    LANE_BUILD = 2'd2
  } lane_state_e;

  typedef logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_t;

  lane_state_e state_q;
  round_t round_q;
  round_t round_next_q;
  round_t released_q;
  logic starting_q;

  // Slot state of the waited round
  logic [SLOT_W-1:0] slot;
  logic slot_erased;
  logic slot_ready;
  logic round_start;
  logic round_done;

  // Promote and record
  logic promote_q;
  logic promote_done_q;
  distance_t distance_q;
  logic alloc_graph_q;
  logic readout_q;
  logic readout_graph_q;
  logic top_q;
  logic top_graph_q;
  logic [MAX_ROWS-1:0] row_mask_q;
  logic [PKT_STAB_STRIDE-1:0] hcol_mask_q;
  logic [MAX_DISTANCE-1:0] qubit_mask_q;

  // Fetch
  logic [PayloadBits-1:0] payload_q;
  logic [RspCountW-1:0] rsp_count_q;
  logic rsp_last;
  logic fetch_done_q;
  logic slot_erased_round_q;
  logic uncorrectable_q;
  logic erased;

  // Request register
  logic issue_active_q;
  logic issue_write_q;
  logic [StepW-1:0] step_q;
  logic issue_start;
  logic start_write;
  logic [StepW-1:0] start_step;
  logic issue_write;
  logic [StepW-1:0] issue_step;
  logic step_open;
  logic req_valid_q;
  logic req_write_q;
  logic req_last_q;
  logic [BANK_ADDR_W-1:0] req_addr_q;
  logic [WORD_W-1:0] req_wdata_q;
  logic req_load;
  logic [BANK_ADDR_W-1:0] step_addr;
  logic [WORD_W-1:0] step_wdata;
  logic [RAW_PAYLOAD_WORDS-1:0][WORD_W-1:0] raw_fill;
  logic [(1<<StepW)-1:0][WORD_W-1:0] write_word;

  // Form pipeline
  logic [FormStepW-1:0] form_step_q;
  logic form_c1;
  logic form_capture;
  logic form_c2;
  logic form_c3;
  logic form_end;
  logic event_needed;
  logic form_stall;
  stab_t closing;
  stab_t stab;
  stab_t stab_q;
  logic [DATA_QUBITS-1:0] erasure;
  logic logical_q;
  logic [DATA_QUBITS-1:0] qubit_mask;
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
  logic seam_latch;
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
  logic built_valid_q;
  built_round_t built_q;

  // Look up the slot of the waited round
  // The slot states come from flops of the link receiver, so the first request is loaded in
  // the cycle the slot turns Valid.
  assign slot = round_q[SLOT_W-1:0];
  assign slot_erased = link_build_erased_i[slot];
  assign slot_ready = link_build_valid_i[slot] || slot_erased;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_next_q <= '0;
    end else begin
      round_next_q <= round_q + round_t'(1);
    end
  end

  // Wait until the slot can no longer hold the round 64 back, which a lagging window keeps
  // Valid in the link receiver; the check runs one cycle behind the waited round.
  round_t ring_ahead;
  logic   in_ring_q;

  assign ring_ahead = round_q - link_build_released_round_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ring_q <= 1'b0;
    end else begin
      in_ring_q <= (state_q == LANE_WAIT) && (ring_ahead != '0)
          && (ring_ahead <= round_t'(RING_SLOTS));
    end
  end

  assign round_start = (state_q == LANE_WAIT) && in_ring_q && slot_ready;

  // The round ends when its detector header is taken
  assign round_done = req_valid_q && store_build_req_ready_i && req_last_q;

  // Lane control
  // The last payload word's flag joins in the cycle it arrives, so the tag is final from form C1 on.
  assign erased = slot_erased_round_q || uncorrectable_q
      || (store_build_rsp_valid_i && store_build_rsp_uncorrectable_i);
  assign event_needed = alloc_due || own_due;
  assign form_stall = (event_needed && event_valid_q) || (uncorrectable_q && fault_valid_q);
  assign event_issue = (form_step_q == FormEvent) && !form_stall && event_needed;
  assign form_end = (form_step_q == FormEvent) && !form_stall && !(alloc_due && own_due);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LANE_FREE;
      round_q <= '0;
      released_q <= '1;
      starting_q <= 1'b0;
      promote_q <= 1'b0;
      slot_erased_round_q <= 1'b0;
      built_valid_q <= 1'b0;
    end else begin
      promote_q <= 1'b0;
      built_valid_q <= 1'b0;
      unique case (state_q)
        LANE_FREE: begin
          if (init_done_i && cmd_build_shadow_i.valid && (cmd_build_shadow_i.op == OP_ALLOC)) begin
            state_q <= LANE_WAIT;
            round_q <= cmd_build_shadow_i.round;
            released_q <= cmd_build_shadow_i.round - round_t'(1);
            starting_q <= 1'b1;
          end
        end
        LANE_WAIT: begin
          if (round_start) begin
            state_q <= LANE_BUILD;
            promote_q <= 1'b1;
            slot_erased_round_q <= slot_erased;
          end
        end
        LANE_BUILD: begin
          if (round_done) begin
            state_q <= readout_q ? LANE_FREE : LANE_WAIT;
            round_q <= round_next_q;
            released_q <= round_q;
            starting_q <= 1'b0;
            built_valid_q <= 1'b1;
          end
        end
        default: begin
          state_q <= LANE_FREE;
        end
      endcase
    end
  end

  // Latch the active record when the promote is done
  // The shadow then shows the next command, which marks the round before a readout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promote_done_q <= 1'b0;
      distance_q <= '0;
      alloc_graph_q <= 1'b0;
      readout_q <= 1'b0;
      readout_graph_q <= 1'b0;
      top_q <= 1'b0;
      top_graph_q <= 1'b0;
      row_mask_q <= '0;
      hcol_mask_q <= '0;
      qubit_mask_q <= '0;
    end else begin
      if (round_start) begin
        promote_done_q <= 1'b0;
      end else if (cmd_build_promote_done_i && (state_q == LANE_BUILD)) begin
        promote_done_q <= 1'b1;
        distance_q <= cmd_build_active_i.distance;
        alloc_graph_q <= (cmd_build_active_i.basis == BASIS_X);
        readout_q <= cmd_build_active_i.readout_valid
            && (cmd_build_active_i.readout_round == round_q);
        readout_graph_q <= (cmd_build_active_i.readout_basis == BASIS_X);
        top_q <= cmd_build_shadow_i.valid && (cmd_build_shadow_i.op == OP_MEASURE)
            && (cmd_build_shadow_i.round == round_next_q);
        top_graph_q <= !(cmd_build_shadow_i.readout_basis == BASIS_X);
        for (int row = 0; row < MAX_ROWS; row++) begin
          row_mask_q[row] <= ((DIST_W + 1)'(row) <= {1'b0, cmd_build_active_i.distance});
        end
        for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
          hcol_mask_q[h] <= ((DIST_W + 1)'(2 * h + 3) <= {1'b0, cmd_build_active_i.distance});
        end
        for (int k = 0; k < MAX_DISTANCE; k++) begin
          qubit_mask_q[k] <= ((DIST_W + 1)'(k) < {1'b0, cmd_build_active_i.distance});
        end
      end
    end
  end

  // Collect the payload words in request order
  assign rsp_last = store_build_rsp_valid_i && (rsp_count_q == RspLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_count_q <= '0;
      uncorrectable_q <= 1'b0;
      fetch_done_q <= 1'b0;
    end else begin
      if (round_start) begin
        rsp_count_q <= '0;
        uncorrectable_q <= 1'b0;
        fetch_done_q <= slot_erased;
      end else if (store_build_rsp_valid_i) begin
        rsp_count_q <= rsp_count_q + RspCountW'(1);
        uncorrectable_q <= uncorrectable_q || store_build_rsp_uncorrectable_i;
        fetch_done_q <= fetch_done_q || rsp_last;
      end
    end
  end

  // Keep the payload bits that a SYNDROME or READOUT round uses
  for (genvar w = 0; w < PayloadWords; w++) begin : g_payload
    localparam int unsigned Width = (PayloadBits - w * WORD_W < WORD_W) ?
        PayloadBits - w * WORD_W : WORD_W;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        payload_q[w*WORD_W+:Width] <= '0;
      end else if (store_build_rsp_valid_i && (rsp_count_q == RspCountW'(w))) begin
        payload_q[w*WORD_W+:Width] <= store_build_rsp_data_i[Width-1:0];
      end
    end
  end

  // Fill an erased round's raw words with the last good row
  // The history moves at the end of the round, so an erased allocation round selects zero here.
  logic [RawFillBits-1:0] fill_row;

  always_comb begin
    fill_row = RawFillBits'(last_good_q);
    fill_row[PAY_SEAM_LSB+:SEAM_STAB_BITS] = fill_seam;
  end

  assign raw_fill = starting_q ? '0 : fill_row;

  // Order the writes: fill words, raw tag, detector words, detector header
  always_comb begin
    write_word = '0;
    for (int w = 0; w < RAW_PAYLOAD_WORDS; w++) begin
      write_word[StepFill+StepW'(w)] = raw_fill[w];
    end
    write_word[StepRawTag] = {{(WORD_W - $bits(layer_tag_t)) {1'b0}}, tag};
    for (int w = 1; w < ROW_WORDS; w++) begin
      write_word[StepDetFirst+StepW'(w-1)] = det_word_q[w];
    end
    write_word[StepDetHeader] = {summary_q, 1'b0, tag};
  end

  // Start a phase without a bubble: reads or fills at the round start, writes at form C1
  // A slot-erased round is already writing its fill words when form C1 comes.
  always_comb begin
    issue_start = 1'b0;
    start_write = 1'b0;
    start_step  = StepFill;
    if (round_start) begin
      issue_start = 1'b1;
      start_write = slot_erased;
    end else if (form_c1 && !slot_erased_round_q) begin
      issue_start = 1'b1;
      start_write = 1'b1;
      start_step  = erased ? StepFill : StepRawTag;
    end
  end

  assign issue_write = issue_start ? start_write : issue_write_q;
  assign issue_step  = issue_start ? start_step : step_q;

  // Hold a write until its word is formed
  always_comb begin
    step_open = 1'b1;
    if (issue_write) begin
      if (issue_step == StepRawTag) begin
        step_open = form_c1 || (form_step_q != FormIdle);
      end else if (issue_step == StepDetHeader) begin
        step_open = (form_step_q == FormDone);
      end else if (issue_step > StepRawTag) begin
        step_open = (form_step_q != FormIdle);
      end
    end
  end

  always_comb begin
    step_addr  = bank_addr(RING_RAW, slot, ROW_WORD_W'(issue_step + StepW'(1)));
    step_wdata = '0;
    if (issue_write) begin
      step_wdata = write_word[issue_step];
      if (issue_step == StepRawTag) begin
        step_addr = bank_addr(RING_RAW, slot, ROW_WORD_W'(ROW_WORD_HEADER));
      end else if (issue_step == StepDetHeader) begin
        step_addr = bank_addr(RING_DET, slot, ROW_WORD_W'(ROW_WORD_HEADER));
      end else if (issue_step > StepRawTag) begin
        step_addr = bank_addr(RING_DET, slot, ROW_WORD_W'(issue_step - StepRawTag));
      end
    end
  end

  assign req_load = (issue_start || issue_active_q) && step_open
      && (!req_valid_q || store_build_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_write_q <= 1'b0;
      step_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (issue_start || issue_active_q) begin
        issue_write_q <= issue_write;
        if (req_load) begin
          step_q <= issue_step + StepW'(1);
          issue_active_q <= (issue_step != (issue_write ? StepDetHeader : StepLastRead));
        end else begin
          step_q <= issue_step;
          issue_active_q <= 1'b1;
        end
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (store_build_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_write_q <= 1'b0;
      req_last_q  <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else if (req_load) begin
      req_write_q <= issue_write;
      req_last_q  <= issue_write && (issue_step == StepDetHeader);
      req_addr_q  <= step_addr;
      req_wdata_q <= step_wdata;
    end
  end

  assign build_store_req_valid_o = req_valid_q;
  assign build_store_req_write_o = req_write_q;
  assign build_store_req_addr_o = req_addr_q;
  assign build_store_req_wdata_o = req_wdata_q;

  // Form stages
  // Capture the C1 words in every cycle that may be C1, so that the wide enable does not wait
  // for the response flag of the last payload word, which arrives late from the bank
  assign form_capture = (form_step_q == FormIdle) && (fetch_done_q || (rsp_count_q == RspLast));

  assign form_c1 = (state_q == LANE_BUILD) && (form_step_q == FormIdle) && promote_done_q
      && (fetch_done_q || rsp_last);
  assign form_c2 = (form_step_q == FormSummary);
  assign form_c3 = (form_step_q == FormParity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_step_q <= FormIdle;
    end else begin
      if (round_start) begin
        form_step_q <= FormIdle;
      end else if (form_c1 || form_c2 || form_c3 || form_end) begin
        form_step_q <= form_step_q + FormStepW'(1);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < MAX_DISTANCE; i++) begin
      for (int j = 0; j < MAX_DISTANCE; j++) begin
        qubit_mask[i*MAX_DISTANCE+j] = qubit_mask_q[i] && qubit_mask_q[j];
      end
    end
    for (int row = 0; row < MAX_ROWS; row++) begin
      for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
        stab_mask[row*PKT_STAB_STRIDE+h] = row_mask_q[row] && hcol_mask_q[h];
      end
    end
  end

  // Close the stabilizers with the data readouts
  assign readout_masked = payload_q[PAY_READOUT_LSB+:DATA_QUBITS] & qubit_mask;

  psc_det_readout u_readout (
      .readout_i(readout_masked),
      .stab_o   (closing)
  );

  // Fold the measured logical's readouts
  always_comb begin
    logical = 1'b0;
    for (int k = 0; k < MAX_DISTANCE; k++) begin
      if (readout_graph_q) begin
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
    tag.readout = readout_q;
    if (starting_q || unref_q) begin
      tag.absent[!alloc_graph_q] = 1'b1;
    end
    if (readout_q) begin
      tag.absent[!readout_graph_q] = 1'b1;
    end
    tag.bottom[!alloc_graph_q] = bottom_next_q && !starting_q;
    tag.top[top_graph_q] = top_q;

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
  logic [1:0] seam_event_closure;

  assign seam_latch = cmd_build_promote_done_i && (state_q == LANE_BUILD);

  if (SURGERY_EN) begin : g_seam
    psc_det_seam u_seam (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .lane_seam_round_i        (round_q),
        .lane_seam_round_next_i   (round_next_q),
        .lane_seam_latch_i        (seam_latch),
        .lane_seam_active_i       (cmd_build_active_i),
        .lane_seam_shadow_i       (cmd_build_shadow_i),
        .lane_seam_field_i        (payload_q[PAY_SEAM_LSB+:SEAM_STAB_BITS]),
        .lane_seam_erasure_i      (payload_q[PAY_SEAM_ERASURE_LSB+:SEAM_QUBITS]),
        .lane_seam_qubit_erasure_i(erasure),
        .lane_seam_row_mask_i     (row_mask_q),
        .lane_seam_qubit_mask_i   (qubit_mask_q),
        .lane_seam_capture_i      (form_capture),
        .lane_seam_c2_i           (form_c2),
        .lane_seam_round_done_i   (round_done),
        .lane_seam_erased_i       (erased),
        .lane_seam_starting_i     (starting_q),
        .lane_seam_readout_i      (readout_q),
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
    logic unused_latch;
    assign unused_latch = seam_latch;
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

  // C1: select the stabilizer source
  always_comb begin
    if (readout_q) begin
      stab = closing;
      erasure = payload_q[PAY_READOUT_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
    end else begin
      stab = payload_q[PAY_STAB_Z_LSB+:NUM_GRAPHS*STAB_BITS];
      erasure = payload_q[PAY_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
    end
  end

  // C1: compare with the last good row and place the row words
  always_comb begin
    logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] det;
    logic [ErasureBits-1:0] erasure_field;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      det[g] = stab[g] & stab_mask;
      if (!starting_q) begin
        det[g] = det[g] ^ (last_good_q[g] & stab_mask);
      end
      if (tag.absent[g] || tag.erased) begin
        det[g] = '0;
      end
    end
    erasure_field = ErasureBits'(erasure);
    if (tag.erased) begin
      erasure_field = '0;
    end
    det_word = '0;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      for (int row = 0; row < MAX_ROWS; row++) begin
        for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
          det_word[ROW_WORD_DET_Z+DET_WORDS*g+row/4][DET_STRIDE*(row%4)+h] =
              det[g][row*PKT_STAB_STRIDE+h];
        end
      end
    end
    for (int w = 0; w < ERASURE_WORDS; w++) begin
      det_word[ROW_WORD_ERASURE+w] = erasure_field[w*WORD_W+:WORD_W];
    end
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
    end else if (round_done) begin
      if (starting_q) begin
        last_good_q <= erased ? '0 : stab_q;
        unref_q <= erased;
        bottom_next_q <= !erased;
      end else begin
        if (!erased && !readout_q) begin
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
  assign alloc_late = !starting_q && (readout_q || (seam_phase == SEAM_FIRST));
  assign alloc_due = alloc_open_q && (!erased || alloc_late);
  assign own_due = readout_q || seam_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_open_q <= 1'b0;
      alloc_round_q <= '0;
    end else begin
      if ((state_q == LANE_FREE) && init_done_i && cmd_build_shadow_i.valid
          && (cmd_build_shadow_i.op == OP_ALLOC)) begin
        alloc_open_q <= 1'b1;
        alloc_round_q <= cmd_build_shadow_i.round;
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
        event_q.round  <= round_q;
        event_q.erased <= erased;
        if (alloc_due) begin
          event_q.round  <= alloc_round_q;
          event_q.erased <= erased || alloc_late;
          event_q.kind   <= RAW_ALLOC;
          event_q.basis  <= alloc_graph_q ? BASIS_X : BASIS_Z;
          event_q.parity <= (erased || alloc_late) ? '0 : parity_q;
          event_q.closure <= '0;
        end else if (readout_q) begin
          event_q.kind   <= RAW_READOUT;
          event_q.basis  <= readout_graph_q ? BASIS_X : BASIS_Z;
          event_q.parity <= {1'b0, logical_q && !erased};
          event_q.closure <= '0;
        end else begin
          event_q.kind   <= seam_event_start ? RAW_SEAM_START : RAW_SEAM_SPLIT;
          event_q.basis  <= seam_event_basis;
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
      if (form_end && uncorrectable_q) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_LOG_UNCORRECTABLE;
        fault_q.tile  <= TILE_FIELD_W'(TILE);
        fault_q.round <= round_q;
      end else if (share_lane_fault_taken_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  // Report the built round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= '0;
    end else if (round_done) begin
      built_q.round <= round_q;
      built_q.tag <= tag;
      built_q.patch_start <= starting_q;
      built_q.distance <= distance_q;
    end
  end

  // Records carry fields for the link receiver and the merge checks that a lane does not read
  logic unused_record;
  assign unused_record = ^{cmd_build_shadow_i, cmd_build_active_i};

  assign build_link_released_round_o = released_q;
  assign build_cmd_promote_o = promote_q;
  assign build_cmd_promote_round_o = round_q;
  assign build_sched_built_valid_o = built_valid_q;
  assign build_sched_built_o = built_q;
  assign lane_share_event_valid_o = event_valid_q;
  assign lane_share_event_o = event_q;
  assign lane_share_fault_valid_o = fault_valid_q;
  assign lane_share_fault_o = fault_q;

endmodule
