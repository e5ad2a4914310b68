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
    input logic                              frame_queue_check_split_wait_i,

    // Splits that each slot still waits for, and merge slots that keep their record
    input logic [RESULT_SLOTS-1:0] frame_queue_split_clear_i,
    input logic [RESULT_SLOTS-1:0] frame_queue_hold_i,

    // Oldest unformed MEASURE of each tile and its readout outcome
    output logic   [NUM_TILES-1:0] queue_frame_head_valid_o,
    output basis_e [NUM_TILES-1:0] queue_frame_head_basis_o,
    input  logic   [NUM_TILES-1:0] frame_queue_form_i,
    input  logic   [NUM_TILES-1:0] frame_queue_form_value_i,
    input  logic   [NUM_TILES-1:0] frame_queue_form_untrusted_i,

    // Formed merge outcomes
    input logic [RESULT_SLOTS-1:0] frame_queue_merge_form_i,
    input logic [RESULT_SLOTS-1:0] frame_queue_merge_value_i,
    input logic [RESULT_SLOTS-1:0] frame_queue_merge_untrusted_i,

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

  // Lowest set bit of a mask, through a prefix OR of log2(Slots) steps
  function automatic slot_mask_t lowest_bit(input slot_mask_t mask);
    slot_mask_t below;
    below = mask << 1;
    for (int step = 1; step < Slots; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~below;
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

  // Slot picked in the last cycle
  logic pick_q;
  slot_mask_t pick_mask_q;

  // Next-word and output stages
  logic next_valid_q;
  slot_index_t next_slot_q;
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

  // A slot picked in the last cycle is already in the ready order
  assign check_wait = pending_q & ~pick_mask_q & outcome_q & check_overlap;

  // Send ERROR, FRAME and a FENCE with nothing outstanding to the order at once; the tiles with
  // an outstanding outcome come from a register, so the checked command meets them in one small
  // compare on the way to the order
  logic [NUM_TILES-1:0] outcome_tiles_q;
  logic check_fence_wait;

  assign check_fence_wait = ((outcome_tiles_q & frame_queue_check_tiles_i) != '0) ||
      frame_queue_check_split_wait_i;

  assign check_push = frame_queue_check_valid_i &&
      (frame_queue_check_reply_i || (frame_queue_check_fence_i && !check_fence_wait));

  assign check_pend = frame_queue_check_valid_i &&
      (frame_queue_check_outcome_i || (frame_queue_check_fence_i && check_fence_wait));

  // Slot use
  slot_mask_t take_mask;
  slot_mask_t release_d;
  slot_mask_t release_q;
  slot_mask_t used_d;
  slot_mask_t transfer_mask;
  slot_mask_t drain_q;
  logic free_q;
  slot_index_t offer_q;

  assign take_mask = cmd_frame_slot_take_i ? (slot_mask_t'(1) << cmd_frame_slot_take_index_i) : '0;
  assign transfer_mask = transfer ? (slot_mask_t'(1) << out_slot_q) : '0;

  // Return the slot of a command without a word, and of a transferred word, one cycle
  // later, which keeps the result port's ready out of the free-slot pick. A merge slot
  // whose split is still pending drains until its record is done
  assign release_d = (frame_queue_check_release_i ? check_hit : '0) |
      ((transfer_mask | drain_q) & ~frame_queue_hold_i);

  assign used_d = (used_q | take_mask) & ~release_q;

  // Offer the lowest slot of the next cycle, so the offer already counts this cycle's take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      drain_q <= '0;
      used_q <= '0;
      free_q <= 1'b0;
      offer_q <= '0;
    end else begin
      release_q <= release_d;
      drain_q <= (transfer_mask | drain_q) & frame_queue_hold_i;
      used_q <= used_d;
      free_q <= frame_queue_run_i && (used_d != '1);
      offer_q <= onehot_index(lowest_bit(~used_d));
    end
  end

  assign frame_cmd_slot_free_o = free_q;
  assign frame_cmd_slot_o = offer_q;

  // Ready candidates, registered
  slot_mask_t cand_q;
  slot_mask_t cand_d;
  logic [NUM_TILES-1:0] cand_tiles_q;
  logic [NUM_TILES-1:0] cand_tiles_d;
  slot_mask_t cand;
  slot_mask_t cand_fence;
  slot_mask_t cand_outcome;
  logic [NUM_TILES-1:0] outcome_tiles;
  logic [NUM_TILES-1:0] outcome_tile;
  slot_mask_t fence_pick;
  slot_mask_t outcome_pick;
  slot_mask_t pick_mask;
  logic pick;
  logic [NUM_TILES-1:0] pick_tile_q;
  logic [Slots-1:0][NUM_TILES-1:0] low_tiles;

  for (genvar s = 0; s < Slots; s++) begin : g_low_tiles
    assign low_tiles[s] = NUM_TILES'(1) << low_tile_q[s];
  end

  // Drop the slot picked in the last cycle, which leaves the slot state one cycle later
  assign cand = cand_q & ~pick_mask_q;
  assign cand_fence = cand & fence_q;
  assign cand_outcome = cand & ~fence_q;

  // Pick the oldest FENCE whose wait ended
  for (genvar s = 0; s < Slots; s++) begin : g_fence_pick
    assign fence_pick[s] = cand_fence[s] && ((older_q[s] & cand_fence) == '0);
  end

  // Else the OUTCOME of the lowest tile, one at most per tile since a tile's outcomes wait in turn
  assign outcome_tiles = cand_tiles_q & ~pick_tile_q;
  assign outcome_tile  = outcome_tiles & ~(outcome_tiles - NUM_TILES'(1));

  for (genvar s = 0; s < Slots; s++) begin : g_outcome_pick
    assign outcome_pick[s] = cand_outcome[s] && ((low_tiles[s] & outcome_tile) != '0);
  end

  assign pick_mask = (cand_fence != '0) ? fence_pick : outcome_pick;
  assign pick = (cand != '0);

  // Candidates of the next cycle
  for (genvar s = 0; s < Slots; s++) begin : g_cand
    assign cand_d[s] = pending_q[s] && formed_q[s] && (wait_q[s] == '0) &&
        frame_queue_split_clear_i[s] && !pick_mask_q[s];
  end

  // List the tiles with a candidate OUTCOME
  always_comb begin
    cand_tiles_d = '0;
    for (int s = 0; s < Slots; s++) begin
      if (cand_d[s] && !fence_q[s]) begin
        cand_tiles_d = cand_tiles_d | low_tiles[s];
      end
    end
  end

  // Register the pick; its slot enters the ready order in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
      cand_tiles_q <= '0;
      pick_q <= 1'b0;
      pick_mask_q <= '0;
      pick_tile_q <= '0;
    end else begin
      cand_q <= cand_d;
      cand_tiles_q <= cand_tiles_d;
      pick_q <= pick;
      pick_mask_q <= pick ? pick_mask : '0;
      pick_tile_q <= (pick && (cand_fence == '0)) ? outcome_tile : '0;
    end
  end

  // Tiles of the outcome slots that are pending and not picked in the next cycle: those of this
  // cycle less the pick, and the checked command's when it is an outcome
  logic [NUM_TILES-1:0] outcome_tiles_d;

  always_comb begin
    outcome_tiles_d = '0;
    for (int s = 0; s < Slots; s++) begin
      if (pending_q[s] && !pick_mask_q[s] && outcome_q[s] && !(pick && pick_mask[s])) begin
        outcome_tiles_d = outcome_tiles_d | tiles_q[s];
      end
    end
    if (frame_queue_check_valid_i && frame_queue_check_outcome_i) begin
      outcome_tiles_d = outcome_tiles_d | frame_queue_check_tiles_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_tiles_q <= '0;
    end else begin
      outcome_tiles_q <= outcome_tiles_d;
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

  // The head waits for the byproducts of the splits accepted before it
  for (genvar s = 0; s < Slots; s++) begin : g_unformed_head
    assign unformed_head[s] = unformed[s] && ((wait_q[s] & unformed) == '0) &&
        frame_queue_split_clear_i[s];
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
    form_hit = frame_queue_merge_form_i;
    form_value = frame_queue_merge_value_i & frame_queue_merge_form_i;
    form_untrusted = frame_queue_merge_untrusted_i & frame_queue_merge_form_i;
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
          older_q[s] <= pending_q & ~pick_mask_q & fence_q;
        end else begin
          if (pick_mask_q[s]) begin
            pending_q[s] <= 1'b0;
          end
          if (form_hit[s]) begin
            formed_q[s] <= 1'b1;
          end
          wait_q[s]  <= wait_q[s] & ~pick_mask_q;
          older_q[s] <= older_q[s] & ~pick_mask_q;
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

  // Ready order, two entries per cycle: the earlier pick, then the checked command. The
  // pointers carry a wrap bit, so that all 32 slots fit
  typedef logic [CountW-1:0] order_ptr_t;

  slot_index_t [Slots-1:0] order_q;
  order_ptr_t order_read_q;
  order_ptr_t order_write_q;
  order_ptr_t order_count;
  logic order_push;
  logic order_push_two;
  slot_index_t pick_slot;
  slot_index_t order_first;
  slot_index_t order_second;
  slot_index_t order_first_slot;
  logic order_pop;

  assign pick_slot = onehot_index(pick_mask_q);
  assign order_push = check_push || pick_q;
  assign order_push_two = check_push && pick_q;
  assign order_first_slot = pick_q ? pick_slot : frame_queue_check_slot_i;
  assign order_first = order_write_q[RESULT_INDEX_W-1:0];
  assign order_second = order_first + 1'b1;
  assign order_count = order_write_q - order_read_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Slots; e++) begin
      if (order_push && (order_first == slot_index_t'(e))) begin
        order_q[e] <= order_first_slot;
      end else if (order_push_two && (order_second == slot_index_t'(e))) begin
        order_q[e] <= frame_queue_check_slot_i;
      end
    end
  end

  // Move the oldest entry to the next-word stage when it is empty or moves on
  logic next_load;
  logic out_load;

  assign out_load = next_valid_q && (!out_valid_q || res_tready_i);
  assign next_load = frame_queue_run_i && (order_write_q != order_read_q) &&
      (!next_valid_q || out_load);
  assign order_pop = next_load;

  // Select the new write pointer late, from both increments
  order_ptr_t order_write_one;
  order_ptr_t order_write_two;

  assign order_write_one = order_write_q + order_ptr_t'(1);
  assign order_write_two = order_write_q + order_ptr_t'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_read_q  <= '0;
      order_write_q <= '0;
    end else begin
      if (order_push_two) begin
        order_write_q <= order_write_two;
      end else if (order_push) begin
        order_write_q <= order_write_one;
      end
      if (order_pop) begin
        order_read_q <= order_read_q + order_ptr_t'(1);
      end
    end
  end

  // Hold the slot index only, so that the output stage selects the word with a flop index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= '0;
    end else begin
      if (next_load) begin
        next_valid_q <= 1'b1;
        next_slot_q  <= order_q[order_read_q[RESULT_INDEX_W-1:0]];
      end else if (out_load) begin
        next_valid_q <= 1'b0;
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
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_word_q  <= word_q[next_slot_q];
        out_slot_q  <= next_slot_q;
      end else if (transfer) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign res_tvalid_o = out_valid_q;
  assign res_tdata_o  = out_word_q;

endmodule
