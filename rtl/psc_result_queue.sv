// Result slots and result order

module psc_result_queue
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic frame_queue_run_i,

    // Result slots of the command controller
    output logic                      frame_cmd_slot_free_o,
    output logic [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input  logic                      cmd_frame_slot_take_i,
    input  logic [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,

    // Checked command, its word and how it replies
    input logic                              frame_queue_check_valid_i,
    input logic         [RESULT_INDEX_W-1:0] frame_queue_check_slot_i,
    input result_word_t                      frame_queue_check_word_i,
    input logic                              frame_queue_check_release_i,
    input logic                              frame_queue_check_reply_i,
    input logic                              frame_queue_check_fence_i,
    input logic                              frame_queue_check_outcome_i,
    input logic                              frame_queue_check_measure_i,
    input logic         [     NUM_TILES-1:0] frame_queue_check_tiles_i,
    input tile_t                             frame_queue_check_low_tile_i,

    // Oldest unformed MEASURE of each tile and its readout outcome
    output logic   [NUM_TILES-1:0] queue_frame_head_valid_o,
    output basis_e [NUM_TILES-1:0] queue_frame_head_basis_o,
    input  logic   [NUM_TILES-1:0] frame_queue_form_i,
    input  logic   [NUM_TILES-1:0] frame_queue_form_value_i,
    input  logic   [NUM_TILES-1:0] frame_queue_form_untrusted_i,

    // Result stream
    output logic                res_tvalid_o,
    input  logic                res_tready_i,
    output logic [RESULT_W-1:0] res_tdata_o
);

  localparam int unsigned Slots = RESULT_SLOTS;
  localparam int unsigned CountW = RESULT_INDEX_W + 1;

  if (Slots != (1 << RESULT_INDEX_W)) begin : g_slots_check
    $error("psc_result_queue: RESULT_SLOTS must be 2^RESULT_INDEX_W");
  end

  typedef logic [RESULT_INDEX_W-1:0] slot_index_t;
  typedef logic [Slots-1:0] slot_mask_t;

  // Lowest set bit of a mask
  function automatic slot_index_t first_index(input slot_mask_t mask);
    slot_index_t index;
    index = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (mask[s]) begin
        index = slot_index_t'(s);
      end
    end
    return index;
  endfunction

  // Index of a one-hot mask
  function automatic slot_index_t onehot_index(input slot_mask_t mask);
    slot_index_t index;
    index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (mask[s]) begin
        index = index | slot_index_t'(s);
      end
    end
    return index;
  endfunction

  // Slot state
  slot_mask_t used_q;
  slot_mask_t pending_q;
  slot_mask_t formed_q;
  slot_mask_t fence_q;
  slot_mask_t outcome_q;
  slot_mask_t measure_q;
  logic [Slots-1:0][NUM_TILES-1:0] tiles_q;
  tile_t [Slots-1:0] low_tile_q;
  result_word_t [Slots-1:0] word_q;

  // Row s: the outcome slots that slot s waits for
  slot_mask_t [Slots-1:0] wait_q;

  // Row s: the waiting FENCE slots older than slot s
  slot_mask_t [Slots-1:0] older_q;

  // Output stage
  logic out_valid_q;
  result_word_t out_word_q;
  slot_index_t out_slot_q;
  logic transfer;

  assign transfer = out_valid_q && res_tready_i;

  // Checked command
  slot_mask_t check_hit;
  slot_mask_t check_overlap;
  slot_mask_t check_wait;
  logic check_push;
  logic check_pend;

  assign check_hit = frame_queue_check_valid_i ? (slot_mask_t'(1) << frame_queue_check_slot_i) : '0;

  for (genvar s = 0; s < Slots; s++) begin : g_overlap
    assign check_overlap[s] = |(tiles_q[s] & frame_queue_check_tiles_i);
  end

  assign check_wait = pending_q & outcome_q & check_overlap;

  // Send ERROR, FRAME and a FENCE with nothing outstanding to the order at once
  assign check_push = frame_queue_check_valid_i &&
      (frame_queue_check_reply_i || (frame_queue_check_fence_i && (check_wait == '0)));

  assign check_pend = frame_queue_check_valid_i &&
      (frame_queue_check_outcome_i || (frame_queue_check_fence_i && (check_wait != '0)));

  // Slot use
  slot_mask_t take_mask;
  slot_mask_t release_mask;
  slot_mask_t used_d;
  logic free_q;
  slot_index_t offer_q;

  assign take_mask = cmd_frame_slot_take_i ? (slot_mask_t'(1) << cmd_frame_slot_take_index_i) : '0;

  // Return the slot of a command without a word, and of a transferred word
  assign release_mask = (frame_queue_check_release_i ? check_hit : '0) |
      (transfer ? (slot_mask_t'(1) << out_slot_q) : '0);

  assign used_d = (used_q | take_mask) & ~release_mask;

  // Offer the lowest slot of the next cycle, so the offer already counts this cycle's take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      free_q  <= 1'b0;
      offer_q <= '0;
    end else begin
      used_q  <= used_d;
      free_q  <= frame_queue_run_i && (used_d != '1);
      offer_q <= first_index(~used_d);
    end
  end

  assign frame_cmd_slot_free_o = free_q;
  assign frame_cmd_slot_o = offer_q;

  // Ready candidates, registered
  slot_mask_t cand_q;
  slot_mask_t cand_d;
  slot_mask_t cand_fence;
  slot_mask_t cand_outcome;
  slot_mask_t fence_pick;
  slot_mask_t outcome_pick;
  slot_mask_t pick_mask;
  slot_mask_t pick_clear;
  logic [NUM_TILES-1:0] outcome_tiles;
  tile_t outcome_tile;
  logic pick;
  slot_index_t pick_slot;

  assign cand_fence   = cand_q & fence_q;
  assign cand_outcome = cand_q & ~fence_q;

  // Pick the oldest FENCE whose wait ended
  for (genvar s = 0; s < Slots; s++) begin : g_fence_pick
    assign fence_pick[s] = cand_fence[s] && ((older_q[s] & cand_fence) == '0);
  end

  // Else the OUTCOME of the lowest tile, one at most per tile since a tile's outcomes wait in turn
  always_comb begin
    outcome_tiles = '0;
    for (int s = 0; s < Slots; s++) begin
      if (cand_outcome[s]) begin
        outcome_tiles[low_tile_q[s]] = 1'b1;
      end
    end
    outcome_tile = '0;
    for (int t = NUM_TILES - 1; t >= 0; t--) begin
      if (outcome_tiles[t]) begin
        outcome_tile = tile_t'(t);
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_outcome_pick
    assign outcome_pick[s] = cand_outcome[s] && (low_tile_q[s] == outcome_tile);
  end

  // Yield the order to the checked command's word, which comes at most one cycle in three
  assign pick_mask = (cand_fence != '0) ? fence_pick : outcome_pick;
  assign pick = (cand_q != '0) && !frame_queue_check_valid_i;
  assign pick_slot = onehot_index(pick_mask);
  assign pick_clear = pick ? pick_mask : '0;

  for (genvar s = 0; s < Slots; s++) begin : g_cand
    assign cand_d[s] = pending_q[s] && formed_q[s] && (wait_q[s] == '0) && !pick_clear[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else begin
      cand_q <= cand_d;
    end
  end

  // Oldest unformed MEASURE of each tile, registered
  slot_mask_t unformed;
  slot_mask_t unformed_head;
  logic [NUM_TILES-1:0] head_valid_q;
  slot_index_t [NUM_TILES-1:0] head_slot_q;
  basis_e [NUM_TILES-1:0] head_basis_q;

  outcome_info_t [Slots-1:0] slot_info;

  assign unformed = pending_q & measure_q & ~formed_q;

  for (genvar s = 0; s < Slots; s++) begin : g_slot_info
    assign slot_info[s] = outcome_info_t'(word_q[s].info);
  end

  for (genvar s = 0; s < Slots; s++) begin : g_unformed_head
    assign unformed_head[s] = unformed[s] && ((wait_q[s] & unformed) == '0);
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_head
    slot_mask_t tile_head;
    logic [1:0] tile_basis;

    always_comb begin
      tile_head  = '0;
      tile_basis = '0;
      for (int s = 0; s < Slots; s++) begin
        if (unformed_head[s] && (low_tile_q[s] == tile_t'(t))) begin
          tile_head[s] = 1'b1;
          tile_basis   = tile_basis | slot_info[s].basis;
        end
      end
    end

    // A formed head stays here one more cycle, in which its tile cannot form again because
    // forming clears the tile's final window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[t] <= 1'b0;
        head_slot_q[t]  <= '0;
        head_basis_q[t] <= BASIS_Z;
      end else begin
        head_valid_q[t] <= (tile_head != '0);
        head_slot_q[t]  <= onehot_index(tile_head);
        head_basis_q[t] <= basis_e'(tile_basis);
      end
    end
  end

  assign queue_frame_head_valid_o = head_valid_q;
  assign queue_frame_head_basis_o = head_basis_q;

  // Formed readout outcomes
  slot_mask_t form_hit;
  slot_mask_t form_value;
  slot_mask_t form_untrusted;

  always_comb begin
    form_hit = '0;
    form_value = '0;
    form_untrusted = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (frame_queue_form_i[t]) begin
        form_hit[head_slot_q[t]] = 1'b1;
        form_value[head_slot_q[t]] = frame_queue_form_value_i[t];
        form_untrusted[head_slot_q[t]] = frame_queue_form_untrusted_i[t];
      end
    end
  end

  // Slot control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      formed_q <= '0;
      fence_q <= '0;
      outcome_q <= '0;
      measure_q <= '0;
      tiles_q <= '0;
      low_tile_q <= '0;
      wait_q <= '0;
      older_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (check_hit[s]) begin
          pending_q[s] <= check_pend;
          formed_q[s] <= frame_queue_check_fence_i;
          fence_q[s] <= frame_queue_check_fence_i;
          outcome_q[s] <= frame_queue_check_outcome_i;
          measure_q[s] <= frame_queue_check_measure_i;
          tiles_q[s] <= frame_queue_check_tiles_i;
          low_tile_q[s] <= frame_queue_check_low_tile_i;
          wait_q[s] <= check_wait;
          older_q[s] <= pending_q & fence_q;
        end else begin
          if (pick_clear[s]) begin
            pending_q[s] <= 1'b0;
          end
          if (form_hit[s]) begin
            formed_q[s] <= 1'b1;
          end
          wait_q[s]  <= wait_q[s] & ~pick_clear;
          older_q[s] <= older_q[s] & ~pick_clear;
        end
      end
    end
  end

  // Slot words
  for (genvar s = 0; s < Slots; s++) begin : g_word
    outcome_info_t formed_info;

    always_comb begin
      formed_info = slot_info[s];
      formed_info.value = form_value[s];
      formed_info.untrusted = form_untrusted[s];
    end

    always_ff @(posedge clk_i) begin
      if (check_hit[s]) begin
        word_q[s] <= frame_queue_check_word_i;
      end else if (form_hit[s]) begin
        word_q[s].info <= formed_info;
      end
    end
  end

  // Ready order
  slot_index_t [Slots-1:0] order_q;
  slot_index_t order_read_q;
  slot_index_t order_write_q;
  logic [CountW-1:0] order_count_q;
  logic order_push;
  slot_index_t order_push_slot;
  logic order_pop;
  slot_index_t order_head;

  assign order_push = check_push || pick;
  assign order_push_slot = check_push ? frame_queue_check_slot_i : pick_slot;
  assign order_head = order_q[order_read_q];

  // Load the output word when the stage is empty or its word leaves
  assign order_pop = frame_queue_run_i && (order_count_q != '0) && (!out_valid_q || res_tready_i);

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_q[order_write_q] <= order_push_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (order_pop) begin
        order_read_q <= order_read_q + 1'b1;
      end
      if (order_push != order_pop) begin
        order_count_q <= order_push ? (order_count_q + 1'b1) : (order_count_q - 1'b1);
      end
    end
  end

  // Result stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_word_q  <= '0;
      out_slot_q  <= '0;
    end else begin
      if (order_pop) begin
        out_valid_q <= 1'b1;
        out_word_q  <= word_q[order_head];
        out_slot_q  <= order_head;
      end else if (transfer) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign res_tvalid_o = out_valid_q;
  assign res_tdata_o  = out_word_q;

endmodule
