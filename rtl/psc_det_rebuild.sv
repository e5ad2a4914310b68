// Detector row rebuild

module psc_det_rebuild
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned TILE = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Rebuild request of the scheduler and its end
    input  logic         sched_build_rebuild_valid_i,
    input  rebuild_req_t sched_build_rebuild_i,
    output logic         build_sched_rebuilt_valid_o,
    output logic         build_sched_rebuilt_failed_o,

    // Bank port of the lane
    input  logic                   lane_rebuild_req_valid_i,
    output logic                   rebuild_lane_req_ready_o,
    input  logic                   lane_rebuild_req_write_i,
    input  logic [BANK_ADDR_W-1:0] lane_rebuild_req_addr_i,
    input  logic [     WORD_W-1:0] lane_rebuild_req_wdata_i,
    output logic                   rebuild_lane_rsp_valid_o,

    // Bank port
    output logic                   build_store_req_valid_o,
    input  logic                   store_build_req_ready_i,
    output logic                   build_store_req_write_o,
    output logic [BANK_ADDR_W-1:0] build_store_req_addr_o,
    output logic [     WORD_W-1:0] build_store_req_wdata_o,
    input  logic                   store_build_rsp_valid_i,
    input  logic [     WORD_W-1:0] store_build_rsp_data_i,
    input  logic                   store_build_rsp_uncorrectable_i,

    // Raw parity event of a newly erased round
    output logic       rebuild_share_event_valid_o,
    input  logic       share_rebuild_event_taken_i,
    output raw_event_t rebuild_share_event_o,

    // Fault record
    output logic          rebuild_share_fault_valid_o,
    input  logic          share_rebuild_fault_taken_i,
    output fault_record_t rebuild_share_fault_o
);

  localparam int unsigned PayloadBits = SURGERY_EN ? PAY_SYNDROME_USED : PAY_READOUT_USED;
  localparam int unsigned PayloadWords = (PayloadBits + WORD_W - 1) / WORD_W;
  localparam int unsigned RawFillBits = RAW_PAYLOAD_WORDS * WORD_W;
  localparam int unsigned ErasureBits = ERASURE_WORDS * WORD_W;
  localparam int unsigned StepW = 5;
  localparam int unsigned RspCountW = 4;
  localparam int unsigned OwnerDepth = 8;
  localparam int unsigned OwnerCountW = $clog2(OwnerDepth + 1);
  localparam int unsigned OwnerSlotW = $clog2(OwnerDepth);

  // Write steps as in the lane: fill words, raw tag, detector words, detector header
  localparam logic [StepW-1:0] StepFill = StepW'(0);
  localparam logic [StepW-1:0] StepRawTag = StepW'(RAW_PAYLOAD_WORDS);
  localparam logic [StepW-1:0] StepDetFirst = StepW'(RAW_PAYLOAD_WORDS + 1);
  localparam logic [StepW-1:0] StepDetHeader = StepW'(RAW_PAYLOAD_WORDS + ROW_WORDS);

  // Read steps: the raw header, then the payload words, and the detector header in place of a
  // lost raw header
  localparam logic [StepW-1:0] StepReadLast = StepW'(RAW_PAYLOAD_WORDS);
  localparam logic [StepW-1:0] StepReadDet = StepW'(RAW_PAYLOAD_WORDS + 1);
  localparam logic [RspCountW-1:0] RspLast = RspCountW'(RAW_PAYLOAD_WORDS);

  typedef enum logic [2:0] {
    REBUILD_IDLE  = 3'd0,
    REBUILD_READ  = 3'd1,
    REBUILD_TAG   = 3'd2,
    REBUILD_FORM  = 3'd3,
    REBUILD_SUM   = 3'd4,
    REBUILD_WRITE = 3'd5,
    REBUILD_DRAIN = 3'd6
  } rebuild_state_e;

  typedef logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_t;

  rebuild_state_e state_q;
  round_t round_q;
  logic [LAYER_COUNT_W-1:0] rows_left_q;
  logic prior_q;
  logic starting_q;
  logic [MAX_ROWS-1:0] row_mask_q;
  logic [PKT_STAB_STRIDE-1:0] hcol_mask_q;
  logic [MAX_DISTANCE-1:0] qubit_mask_q;
  distance_t distance_q;

  // Bank port sharing
  logic hold_q;
  logic select_rebuild;
  logic rebuild_taken;
  logic bank_read;
  logic [OwnerDepth-1:0] owner_q;
  logic [OwnerDepth-1:0] owner_next;
  logic [OwnerCountW-1:0] owner_count_q;
  logic [OwnerSlotW-1:0] owner_slot;
  logic rebuild_rsp;

  // Requests
  logic issue_start;
  logic issue_start_write;
  logic [StepW-1:0] issue_start_step;
  logic issue_active_q;
  logic issue_write_q;
  logic [StepW-1:0] step_q;
  logic req_load;
  logic req_valid_q;
  logic req_write_q;
  logic req_last_q;
  logic [BANK_ADDR_W-1:0] req_addr_q;
  logic [WORD_W-1:0] req_wdata_q;
  logic [BANK_ADDR_W-1:0] step_addr;
  logic [(1<<StepW)-1:0][WORD_W-1:0] write_word;
  logic row_written;

  // Fetch
  logic [RspCountW-1:0] rsp_count_q;
  logic fetch_done;
  layer_tag_t tag_q;
  logic tag_bad_q;
  logic tag_lost_q;
  logic payload_bad_q;
  logic [PayloadBits-1:0] payload_q;

  // Form
  logic newly_erased;
  logic ref_lost_q;
  logic blank;
  layer_tag_t raw_tag_q;
  logic raw_tag_write_q;
  logic form_stall;
  logic form_row;
  logic prior_take;
  logic finish;
  logic finish_failed;
  layer_tag_t tag;
  logic erased;
  logic readout;
  logic seam_start;
  stab_t closing;
  stab_t stab;
  logic [DATA_QUBITS-1:0] erasure;
  logic [DATA_QUBITS-1:0] qubit_mask;
  logic [STAB_BITS-1:0] stab_mask;
  logic [DATA_QUBITS-1:0] readout_masked;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word_q;
  logic [ROW_WORDS-1:1] summary_q;
  layer_tag_t tag_out_q;
  logic erase_row_q;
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

  // Outputs
  logic rebuilt_valid_q;
  logic rebuilt_failed_q;
  logic fault_valid_q;
  fault_record_t fault_q;

  // ---------------------------------------------------------------------------
  // Bank port
  // ---------------------------------------------------------------------------

  // Give the lane every cycle that it asks for, except that a rebuild request once shown stays
  // shown until the bank takes it
  assign select_rebuild = req_valid_q && (hold_q || !lane_rebuild_req_valid_i);
  assign rebuild_taken = select_rebuild && store_build_req_ready_i;
  assign rebuild_lane_req_ready_o = store_build_req_ready_i && !(req_valid_q && hold_q);

  assign build_store_req_valid_o = select_rebuild || lane_rebuild_req_valid_i;
  assign build_store_req_write_o = select_rebuild ? req_write_q : lane_rebuild_req_write_i;
  assign build_store_req_addr_o = select_rebuild ? req_addr_q : lane_rebuild_req_addr_i;
  assign build_store_req_wdata_o = select_rebuild ? req_wdata_q : lane_rebuild_req_wdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= select_rebuild && !store_build_req_ready_i;
    end
  end

  // Route each read response to its requester, in request order
  assign bank_read = build_store_req_valid_o && store_build_req_ready_i && !build_store_req_write_o;
  assign rebuild_rsp = store_build_rsp_valid_i && owner_q[0];
  assign rebuild_lane_rsp_valid_o = store_build_rsp_valid_i && !owner_q[0];

  // The checker holds the count below the depth, so the slot fits its width
  assign owner_slot = OwnerSlotW'(owner_count_q - OwnerCountW'(store_build_rsp_valid_i));

  always_comb begin
    owner_next = store_build_rsp_valid_i ? (owner_q >> 1) : owner_q;
    if (bank_read) begin
      owner_next[owner_slot] = select_rebuild;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      owner_count_q <= '0;
    end else begin
      owner_q <= owner_next;
      owner_count_q <= owner_count_q + OwnerCountW'(bank_read)
          - OwnerCountW'(store_build_rsp_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  assign fetch_done = rebuild_rsp && (rsp_count_q == RspLast);
  assign row_written = rebuild_taken && req_last_q;
  assign send_busy = send_alloc_q || send_own_q || event_valid_q;

  // A lost raw header erases its round, and the detector header gives its tag. Only a lost
  // detector header as well leaves the round without a layout, which ends the rebuild failed.
  assign newly_erased = (payload_bad_q || tag_bad_q) && !tag_q.erased;
  assign form_stall = (newly_erased && fault_valid_q) || send_alloc_q || send_own_q;
  assign prior_take = (state_q == REBUILD_FORM) && prior_q && !(payload_bad_q && fault_valid_q);
  assign form_row = (state_q == REBUILD_FORM) && !prior_q && !(tag_bad_q && tag_lost_q)
      && !form_stall;
  assign finish_failed = (state_q == REBUILD_FORM) && !prior_q && tag_bad_q && tag_lost_q
      && !send_busy;
  assign finish = finish_failed || ((state_q == REBUILD_DRAIN) && !send_busy
      && !(alloc_open_q && alloc_moved_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= REBUILD_IDLE;
      round_q <= '0;
      rows_left_q <= '0;
      prior_q <= 1'b0;
      starting_q <= 1'b0;
      rebuilt_valid_q <= 1'b0;
      rebuilt_failed_q <= 1'b0;
    end else begin
      rebuilt_valid_q <= finish;
      if (finish) begin
        rebuilt_failed_q <= finish_failed;
      end
      unique case (state_q)
        REBUILD_IDLE: begin
          if (sched_build_rebuild_valid_i) begin
            state_q <= REBUILD_READ;
            round_q <= sched_build_rebuild_i.first_round
                - round_t'(!sched_build_rebuild_i.patch_first);
            rows_left_q <= sched_build_rebuild_i.num_layers;
            prior_q <= !sched_build_rebuild_i.patch_first;
            starting_q <= sched_build_rebuild_i.patch_first;
          end
        end
        REBUILD_READ: begin
          if (fetch_done) begin
            state_q <= (tag_bad_q && !prior_q) ? REBUILD_TAG : REBUILD_FORM;
          end
        end
        REBUILD_TAG: begin
          if (rebuild_rsp) begin
            state_q <= REBUILD_FORM;
          end
        end
        REBUILD_FORM: begin
          if (finish_failed) begin
            state_q <= REBUILD_IDLE;
          end else if (prior_take) begin
            state_q <= REBUILD_READ;
            round_q <= round_q + round_t'(1);
            prior_q <= 1'b0;
          end else if (form_row) begin
            state_q <= REBUILD_SUM;
          end
        end
        REBUILD_SUM: begin
          state_q <= REBUILD_WRITE;
        end
        REBUILD_WRITE: begin
          if (row_written) begin
            if (rows_left_q == LAYER_COUNT_W'(1)) begin
              state_q <= REBUILD_DRAIN;
            end else begin
              state_q <= REBUILD_READ;
              round_q <= round_q + round_t'(1);
              rows_left_q <= rows_left_q - LAYER_COUNT_W'(1);
              starting_q <= 1'b0;
            end
          end
        end
        REBUILD_DRAIN: begin
          if (finish) begin
            state_q <= REBUILD_IDLE;
          end
        end
        default: begin
          state_q <= REBUILD_IDLE;
        end
      endcase
    end
  end

  // Take the masks of the window's distance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q <= '0;
      row_mask_q <= '0;
      hcol_mask_q <= '0;
      qubit_mask_q <= '0;
    end else if ((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) begin
      distance_q <= sched_build_rebuild_i.distance;
      for (int row = 0; row < MAX_ROWS; row++) begin
        row_mask_q[row] <= ((DIST_W + 1)'(row) <= {1'b0, sched_build_rebuild_i.distance});
      end
      for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
        hcol_mask_q[h] <= ((DIST_W + 1)'(2 * h + 3) <= {1'b0, sched_build_rebuild_i.distance});
      end
      for (int k = 0; k < MAX_DISTANCE; k++) begin
        qubit_mask_q[k] <= ((DIST_W + 1)'(k) < {1'b0, sched_build_rebuild_i.distance});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Start the reads of a row when it is entered, its writes after the summary
  // A row whose tag changed but whose data stands rewrites its raw tag and detector words.
  always_comb begin
    issue_start = 1'b0;
    issue_start_write = 1'b0;
    issue_start_step = '0;
    if (((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) || prior_take
        || (row_written && (rows_left_q != LAYER_COUNT_W'(1)))) begin
      issue_start = 1'b1;
    end else if ((state_q == REBUILD_READ) && fetch_done && tag_bad_q && !prior_q) begin
      issue_start = 1'b1;
      issue_start_step = StepReadDet;
    end else if (state_q == REBUILD_SUM) begin
      issue_start = 1'b1;
      issue_start_write = 1'b1;
      issue_start_step = StepDetFirst;
      if (erase_row_q) begin
        issue_start_step = StepFill;
      end else if (raw_tag_write_q) begin
        issue_start_step = StepRawTag;
      end
    end
  end

  assign req_load = issue_active_q && (!req_valid_q || rebuild_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_write_q <= 1'b0;
      step_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (issue_start) begin
        issue_active_q <= 1'b1;
        issue_write_q <= issue_start_write;
        step_q <= issue_start_step;
      end else if (req_load) begin
        issue_active_q <= issue_write_q ? (step_q != StepDetHeader)
            : ((step_q != StepReadLast) && (step_q != StepReadDet));
        step_q <= step_q + StepW'(1);
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (rebuild_taken) begin
        req_valid_q <= 1'b0;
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

  always_comb begin
    write_word = '0;
    for (int w = 0; w < RAW_PAYLOAD_WORDS; w++) begin
      write_word[StepFill+StepW'(w)] = fill_row[w*WORD_W+:WORD_W];
    end
    write_word[StepRawTag] = {{(WORD_W - $bits(layer_tag_t)) {1'b0}}, raw_tag_q};
    for (int w = 1; w < ROW_WORDS; w++) begin
      write_word[StepDetFirst+StepW'(w-1)] = det_word_q[w];
    end
    write_word[StepDetHeader] = {summary_q, 1'b0, tag_out_q};
  end

  always_comb begin
    step_addr = bank_addr(RING_RAW, round_q[SLOT_W-1:0], ROW_WORD_W'(step_q));
    if (!issue_write_q && (step_q == StepReadDet)) begin
      step_addr = bank_addr(RING_DET, round_q[SLOT_W-1:0], ROW_WORD_W'(ROW_WORD_HEADER));
    end
    if (issue_write_q) begin
      if (step_q < StepRawTag) begin
        step_addr = bank_addr(RING_RAW, round_q[SLOT_W-1:0], ROW_WORD_W'(step_q + StepW'(1)));
      end else if (step_q == StepRawTag) begin
        step_addr = bank_addr(RING_RAW, round_q[SLOT_W-1:0], ROW_WORD_W'(ROW_WORD_HEADER));
      end else if (step_q == StepDetHeader) begin
        step_addr = bank_addr(RING_DET, round_q[SLOT_W-1:0], ROW_WORD_W'(ROW_WORD_HEADER));
      end else begin
        step_addr = bank_addr(RING_DET, round_q[SLOT_W-1:0], ROW_WORD_W'(step_q - StepRawTag));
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
      req_write_q <= issue_write_q;
      req_last_q  <= issue_write_q && (step_q == StepDetHeader);
      req_addr_q  <= step_addr;
      req_wdata_q <= issue_write_q ? write_word[step_q] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------

  // Collect the raw header and the payload words in request order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_count_q <= '0;
      tag_q <= '0;
      tag_bad_q <= 1'b0;
      tag_lost_q <= 1'b0;
      payload_bad_q <= 1'b0;
    end else begin
      if (state_q == REBUILD_TAG) begin
        if (rebuild_rsp) begin
          tag_q <= layer_tag_t'(store_build_rsp_data_i[$bits(layer_tag_t)-1:0]);
          tag_lost_q <= store_build_rsp_uncorrectable_i;
        end
      end else if (state_q != REBUILD_READ) begin
        rsp_count_q <= '0;
      end else if (rebuild_rsp) begin
        rsp_count_q <= rsp_count_q + RspCountW'(1);
        if (rsp_count_q == '0) begin
          tag_q <= layer_tag_t'(store_build_rsp_data_i[$bits(layer_tag_t)-1:0]);
          tag_bad_q <= store_build_rsp_uncorrectable_i;
          tag_lost_q <= 1'b0;
          payload_bad_q <= 1'b0;
        end else begin
          payload_bad_q <= payload_bad_q || store_build_rsp_uncorrectable_i;
        end
      end
    end
  end

  for (genvar w = 0; w < PayloadWords; w++) begin : g_payload
    localparam int unsigned Width = (PayloadBits - w * WORD_W < WORD_W) ?
        PayloadBits - w * WORD_W : WORD_W;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        payload_q[w*WORD_W+:Width] <= '0;
      end else if (rebuild_rsp && (state_q == REBUILD_READ)
          && (rsp_count_q == RspCountW'(w + 1))) begin
        payload_q[w*WORD_W+:Width] <= store_build_rsp_data_i[Width-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Form
  // ---------------------------------------------------------------------------

  // Take the layout of the round from its raw tag; a lost word erases the round
  // In a patch's first window the other type's flags follow the erased flags again, because a
  // newly erased round A, or the first round after it that arrived, moves its bottom boundary.
  always_comb begin
    tag = tag_q;
    tag.erased = tag_q.erased || payload_bad_q || tag_bad_q;
    if (derive_q && !starting_q) begin
      tag.absent[other_graph_q] = tag_q.absent[other_graph_q] || unref_q;
      tag.bottom[other_graph_q] = bottom_next_q && !tag.absent[other_graph_q];
    end
  end

  assign erased = tag.erased && !prior_q;
  assign blank = erased || ref_lost_q;
  assign readout = tag.readout;
  assign seam_start = (tag.seam_phase == SEAM_FIRST);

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

  // Select the stabilizer source
  always_comb begin
    if (readout && !prior_q) begin
      stab = closing;
      erasure = payload_q[PAY_READOUT_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
    end else begin
      stab = payload_q[PAY_STAB_Z_LSB+:NUM_GRAPHS*STAB_BITS];
      erasure = payload_q[PAY_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
    end
  end

  // Compare with the last good row and place the row words
  always_comb begin
    logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] det;
    logic [ErasureBits-1:0] erasure_field;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      det[g] = stab[g] & stab_mask;
      if (!starting_q) begin
        det[g] = det[g] ^ (last_good_q[g] & stab_mask);
      end
      if (tag.absent[g] || blank) begin
        det[g] = '0;
      end
    end
    erasure_field = ErasureBits'(erasure);
    if (blank) begin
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
    det_word[ROW_WORD_SEAM] = seam_word;
  end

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
      raw_tag_write_q <= (tag != tag_q);
      erase_row_q <= payload_bad_q || tag_bad_q;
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
    end else if ((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) begin
      ref_lost_q <= 1'b0;
    end else if (prior_take) begin
      ref_lost_q <= payload_bad_q;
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
    end else if ((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) begin
      derive_q <= sched_build_rebuild_i.patch_first;
      unref_q <= 1'b0;
      bottom_next_q <= 1'b0;
    end else if (form_row) begin
      if (starting_q) begin
        other_graph_q <= tag_q.absent[1];
        unref_q <= erased;
        bottom_next_q <= !erased;
      end else begin
        unref_q <= unref_q && erased;
        bottom_next_q <= unref_q && !erased;
      end
    end
  end

  // Summary bits of the header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else if (state_q == REBUILD_SUM) begin
      for (int w = 1; w < ROW_WORDS; w++) begin
        summary_q[w] <= |det_word_q[w];
      end
    end
  end

  // Keep the last good row: the prior row's payload, then the rules of the lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_good_q <= '0;
    end else if ((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) begin
      last_good_q <= '0;
    end else if (prior_take) begin
      last_good_q <= payload_bad_q ? '0 : stab;
    end else if (form_row) begin
      if (starting_q) begin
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

    assign field = payload_q[PAY_SEAM_LSB+:SEAM_STAB_BITS];

    // Select the qubit on the seam's boundary edge, as the lane does
    always_comb begin
      edge_row = '0;
      edge_col = '0;
      if (tag.merged_side inside {SIDE_WEST, SIDE_SOUTH}) begin
        edge_row = ROW_W'(distance_q - distance_t'(1));
      end
      if (tag.merged_side inside {SIDE_EAST, SIDE_SOUTH}) begin
        edge_col = ROW_W'(distance_q - distance_t'(1));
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
          seam_word[SEAM_ROW_DET+:SEAM_STAB_BITS] = (field ^ last_seam_q) & row_mask_q;
        end
        if (tag.seam_owner && (tag.seam_phase == SEAM_SPLIT)) begin
          seam_word[SEAM_ROW_DET+:SEAM_QUBITS] = field[SEAM_QUBITS-1:0] & qubit_mask_q;
        end
        if (tag.seam_owner) begin
          seam_word[SEAM_ROW_ERASURE+:SEAM_QUBITS] =
              payload_q[PAY_SEAM_ERASURE_LSB+:SEAM_QUBITS] & qubit_mask_q;
        end
        seam_word[SEAM_ROW_EDGE_ERASURE] = edge_erased;
      end
    end

    // Keep the last good seam field; the seam stabilizers have no reference at S
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_seam_q <= '0;
      end else if ((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) begin
        last_seam_q <= '0;
      end else if (prior_take) begin
        last_seam_q <= payload_bad_q ? '0 : field;
      end else if (form_row) begin
        if (starting_q || seam_start) begin
          last_seam_q <= erased ? '0 : field;
        end else if (!erased && !readout) begin
          last_seam_q <= field;
        end
      end
    end

    assign fill_seam = last_seam_q;
  end else begin : g_no_seam
    logic unused_seam;
    assign unused_seam = ^{seam_start, distance_q};
    assign seam_word = '0;
    assign fill_seam = '0;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // Send the events of a newly erased round again
  // The allocation event waits for the first round of the patch that is not erased, as in the
  // lane, and goes out only when that round moved. One still held at the window's end goes out
  // erased, because its round lies beyond the rows that this rebuild derives.
  assign alloc_late = !starting_q && (readout || seam_start);
  assign alloc_send = alloc_open_q && (!erased || alloc_late) && (alloc_moved_q || newly_erased);
  assign own_send = newly_erased && (readout
      || (tag.seam_owner && (tag.seam_phase inside {SEAM_FIRST, SEAM_SPLIT})));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_round_q <= '0;
      alloc_open_q <= 1'b0;
      alloc_moved_q <= 1'b0;
    end else if ((state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i) begin
      alloc_round_q <= sched_build_rebuild_i.first_round;
      alloc_open_q <= sched_build_rebuild_i.patch_first;
      alloc_moved_q <= 1'b0;
    end else if (form_row && alloc_open_q) begin
      if (!erased || alloc_late) begin
        alloc_open_q <= 1'b0;
      end
      alloc_moved_q <= alloc_moved_q || newly_erased;
    end else if ((state_q == REBUILD_DRAIN) && !send_busy) begin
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
        send_round_q <= round_q;
      end else if ((state_q == REBUILD_DRAIN) && !send_busy && alloc_open_q && alloc_moved_q) begin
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
      if ((form_row && newly_erased) || (prior_take && payload_bad_q)) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_LOG_UNCORRECTABLE;
        fault_q.tile  <= TILE_FIELD_W'(TILE);
        fault_q.round <= round_q;
      end else if (share_rebuild_fault_taken_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign build_sched_rebuilt_valid_o = rebuilt_valid_q;
  assign build_sched_rebuilt_failed_o = rebuilt_failed_q;
  assign rebuild_share_event_valid_o = event_valid_q;
  assign rebuild_share_event_o = event_q;
  assign rebuild_share_fault_valid_o = fault_valid_q;
  assign rebuild_share_fault_o = fault_q;

endmodule
