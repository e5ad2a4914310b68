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

    // Built round, and the newest round that the lane has started
    output logic         build_sched_built_valid_o,
    output built_round_t build_sched_built_o,
    output round_t       lane_rebuild_round_o,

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
  localparam int unsigned StepW = 5;
  localparam int unsigned RspCountW = 4;

  // Request steps: reads and fills share the raw payload steps
  localparam logic [StepW-1:0] StepFill = StepW'(0);
  localparam logic [StepW-1:0] StepLastRead = StepW'(RAW_PAYLOAD_WORDS - 1);
  localparam logic [StepW-1:0] StepRawTag = StepW'(RAW_PAYLOAD_WORDS);
  localparam logic [StepW-1:0] StepDetFirst = StepW'(RAW_PAYLOAD_WORDS + 1);
  localparam logic [StepW-1:0] StepDetHeader = StepW'(RAW_PAYLOAD_WORDS + ROW_WORDS);
  localparam logic [RspCountW-1:0] RspLast = RspCountW'(RAW_PAYLOAD_WORDS - 1);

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

  // Form stages
  logic alloc_start;
  logic form_ready;
  logic form_capture_ready;
  logic seam_latch;
  logic form_c1;
  logic form_busy;
  logic form_done;
  layer_tag_t tag;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word;
  logic [ROW_WORDS-1:1] summary;
  stab_t last_good_q;
  logic [SEAM_STAB_BITS-1:0] fill_seam;

  // Built round, and the newest round that the lane has started
  logic built_valid_q;
  built_round_t built_q;
  round_t lane_round_q;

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
  assign alloc_start = (state_q == LANE_FREE) && init_done_i && cmd_build_shadow_i.valid
      && (cmd_build_shadow_i.op == OP_ALLOC);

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
      write_word[StepDetFirst+StepW'(w-1)] = det_word[w];
    end
    write_word[StepDetHeader] = {summary, 1'b0, tag};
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
        step_open = form_c1 || form_busy;
      end else if (issue_step == StepDetHeader) begin
        step_open = form_done;
      end else if (issue_step > StepRawTag) begin
        step_open = form_busy;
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
  // The C1 words are captured in every cycle that may be C1, so that the wide enable does not
  // wait for the response flag of the last payload word, which arrives late from the bank.
  assign form_ready = (state_q == LANE_BUILD) && promote_done_q && (fetch_done_q || rsp_last);
  assign form_capture_ready = fetch_done_q || (rsp_count_q == RspLast);
  assign seam_latch = cmd_build_promote_done_i && (state_q == LANE_BUILD);

  psc_det_lane_form #(
      .SURGERY_EN  (SURGERY_EN),
      .TILE        (TILE),
      .PAYLOAD_BITS(PayloadBits)
  ) u_form (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .lane_form_alloc_i        (alloc_start),
      .lane_form_alloc_round_i  (cmd_build_shadow_i.round),
      .lane_form_round_start_i  (round_start),
      .lane_form_round_done_i   (round_done),
      .lane_form_round_i        (round_q),
      .lane_form_round_next_i   (round_next_q),
      .lane_form_starting_i     (starting_q),
      .lane_form_erased_i       (erased),
      .lane_form_uncorrectable_i(uncorrectable_q),
      .lane_form_ready_i        (form_ready),
      .lane_form_capture_ready_i(form_capture_ready),
      .lane_form_payload_i      (payload_q),
      .lane_form_latch_i        (seam_latch),
      .lane_form_active_i       (cmd_build_active_i),
      .lane_form_shadow_i       (cmd_build_shadow_i),
      .lane_form_alloc_graph_i  (alloc_graph_q),
      .lane_form_readout_i      (readout_q),
      .lane_form_readout_graph_i(readout_graph_q),
      .lane_form_top_i          (top_q),
      .lane_form_top_graph_i    (top_graph_q),
      .lane_form_row_mask_i     (row_mask_q),
      .lane_form_hcol_mask_i    (hcol_mask_q),
      .lane_form_qubit_mask_i   (qubit_mask_q),
      .form_lane_c1_o           (form_c1),
      .form_lane_busy_o         (form_busy),
      .form_lane_done_o         (form_done),
      .form_lane_tag_o          (tag),
      .form_lane_det_word_o     (det_word),
      .form_lane_summary_o      (summary),
      .form_lane_last_good_o    (last_good_q),
      .form_lane_fill_seam_o    (fill_seam),
      .lane_share_event_valid_o (lane_share_event_valid_o),
      .share_lane_event_taken_i (share_lane_event_taken_i),
      .lane_share_event_o       (lane_share_event_o),
      .lane_share_fault_valid_o (lane_share_fault_valid_o),
      .share_lane_fault_taken_i (share_lane_fault_taken_i),
      .lane_share_fault_o       (lane_share_fault_o)
  );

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

  // Keep the newest started round in a flop of its own, for the slot check of the rebuild. It
  // equals the round in build, else the last built round, because round_q only moves at the end
  // of a round or while the lane is free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_round_q <= '0;
    end else if (round_start) begin
      lane_round_q <= round_q;
    end
  end


  assign build_link_released_round_o = released_q;
  assign build_cmd_promote_o = promote_q;
  assign build_cmd_promote_round_o = round_q;
  assign build_sched_built_valid_o = built_valid_q;
  assign build_sched_built_o = built_q;
  assign lane_rebuild_round_o = lane_round_q;

endmodule
