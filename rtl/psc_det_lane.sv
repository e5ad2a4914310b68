// Detector builder lane

module psc_det_lane
  import psc_pkg::*;
#(
    parameter int unsigned TILE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Raw slot states and release point
    input  logic   [RING_SLOTS-1:0] link_build_valid_i,
    input  logic   [RING_SLOTS-1:0] link_build_erased_i,
    output round_t                  build_link_released_round_o,

    // Promote handshake
    output logic   build_cmd_promote_o,
    output round_t build_cmd_promote_round_o,
    input  logic   cmd_build_promote_done_i,

    // Shadow record
    input logic    cmd_build_shadow_valid_i,
    input opcode_e cmd_build_shadow_op_i,
    input round_t  cmd_build_shadow_round_i,
    input basis_e  cmd_build_shadow_basis_i,

    // Active record
    input distance_t cmd_build_distance_i,
    input basis_e    cmd_build_basis_i,
    input logic      cmd_build_readout_valid_i,
    input basis_e    cmd_build_readout_basis_i,
    input round_t    cmd_build_readout_round_i,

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
    output fault_record_t lane_share_fault_o,

    output logic build_health_alloc_o
);

  localparam int unsigned PayloadWords = RAW_PAYLOAD_WORDS - 1;
  localparam int unsigned PayloadBits = PAY_READOUT_USED;
  localparam int unsigned RawFillBits = RAW_PAYLOAD_WORDS * WORD_W;
  localparam int unsigned ErasureBits = ERASURE_WORDS * WORD_W;
  localparam int unsigned StepW = 5;
  localparam int unsigned RspCountW = 4;
  localparam int unsigned FormStepW = 2;

  // Request steps
  localparam logic [StepW-1:0] StepLastRead = StepW'(RAW_PAYLOAD_WORDS - 1);
  localparam logic [StepW-1:0] StepDetHeader = StepW'(ROW_WORDS - 1);
  localparam logic [StepW-1:0] StepRawHeader = StepW'(ROW_WORDS);
  localparam logic [StepW-1:0] StepLastErased = StepW'(ROW_WORDS + RAW_PAYLOAD_WORDS);
  localparam logic [RspCountW-1:0] RspAll = RspCountW'(RAW_PAYLOAD_WORDS);
  localparam logic [FormStepW-1:0] FormLast = FormStepW'(3);

  typedef enum logic [2:0] {
    LANE_FREE  = 3'd0,
    LANE_WAIT  = 3'd1,
    LANE_FETCH = 3'd2,
    LANE_FORM  = 3'd3,
    LANE_STORE = 3'd4
  } lane_state_e;

  typedef logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_t;

  lane_state_e state_q;
  round_t round_q;
  round_t round_next_q;
  round_t released_q;
  logic starting_q;

  // Slot state of the waited round
  logic [SLOT_W-1:0] slot;
  logic [SLOT_W-1:0] slot_tag_q;
  logic slot_valid_q;
  logic slot_erased_q;
  logic slot_ready;
  logic round_start;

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
  logic slot_erased_round_q;
  logic uncorrectable_q;
  logic erased;

  // Request register
  logic issue_active_q;
  logic issue_write_q;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_last_q;
  logic req_valid_q;
  logic req_write_q;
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
  logic form_c2;
  logic form_c3;
  logic form_end;
  logic event_needed;
  logic form_stall;
  stab_t closing;
  stab_t stab_q;
  logic [DATA_QUBITS-1:0] erasure_q;
  logic logical_q;
  logic [DATA_QUBITS-1:0] qubit_mask;
  logic [STAB_BITS-1:0] stab_mask;
  logic [DATA_QUBITS-1:0] readout_masked;
  logic logical;
  layer_tag_t tag;
  layer_tag_t tag_q;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word_q;
  logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] parity_part_q;
  logic [NUM_GRAPHS-1:0] parity_q;
  logic [ROW_WORDS-1:1] summary_q;

  // Tile history
  stab_t last_good_q;
  logic unref_q;
  logic bottom_next_q;

  // Outputs held until taken
  logic event_valid_q;
  raw_event_t event_q;
  logic fault_valid_q;
  fault_record_t fault_q;
  logic built_valid_q;
  built_round_t built_q;
  logic alloc_q;
  logic store_done;

  // Sample the slot of the waited round
  assign slot = round_q[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_tag_q <= '0;
      slot_valid_q <= 1'b0;
      slot_erased_q <= 1'b0;
      round_next_q <= '0;
    end else begin
      slot_tag_q <= slot;
      slot_valid_q <= link_build_valid_i[slot];
      slot_erased_q <= link_build_erased_i[slot];
      round_next_q <= round_q + round_t'(1);
    end
  end

  // The sample belongs to the waited round only once its tag matches
  assign slot_ready = (slot_tag_q == slot) && (slot_valid_q || slot_erased_q);
  assign round_start = (state_q == LANE_WAIT) && slot_ready;

  // Lane control
  assign erased = slot_erased_round_q || uncorrectable_q;
  assign event_needed = starting_q || readout_q;
  assign form_stall = (event_needed && event_valid_q) || (uncorrectable_q && fault_valid_q);
  assign form_end = (state_q == LANE_FORM) && (form_step_q == FormLast) && !form_stall;
  assign store_done = (state_q == LANE_STORE) && !issue_active_q && !req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LANE_FREE;
      round_q <= '0;
      released_q <= '1;
      starting_q <= 1'b0;
      promote_q <= 1'b0;
      slot_erased_round_q <= 1'b0;
      form_step_q <= '0;
      built_valid_q <= 1'b0;
      alloc_q <= 1'b0;
    end else begin
      promote_q <= 1'b0;
      built_valid_q <= 1'b0;
      alloc_q <= 1'b0;
      unique case (state_q)
        LANE_FREE: begin
          if (init_done_i && cmd_build_shadow_valid_i && (cmd_build_shadow_op_i == OP_ALLOC)) begin
            state_q <= LANE_WAIT;
            round_q <= cmd_build_shadow_round_i;
            released_q <= cmd_build_shadow_round_i - round_t'(1);
            starting_q <= 1'b1;
          end
        end
        LANE_WAIT: begin
          if (slot_ready) begin
            state_q <= LANE_FETCH;
            promote_q <= 1'b1;
            slot_erased_round_q <= slot_erased_q;
          end
        end
        LANE_FETCH: begin
          if (promote_done_q && (slot_erased_round_q || (rsp_count_q == RspAll))) begin
            state_q <= LANE_FORM;
            form_step_q <= '0;
          end
        end
        LANE_FORM: begin
          if (form_step_q != FormLast) begin
            form_step_q <= form_step_q + FormStepW'(1);
          end else if (!form_stall) begin
            state_q <= LANE_STORE;
          end
        end
        LANE_STORE: begin
          if (store_done) begin
            state_q <= readout_q ? LANE_FREE : LANE_WAIT;
            round_q <= round_next_q;
            released_q <= round_q;
            starting_q <= 1'b0;
            built_valid_q <= 1'b1;
            alloc_q <= starting_q;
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
      end else if (cmd_build_promote_done_i && (state_q == LANE_FETCH)) begin
        promote_done_q <= 1'b1;
        distance_q <= cmd_build_distance_i;
        alloc_graph_q <= (cmd_build_basis_i == BASIS_X);
        readout_q <= cmd_build_readout_valid_i && (cmd_build_readout_round_i == round_q);
        readout_graph_q <= (cmd_build_readout_basis_i == BASIS_X);
        top_q <= cmd_build_shadow_valid_i && (cmd_build_shadow_op_i == OP_MEASURE)
            && (cmd_build_shadow_round_i == round_next_q);
        top_graph_q <= !(cmd_build_shadow_basis_i == BASIS_X);
        for (int row = 0; row < MAX_ROWS; row++) begin
          row_mask_q[row] <= ((DIST_W + 1)'(row) <= {1'b0, cmd_build_distance_i});
        end
        for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
          hcol_mask_q[h] <= ((DIST_W + 1)'(2 * h + 3) <= {1'b0, cmd_build_distance_i});
        end
        for (int k = 0; k < MAX_DISTANCE; k++) begin
          qubit_mask_q[k] <= ((DIST_W + 1)'(k) < {1'b0, cmd_build_distance_i});
        end
      end
    end
  end

  // Collect the payload words in request order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_count_q <= '0;
      uncorrectable_q <= 1'b0;
    end else begin
      if (round_start) begin
        rsp_count_q <= '0;
        uncorrectable_q <= 1'b0;
      end else if (store_build_rsp_valid_i) begin
        rsp_count_q <= rsp_count_q + RspCountW'(1);
        uncorrectable_q <= uncorrectable_q || store_build_rsp_uncorrectable_i;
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
  assign raw_fill = RawFillBits'(last_good_q);

  // Issue the requests of a round back to back
  always_comb begin
    write_word = '0;
    for (int w = 1; w < ROW_WORDS; w++) begin
      write_word[w-1] = det_word_q[w];
    end
    write_word[StepDetHeader] = {summary_q, 1'b0, tag_q};
    write_word[StepRawHeader] = {{(WORD_W - $bits(layer_tag_t)) {1'b0}}, tag_q};
    for (int w = 0; w < RAW_PAYLOAD_WORDS; w++) begin
      write_word[StepRawHeader+StepW'(1)+StepW'(w)] = raw_fill[w];
    end
  end

  always_comb begin
    step_addr  = bank_addr(RING_RAW, slot, ROW_WORD_W'(step_q + StepW'(1)));
    step_wdata = '0;
    if (issue_write_q) begin
      step_wdata = write_word[step_q];
      if (step_q < StepDetHeader) begin
        step_addr = bank_addr(RING_DET, slot, ROW_WORD_W'(step_q + StepW'(1)));
      end else if (step_q == StepDetHeader) begin
        step_addr = bank_addr(RING_DET, slot, ROW_WORD_W'(ROW_WORD_HEADER));
      end else if (step_q == StepRawHeader) begin
        step_addr = bank_addr(RING_RAW, slot, ROW_WORD_W'(ROW_WORD_HEADER));
      end else begin
        step_addr = bank_addr(RING_RAW, slot, ROW_WORD_W'(step_q - StepRawHeader));
      end
    end
  end

  assign req_load = issue_active_q && (!req_valid_q || store_build_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_write_q <= 1'b0;
      step_q <= '0;
      step_last_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (round_start && !slot_erased_q) begin
        issue_active_q <= 1'b1;
        issue_write_q <= 1'b0;
        step_q <= '0;
        step_last_q <= StepLastRead;
      end else if (form_end) begin
        issue_active_q <= 1'b1;
        issue_write_q <= 1'b1;
        step_q <= '0;
        step_last_q <= erased ? StepLastErased : StepRawHeader;
      end else if (req_load) begin
        step_q <= step_q + StepW'(1);
        if (step_q == step_last_q) begin
          issue_active_q <= 1'b0;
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
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else if (req_load) begin
      req_write_q <= issue_write_q;
      req_addr_q  <= step_addr;
      req_wdata_q <= step_wdata;
    end
  end

  assign build_store_req_valid_o = req_valid_q;
  assign build_store_req_write_o = req_write_q;
  assign build_store_req_addr_o = req_addr_q;
  assign build_store_req_wdata_o = req_wdata_q;

  // Form stages
  assign form_c1 = (state_q == LANE_FORM) && (form_step_q == FormStepW'(0));
  assign form_c2 = (state_q == LANE_FORM) && (form_step_q == FormStepW'(1));
  assign form_c3 = (state_q == LANE_FORM) && (form_step_q == FormStepW'(2));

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
  end

  // C1: select the stabilizer source and the erasure field
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stab_q <= '0;
      erasure_q <= '0;
      logical_q <= 1'b0;
      tag_q <= '0;
    end else if (form_c1) begin
      if (readout_q) begin
        stab_q <= closing;
        erasure_q <= payload_q[PAY_READOUT_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
      end else begin
        stab_q <= payload_q[PAY_STAB_Z_LSB+:NUM_GRAPHS*STAB_BITS];
        erasure_q <= payload_q[PAY_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
      end
      logical_q <= logical;
      tag_q <= tag;
    end
  end

  // C2: compare with the last good row and place the bits in the row words
  always_comb begin
    logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] det;
    logic [ErasureBits-1:0] erasure_field;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      det[g] = stab_q[g] & stab_mask;
      if (!starting_q) begin
        det[g] = det[g] ^ (last_good_q[g] & stab_mask);
      end
      if (tag_q.absent[g] || tag_q.erased) begin
        det[g] = '0;
      end
    end
    erasure_field = ErasureBits'(erasure_q);
    if (tag_q.erased) begin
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
      det_word_q <= '0;
      parity_part_q <= '0;
    end else if (form_c2) begin
      det_word_q <= det_word;
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        for (int row = 0; row < MAX_ROWS; row++) begin
          parity_part_q[g][row] <= ^(stab_q[g][row*PKT_STAB_STRIDE+:PKT_STAB_STRIDE]
              & stab_mask[row*PKT_STAB_STRIDE+:PKT_STAB_STRIDE]);
        end
      end
    end
  end

  // C3: summary bits and stabilizer products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
      parity_q  <= '0;
    end else if (form_c3) begin
      for (int w = 1; w < ROW_WORDS; w++) begin
        summary_q[w] <= |det_word_q[w];
      end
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
    end else if (form_end) begin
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

  // Raise the raw parity event and the fault record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      if (form_end && event_needed) begin
        event_valid_q  <= 1'b1;
        event_q.tile   <= tile_t'(TILE);
        event_q.round  <= round_q;
        event_q.erased <= erased;
        if (readout_q) begin
          event_q.kind   <= RAW_READOUT;
          event_q.basis  <= readout_graph_q ? BASIS_X : BASIS_Z;
          event_q.parity <= {1'b0, logical_q && !erased};
        end else begin
          event_q.kind   <= RAW_ALLOC;
          event_q.basis  <= alloc_graph_q ? BASIS_X : BASIS_Z;
          event_q.parity <= erased ? '0 : parity_q;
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
    end else if (store_done) begin
      built_q.round <= round_q;
      built_q.tag <= tag_q;
      built_q.patch_start <= starting_q;
      built_q.distance <= distance_q;
    end
  end

  assign build_link_released_round_o = released_q;
  assign build_cmd_promote_o = promote_q;
  assign build_cmd_promote_round_o = round_q;
  assign build_sched_built_valid_o = built_valid_q;
  assign build_sched_built_o = built_q;
  assign lane_share_event_valid_o = event_valid_q;
  assign lane_share_event_o = event_q;
  assign lane_share_fault_valid_o = fault_valid_q;
  assign lane_share_fault_o = fault_q;
  assign build_health_alloc_o = alloc_q;

endmodule
