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

    // Slot owners: the link's release point and claimed raw slots, the lane's newest round
    input round_t                  link_rebuild_released_round_i,
    input logic   [RING_SLOTS-1:0] link_rebuild_claimed_i,
    input round_t                  lane_rebuild_round_i,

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

  // Read steps: the raw header, then the payload words, the detector header in place of a lost
  // raw header, and the next round's raw header when both are lost
  localparam logic [StepW-1:0] StepReadLast = StepW'(RAW_PAYLOAD_WORDS);
  localparam logic [StepW-1:0] StepReadDet = StepW'(RAW_PAYLOAD_WORDS + 1);
  localparam logic [StepW-1:0] StepReadNext = StepW'(RAW_PAYLOAD_WORDS + 2);
  localparam logic [RspCountW-1:0] RspLast = RspCountW'(RAW_PAYLOAD_WORDS);

  typedef enum logic [3:0] {
    REBUILD_IDLE  = 4'd0,
    REBUILD_READ  = 4'd1,
    REBUILD_TAG   = 4'd2,
    REBUILD_NEXT  = 4'd3,
    REBUILD_FORM  = 4'd4,
    REBUILD_SUM   = 4'd5,
    REBUILD_WRITE = 4'd6,
    REBUILD_DRAIN = 4'd7,
    REBUILD_STOP  = 4'd8
  } rebuild_state_e;

  typedef logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_t;

  // Test whether lap a is lap b plus one, modulo 2^18, without a carry chain. The bits that
  // differ must be the run from bit 0 that an increment of b flips, and a must hold only the
  // run's top bit of it, or be zero where the run covers every bit.
  function automatic logic lap_follows(lap_t a, lap_t b);
    lap_t flipped;
    lap_t run_top;
    logic run;
    flipped = a ^ b;
    run_top = flipped & ~(flipped >> 1);
    run = flipped[0] && (((flipped >> 1) & ~flipped) == '0);
    return run && (((a & flipped) == run_top) || ((flipped == '1) && (a == '0)));
  endfunction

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
  logic raw_write;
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
  logic [SLOT_W-1:0] next_slot;
  logic [(1<<StepW)-1:0][WORD_W-1:0] write_word;
  logic row_written;

  // Fetch
  logic [RspCountW-1:0] rsp_count_q;
  logic fetch_done;
  layer_tag_t tag_q;
  logic tag_bad_q;
  logic tag_lost_q;
  logic next_wanted;
  logic next_read;
  layer_tag_t next_tag_q;
  logic next_known_q;
  logic payload_bad_q;
  logic [PayloadBits-1:0] payload_q;

  // Slot check
  round_t lane_ahead;
  round_t release_ahead;
  logic lane_borrow;
  logic lane_far;
  logic slot_reused;
  logic write_blocked;
  logic stop_start;
  logic stopped;
  logic send_idle;

  // Form stage
  logic form_start;
  logic form_row;
  logic prior_take;
  logic layout_unknown;
  logic layout_stop;
  logic finish;
  logic drained;
  logic [ROW_WORDS-1:1][WORD_W-1:0] det_word;
  logic [ROW_WORDS-1:1] summary;
  layer_tag_t tag_out;
  layer_tag_t raw_tag;
  logic raw_tag_write;
  logic erase_row;
  logic [RawFillBits-1:0] fill_row;

  // Outputs
  logic rebuilt_valid_q;
  logic rebuilt_failed_q;

  // ---------------------------------------------------------------------------
  // Slot check
  // ---------------------------------------------------------------------------

  // Stop when a slot of the round may hold the round 64 later
  // The lane may have started that round in the detector ring, or the link may have claimed the
  // raw slot for it once its release point has reached the round. Both are checked when a row's
  // reads are in and in every cycle before a write is shown. A shown write blocks the lane until
  // taken.
  assign lane_ahead = lane_rebuild_round_i - round_q;
  assign release_ahead = link_rebuild_released_round_i - round_q;

  // Find the lane a ring or more ahead by laps: with a borrow out of the slot bits, the lane's
  // round is less than a ring ahead only if its lap follows the round's lap
  assign lane_borrow = lane_rebuild_round_i[SLOT_W-1:0] < round_q[SLOT_W-1:0];
  assign lane_far = lane_borrow ?
      !lap_follows(lane_rebuild_round_i[ROUND_W-1:SLOT_W], round_q[ROUND_W-1:SLOT_W])
      : (lane_rebuild_round_i[ROUND_W-1:SLOT_W] != round_q[ROUND_W-1:SLOT_W]);
  assign slot_reused = lane_far
      || (!release_ahead[ROUND_W-1] && link_rebuild_claimed_i[round_q[SLOT_W-1:0]]);
  assign write_blocked = req_valid_q && req_write_q && !hold_q && slot_reused;

  // ---------------------------------------------------------------------------
  // Bank port
  // ---------------------------------------------------------------------------

  // Give the lane every cycle that it asks for, except that a rebuild request once shown stays
  // shown until the bank takes it
  // Show a raw-ring write only when the bank takes it at once, so that the link cannot claim its
  // slot between the slot check and the write. This relies on the bank's ready not depending on
  // the request.
  assign raw_write = req_write_q && (req_addr_q[BANK_ADDR_W-1] == RING_RAW);
  assign select_rebuild = req_valid_q && !write_blocked && (hold_q || !lane_rebuild_req_valid_i)
      && (!raw_write || store_build_req_ready_i);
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
  assign form_start = (state_q == REBUILD_IDLE) && sched_build_rebuild_valid_i;

  // End a stopped rebuild once its reads are back and its events and record have gone
  // A lost header pair whose layout does not follow from the rounds around it stops the rebuild
  // as well, so that the window is aborted rather than decoded with a guessed layout.
  assign layout_stop = (state_q == REBUILD_FORM) && layout_unknown;
  assign stop_start = write_blocked || ((state_q == REBUILD_FORM) && slot_reused) || layout_stop;
  assign stopped = (state_q == REBUILD_STOP) && !req_valid_q && (owner_q == '0) && send_idle;
  assign finish = stopped || drained;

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
        rebuilt_failed_q <= stopped;
      end
      if (stop_start) begin
        state_q <= REBUILD_STOP;
      end else begin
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
              state_q <= tag_bad_q ? REBUILD_TAG : REBUILD_FORM;
            end
          end
          REBUILD_TAG: begin
            if (rebuild_rsp) begin
              state_q <= next_read ? REBUILD_NEXT : REBUILD_FORM;
            end
          end
          REBUILD_NEXT: begin
            if (rebuild_rsp) begin
              state_q <= REBUILD_FORM;
            end
          end
          REBUILD_FORM: begin
            if (prior_take) begin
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
          REBUILD_DRAIN, REBUILD_STOP: begin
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
  end

  // Take the masks of the window's distance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q   <= '0;
      row_mask_q   <= '0;
      hcol_mask_q  <= '0;
      qubit_mask_q <= '0;
    end else if (form_start) begin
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
    if (form_start || prior_take || (row_written && (rows_left_q != LAYER_COUNT_W'(1)))) begin
      issue_start = 1'b1;
    end else if ((state_q == REBUILD_READ) && fetch_done && tag_bad_q) begin
      issue_start = 1'b1;
      issue_start_step = StepReadDet;
    end else if (next_read) begin
      issue_start = 1'b1;
      issue_start_step = StepReadNext;
    end else if (state_q == REBUILD_SUM) begin
      issue_start = 1'b1;
      issue_start_write = 1'b1;
      issue_start_step = StepDetFirst;
      if (erase_row) begin
        issue_start_step = StepFill;
      end else if (raw_tag_write) begin
        issue_start_step = StepRawTag;
      end
    end
  end

  assign req_load = issue_active_q && !stop_start && (!req_valid_q || rebuild_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_write_q <= 1'b0;
      step_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (stop_start) begin
        issue_active_q <= 1'b0;
      end else if (issue_start) begin
        issue_active_q <= 1'b1;
        issue_write_q <= issue_start_write;
        step_q <= issue_start_step;
      end else if (req_load) begin
        issue_active_q <= issue_write_q ? (step_q != StepDetHeader)
            : ((step_q != StepReadLast) && (step_q != StepReadDet) && (step_q != StepReadNext));
        step_q <= step_q + StepW'(1);
      end
      if (write_blocked) begin
        req_valid_q <= 1'b0;
      end else if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (rebuild_taken) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    write_word = '0;
    for (int w = 0; w < RAW_PAYLOAD_WORDS; w++) begin
      write_word[StepFill+StepW'(w)] = fill_row[w*WORD_W+:WORD_W];
    end
    write_word[StepRawTag] = {{(WORD_W - $bits(layer_tag_t)) {1'b0}}, raw_tag};
    for (int w = 1; w < ROW_WORDS; w++) begin
      write_word[StepDetFirst+StepW'(w-1)] = det_word[w];
    end
    write_word[StepDetHeader] = {summary, 1'b0, tag_out};
  end

  assign next_slot = round_q[SLOT_W-1:0] + SLOT_W'(1);

  always_comb begin
    step_addr = bank_addr(RING_RAW, round_q[SLOT_W-1:0], ROW_WORD_W'(step_q));
    if (!issue_write_q && (step_q == StepReadDet)) begin
      step_addr = bank_addr(RING_DET, round_q[SLOT_W-1:0], ROW_WORD_W'(ROW_WORD_HEADER));
    end
    if (!issue_write_q && (step_q == StepReadNext)) begin
      step_addr = bank_addr(RING_RAW, next_slot, ROW_WORD_W'(ROW_WORD_HEADER));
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

  // Read the next round's raw header when both headers of a round are lost and the lane has
  // finished the next round; the link never writes word 0, so it holds that round's tag
  assign next_wanted = !prior_q && (lane_ahead >= round_t'(2))
      && (lane_ahead < round_t'(RING_SLOTS));
  assign next_read = (state_q == REBUILD_TAG) && rebuild_rsp && store_build_rsp_uncorrectable_i
      && next_wanted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag_q   <= '0;
      next_known_q <= 1'b0;
    end else if (state_q == REBUILD_READ) begin
      next_known_q <= 1'b0;
    end else if ((state_q == REBUILD_NEXT) && rebuild_rsp) begin
      next_tag_q   <= layer_tag_t'(store_build_rsp_data_i[$bits(layer_tag_t)-1:0]);
      next_known_q <= !store_build_rsp_uncorrectable_i;
    end
  end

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

  psc_det_rebuild_form #(
      .SURGERY_EN  (SURGERY_EN),
      .TILE        (TILE),
      .PAYLOAD_BITS(PayloadBits)
  ) u_form (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .rebuild_form_start_i        (form_start),
      .rebuild_form_first_round_i  (sched_build_rebuild_i.first_round),
      .rebuild_form_patch_first_i  (sched_build_rebuild_i.patch_first),
      .rebuild_form_ready_i        ((state_q == REBUILD_FORM) && !slot_reused),
      .rebuild_form_sum_i          (state_q == REBUILD_SUM),
      .rebuild_form_drain_i        (state_q == REBUILD_DRAIN),
      .rebuild_form_stop_i         (state_q == REBUILD_STOP),
      .rebuild_form_round_i        (round_q),
      .rebuild_form_prior_i        (prior_q),
      .rebuild_form_starting_i     (starting_q),
      .rebuild_form_tag_i          (tag_q),
      .rebuild_form_tag_bad_i      (tag_bad_q),
      .rebuild_form_tag_lost_i     (tag_lost_q),
      .rebuild_form_next_tag_i     (next_tag_q),
      .rebuild_form_next_known_i   (next_known_q),
      .rebuild_form_payload_bad_i  (payload_bad_q),
      .rebuild_form_payload_i      (payload_q),
      .rebuild_form_distance_i     (distance_q),
      .rebuild_form_row_mask_i     (row_mask_q),
      .rebuild_form_hcol_mask_i    (hcol_mask_q),
      .rebuild_form_qubit_mask_i   (qubit_mask_q),
      .form_rebuild_row_o          (form_row),
      .form_rebuild_prior_take_o   (prior_take),
      .form_rebuild_drained_o      (drained),
      .form_rebuild_send_idle_o    (send_idle),
      .form_rebuild_no_layout_o    (layout_unknown),
      .form_rebuild_det_word_o     (det_word),
      .form_rebuild_summary_o      (summary),
      .form_rebuild_tag_o          (tag_out),
      .form_rebuild_raw_tag_o      (raw_tag),
      .form_rebuild_raw_tag_write_o(raw_tag_write),
      .form_rebuild_erase_row_o    (erase_row),
      .form_rebuild_fill_o         (fill_row),
      .rebuild_share_event_valid_o (rebuild_share_event_valid_o),
      .share_rebuild_event_taken_i (share_rebuild_event_taken_i),
      .rebuild_share_event_o       (rebuild_share_event_o),
      .rebuild_share_fault_valid_o (rebuild_share_fault_valid_o),
      .share_rebuild_fault_taken_i (share_rebuild_fault_taken_i),
      .rebuild_share_fault_o       (rebuild_share_fault_o)
  );

  assign build_sched_rebuilt_valid_o  = rebuilt_valid_q;
  assign build_sched_rebuilt_failed_o = rebuilt_failed_q;

endmodule
