// Command check pipeline

module psc_cmd_check
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned GRID_ROWS = 2,
    parameter int unsigned GRID_COLS = 4,
    parameter int unsigned RESULT_SLOT_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Command taken from the port, with the timer and register values of that cycle
    input logic                          ctrl_check_valid_i,
    input cmd_word_t                     ctrl_check_cmd_i,
    input round_t                        ctrl_check_current_i,
    input logic      [              7:0] ctrl_check_lead_i,
    input logic      [RESULT_SLOT_W-1:0] ctrl_check_slot_i,

    // Projected state of every tile
    input logic      [NUM_TILES-1:0] ctrl_check_live_i,
    input distance_t [NUM_TILES-1:0] ctrl_check_distance_i,
    input logic      [NUM_TILES-1:0] ctrl_check_open_i,
    input tile_t     [NUM_TILES-1:0] ctrl_check_partner_i,
    input round_t    [NUM_TILES-1:0] ctrl_check_end_i,
    input logic      [NUM_TILES-1:0] ctrl_check_closed_i,
    input tile_t     [NUM_TILES-1:0] ctrl_check_closed_partner_i,
    input round_t    [NUM_TILES-1:0] ctrl_check_closed_end_i,
    input round_t    [NUM_TILES-1:0] ctrl_check_last_i,
    input logic      [NUM_TILES-1:0] ctrl_check_pending_i,

    // Queue state in the decision cycle
    input logic [NUM_TILES-1:0] table_check_full_i,

    // Decision, one cycle per command
    output logic                          check_ctrl_valid_o,
    output cmd_word_t                     check_ctrl_cmd_o,
    output logic      [RESULT_SLOT_W-1:0] check_ctrl_slot_o,
    output logic                          check_ctrl_accept_o,
    output error_e                        check_ctrl_error_o,
    output logic                          check_ctrl_timed_o,
    output logic                          check_ctrl_two_tile_o,
    output logic      [    NUM_TILES-1:0] check_ctrl_close_tiles_o,
    output tile_t                         check_ctrl_tile_a_o,
    output tile_t                         check_ctrl_tile_b_o,
    output round_t                        check_ctrl_end_o,
    output logic                          check_ctrl_vertical_o,
    output logic      [              1:0] check_ctrl_seam_slot_o
);

  localparam int unsigned NumTiles = GRID_ROWS * GRID_COLS;
  localparam int unsigned RoundMsb = ROUND_W - 1;
  localparam int unsigned HorizonW = 22;

  typedef logic [NUM_TILES-1:0][NUM_TILES-1:0] pair_table_t;
  typedef logic [NUM_TILES-1:0][1:0] slot_table_t;

  // Build the neighbour tables of the grid
  function automatic pair_table_t neighbours(input bit vertical);
    pair_table_t table_out;
    table_out = '0;
    for (int row = 0; row < int'(GRID_ROWS); row++) begin
      for (int col = 0; col < int'(GRID_COLS); col++) begin
        int tile;
        tile = row * int'(GRID_COLS) + col;
        if (!vertical && (col + 1 < int'(GRID_COLS))) begin
          table_out[tile][tile+1] = 1'b1;
          table_out[tile+1][tile] = 1'b1;
        end
        if (vertical && (row + 1 < int'(GRID_ROWS))) begin
          table_out[tile][tile+int'(GRID_COLS)] = 1'b1;
          table_out[tile+int'(GRID_COLS)][tile] = 1'b1;
        end
      end
    end
    return table_out;
  endfunction

  // Tabulate the merge slot and the odd row + column flag of every tile
  function automatic slot_table_t odd_slots();
    slot_table_t table_out;
    table_out = '0;
    for (int unsigned tile = 0; tile < NumTiles; tile++) begin
      if (odd_tile(GRID_COLS, tile)) begin
        table_out[tile] = odd_tile_slot(GRID_COLS, tile);
      end
    end
    return table_out;
  endfunction

  function automatic logic [NUM_TILES-1:0] odd_tiles();
    logic [NUM_TILES-1:0] mask;
    mask = '0;
    for (int unsigned tile = 0; tile < NumTiles; tile++) begin
      mask[tile] = odd_tile(GRID_COLS, tile);
    end
    return mask;
  endfunction

  localparam pair_table_t Horizontal = neighbours(1'b0);
  localparam pair_table_t Vertical = neighbours(1'b1);
  localparam slot_table_t SeamSlot = odd_slots();
  localparam logic [NUM_TILES-1:0] OddTile = odd_tiles();

  // Round r is after round x
  function automatic logic round_after(input round_t r, input round_t x);
    round_t diff;
    diff = r - x;
    return (diff != '0) && !diff[RoundMsb];
  endfunction

  // Decode, check the fields and read the projected state of the named tiles
  logic  is_alloc;
  logic  is_merge;
  logic  is_split;
  logic  is_measure;
  logic  is_frame;
  logic  is_fence;
  logic  bad_opcode;
  logic  unsupported;
  logic  tile_a_used;
  logic  tile_b_used;
  logic  basis_used;
  logic  distance_used;
  logic  length_used;
  logic  bad_field;
  logic  bad_distance;
  tile_t tile_a;
  tile_t tile_b;

  assign is_alloc = (ctrl_check_cmd_i.opcode == OP_ALLOC);
  assign is_merge = (ctrl_check_cmd_i.opcode == OP_MERGE);
  assign is_split = (ctrl_check_cmd_i.opcode == OP_SPLIT);
  assign is_measure = (ctrl_check_cmd_i.opcode == OP_MEASURE);
  assign is_frame = (ctrl_check_cmd_i.opcode == OP_FRAME);
  assign is_fence = (ctrl_check_cmd_i.opcode == OP_FENCE);
  assign bad_opcode = !(is_alloc || is_merge || is_split || is_measure || is_frame || is_fence);
  assign unsupported = !SURGERY_EN && (is_merge || is_split);

  assign tile_a_used = !bad_opcode;
  assign tile_b_used = is_merge || is_split || is_fence;
  assign basis_used = is_alloc || is_merge || is_split || is_measure;
  assign distance_used = is_alloc;
  assign length_used = is_merge;

  always_comb begin
    bad_field = (ctrl_check_cmd_i.reserved != '0);
    if (!tile_b_used && (ctrl_check_cmd_i.tile_b != '0)) begin
      bad_field = 1'b1;
    end
    if (!basis_used && (ctrl_check_cmd_i.basis != '0)) begin
      bad_field = 1'b1;
    end
    if (!distance_used && (ctrl_check_cmd_i.distance != '0)) begin
      bad_field = 1'b1;
    end
    if (!length_used && (ctrl_check_cmd_i.length != '0)) begin
      bad_field = 1'b1;
    end
    if (tile_a_used && (32'(ctrl_check_cmd_i.tile_a) >= NumTiles)) begin
      bad_field = 1'b1;
    end
    if (tile_b_used && (32'(ctrl_check_cmd_i.tile_b) >= NumTiles)) begin
      bad_field = 1'b1;
    end
    if (ctrl_check_cmd_i.basis[1]) begin
      bad_field = 1'b1;
    end
    if ((is_merge || is_split) && (ctrl_check_cmd_i.tile_a == ctrl_check_cmd_i.tile_b)) begin
      bad_field = 1'b1;
    end
  end

  assign bad_distance = is_alloc && (!ctrl_check_cmd_i.distance[0]
      || (ctrl_check_cmd_i.distance < distance_t'(MIN_DISTANCE))
      || (ctrl_check_cmd_i.distance > distance_t'(MAX_DISTANCE)));

  // Out-of-range tile fields have already failed, so the low bits may index the tables
  assign tile_a = ctrl_check_cmd_i.tile_a[TILE_W-1:0];
  assign tile_b = ctrl_check_cmd_i.tile_b[TILE_W-1:0];

  logic s2_valid_q;
  cmd_word_t s2_cmd_q;
  logic [RESULT_SLOT_W-1:0] s2_slot_q;
  logic s2_alloc_q;
  logic s2_merge_q;
  logic s2_split_q;
  logic s2_measure_q;
  logic s2_timed_q;
  logic s2_two_tile_q;
  logic s2_bad_opcode_q;
  logic s2_unsupported_q;
  logic s2_bad_field_q;
  logic s2_bad_distance_q;
  logic s2_horizontal_q;
  logic s2_vertical_q;
  logic [1:0] s2_seam_slot_q;
  tile_t s2_tile_a_q;
  tile_t s2_tile_b_q;
  round_t s2_current_q;
  round_t s2_ahead_q;
  logic [7:0] s2_lead_q;
  round_t s2_end_q;
  round_t s2_before_q;
  logic s2_live_a_q;
  logic s2_live_b_q;
  distance_t s2_distance_a_q;
  distance_t s2_distance_b_q;
  logic s2_open_a_q;
  logic s2_open_b_q;
  tile_t s2_partner_a_q;
  tile_t s2_partner_b_q;
  round_t s2_end_a_q;
  round_t s2_end_b_q;
  logic s2_closed_a_q;
  logic s2_closed_b_q;
  tile_t s2_closed_partner_a_q;
  tile_t s2_closed_partner_b_q;
  round_t s2_closed_end_a_q;
  round_t s2_closed_end_b_q;
  round_t s2_last_a_q;
  round_t s2_last_b_q;
  logic s2_pending_a_q;
  logic s2_pending_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= ctrl_check_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl_check_valid_i) begin
      s2_cmd_q <= ctrl_check_cmd_i;
      s2_slot_q <= ctrl_check_slot_i;
      s2_alloc_q <= is_alloc;
      s2_merge_q <= is_merge && SURGERY_EN;
      s2_split_q <= is_split && SURGERY_EN;
      s2_measure_q <= is_measure;
      s2_timed_q <= is_alloc || is_merge || is_split || is_measure;
      s2_two_tile_q <= is_merge || is_split;
      s2_bad_opcode_q <= bad_opcode;
      s2_unsupported_q <= unsupported;
      s2_bad_field_q <= bad_field;
      s2_bad_distance_q <= bad_distance;
      s2_horizontal_q <= Horizontal[tile_a][tile_b];
      s2_vertical_q <= Vertical[tile_a][tile_b];
      s2_seam_slot_q <= OddTile[tile_a] ? SeamSlot[tile_a] : SeamSlot[tile_b];
      s2_tile_a_q <= tile_a;
      s2_tile_b_q <= tile_b;
      s2_current_q <= ctrl_check_current_i;
      s2_ahead_q <= ctrl_check_cmd_i.round - ctrl_check_current_i;
      s2_lead_q <= ctrl_check_lead_i;
      s2_end_q <= ctrl_check_cmd_i.round + round_t'(ctrl_check_cmd_i.length);
      s2_before_q <= ctrl_check_cmd_i.round - round_t'(1);
      s2_live_a_q <= ctrl_check_live_i[tile_a];
      s2_live_b_q <= ctrl_check_live_i[tile_b];
      s2_distance_a_q <= ctrl_check_distance_i[tile_a];
      s2_distance_b_q <= ctrl_check_distance_i[tile_b];
      s2_open_a_q <= ctrl_check_open_i[tile_a];
      s2_open_b_q <= ctrl_check_open_i[tile_b];
      s2_partner_a_q <= ctrl_check_partner_i[tile_a];
      s2_partner_b_q <= ctrl_check_partner_i[tile_b];
      s2_end_a_q <= ctrl_check_end_i[tile_a];
      s2_end_b_q <= ctrl_check_end_i[tile_b];
      s2_closed_a_q <= ctrl_check_closed_i[tile_a];
      s2_closed_b_q <= ctrl_check_closed_i[tile_b];
      s2_closed_partner_a_q <= ctrl_check_closed_partner_i[tile_a];
      s2_closed_partner_b_q <= ctrl_check_closed_partner_i[tile_b];
      s2_closed_end_a_q <= ctrl_check_closed_end_i[tile_a];
      s2_closed_end_b_q <= ctrl_check_closed_end_i[tile_b];
      s2_last_a_q <= ctrl_check_last_i[tile_a];
      s2_last_b_q <= ctrl_check_last_i[tile_b];
      s2_pending_a_q <= ctrl_check_pending_i[tile_a];
      s2_pending_b_q <= ctrl_check_pending_i[tile_b];
    end
  end

  // Check against the projected state and the rounds
  logic merge_bad_distance;
  logic merge_bad_length;
  logic not_adjacent;
  logic bad_basis;
  logic not_allocated;
  logic tile_busy;
  logic not_merged;
  logic past_lead;
  logic past_last_a;
  logic past_last_b;
  logic past_round;
  distance_t length_floor;

  assign merge_bad_distance = s2_merge_q && s2_live_a_q && s2_live_b_q
      && (s2_distance_a_q != s2_distance_b_q);
  assign length_floor = s2_live_a_q ? s2_distance_a_q : distance_t'(MIN_DISTANCE);
  assign merge_bad_length = s2_merge_q && (s2_cmd_q.length < MERGE_LEN_W'(length_floor));
  assign not_adjacent = (s2_merge_q || s2_split_q) && !s2_horizontal_q && !s2_vertical_q;

  always_comb begin
    bad_basis = 1'b0;
    if (s2_merge_q) begin
      bad_basis = (s2_cmd_q.basis == BASIS_Z) ? s2_vertical_q : s2_horizontal_q;
    end
    if (s2_split_q) begin
      bad_basis = (s2_cmd_q.basis == BASIS_Z) ? s2_horizontal_q : s2_vertical_q;
    end
  end

  assign not_allocated = ((s2_merge_q || s2_split_q) && !(s2_live_a_q && s2_live_b_q))
      || (s2_measure_q && !s2_live_a_q);

  // Close an open merge that ends before the round of a MERGE or MEASURE, on both of its tiles
  logic after_end_a;
  logic after_end_b;
  logic close_a;
  logic close_b;
  logic [NUM_TILES-1:0] close_tiles;

  assign after_end_a = round_after(s2_cmd_q.round, s2_end_a_q);
  assign after_end_b = round_after(s2_cmd_q.round, s2_end_b_q);
  assign close_a = (s2_merge_q || s2_measure_q) && s2_open_a_q && after_end_a;
  assign close_b = s2_merge_q && s2_open_b_q && after_end_b;

  always_comb begin
    close_tiles = '0;
    if (close_a) begin
      close_tiles[s2_tile_a_q] = 1'b1;
      close_tiles[s2_partner_a_q] = 1'b1;
    end
    if (close_b) begin
      close_tiles[s2_tile_b_q] = 1'b1;
      close_tiles[s2_partner_b_q] = 1'b1;
    end
  end

  // Find the same pair closed at S - 1, in the merge that this command closes or the last closed one
  // A tile with an open merge that this command does not close is busy anyway.
  logic repeat_a;
  logic repeat_b;

  assign repeat_a = s2_open_a_q ? ((s2_partner_a_q == s2_tile_b_q) && (s2_end_a_q == s2_before_q))
      : (s2_closed_a_q && (s2_closed_partner_a_q == s2_tile_b_q)
      && (s2_closed_end_a_q == s2_before_q));
  assign repeat_b = s2_open_b_q ? ((s2_partner_b_q == s2_tile_a_q) && (s2_end_b_q == s2_before_q))
      : (s2_closed_b_q && (s2_closed_partner_b_q == s2_tile_a_q)
      && (s2_closed_end_b_q == s2_before_q));

  assign tile_busy = (s2_alloc_q && s2_live_a_q)
      || (s2_merge_q && ((s2_open_a_q && !after_end_a) || (s2_open_b_q && !after_end_b)
      || repeat_a || repeat_b))
      || (s2_measure_q && s2_open_a_q && !after_end_a);
  assign not_merged = s2_split_q && !(s2_open_a_q && s2_open_b_q
      && (s2_partner_a_q == s2_tile_b_q) && (s2_partner_b_q == s2_tile_a_q)
      && (s2_cmd_q.round == s2_end_a_q));

  // Accept a round only when CMD_LEAD < round - current < 2^22
  assign past_lead = (s2_ahead_q[ROUND_W-1:HorizonW] != '0)
      || ((s2_ahead_q[HorizonW-1:8] == '0) && (s2_ahead_q[7:0] <= s2_lead_q));

  // Compare with a last command round only while the current round has not reached it
  logic last_a_open;
  logic last_b_open;
  logic after_last_a;
  logic after_last_b;

  assign last_a_open = s2_pending_a_q && !round_reached_by(s2_last_a_q, s2_current_q);
  assign last_b_open = s2_two_tile_q && s2_pending_b_q &&
      !round_reached_by(s2_last_b_q, s2_current_q);
  assign after_last_a = round_after(s2_cmd_q.round, s2_last_a_q);
  assign after_last_b = round_after(s2_cmd_q.round, s2_last_b_q);
  assign past_last_a = last_a_open && !after_last_a;
  assign past_last_b = last_b_open && !after_last_b;
  assign past_round = s2_timed_q && (past_lead || past_last_a || past_last_b);

  logic s3_valid_q;
  cmd_word_t s3_cmd_q;
  logic [RESULT_SLOT_W-1:0] s3_slot_q;
  logic s3_timed_q;
  logic s3_two_tile_q;
  logic [NUM_TILES-1:0] s3_close_tiles_q;
  tile_t s3_tile_a_q;
  tile_t s3_tile_b_q;
  round_t s3_end_q;
  logic s3_vertical_q;
  logic [1:0] s3_seam_slot_q;
  logic s3_bad_opcode_q;
  logic s3_unsupported_q;
  logic s3_bad_field_q;
  logic s3_bad_distance_q;
  logic s3_bad_length_q;
  logic s3_not_adjacent_q;
  logic s3_bad_basis_q;
  logic s3_not_allocated_q;
  logic s3_tile_busy_q;
  logic s3_not_merged_q;
  logic s3_past_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_cmd_q <= s2_cmd_q;
      s3_slot_q <= s2_slot_q;
      s3_timed_q <= s2_timed_q;
      s3_two_tile_q <= s2_two_tile_q;
      s3_close_tiles_q <= close_tiles;
      s3_tile_a_q <= s2_tile_a_q;
      s3_tile_b_q <= s2_tile_b_q;
      s3_end_q <= s2_end_q;
      s3_vertical_q <= s2_vertical_q;
      s3_seam_slot_q <= s2_seam_slot_q;
      s3_bad_opcode_q <= s2_bad_opcode_q;
      s3_unsupported_q <= s2_unsupported_q;
      s3_bad_field_q <= s2_bad_field_q;
      s3_bad_distance_q <= s2_bad_distance_q || merge_bad_distance;
      s3_bad_length_q <= merge_bad_length;
      s3_not_adjacent_q <= not_adjacent;
      s3_bad_basis_q <= bad_basis;
      s3_not_allocated_q <= not_allocated;
      s3_tile_busy_q <= tile_busy;
      s3_not_merged_q <= not_merged;
      s3_past_round_q <= past_round;
    end
  end

  // Pick the first failing check, queue space last
  logic   queue_full;
  error_e error;

  assign queue_full = s3_timed_q && (table_check_full_i[s3_tile_a_q]
      || (s3_two_tile_q && table_check_full_i[s3_tile_b_q]));

  always_comb begin
    if (s3_bad_opcode_q) begin
      error = ERR_BAD_OPCODE;
    end else if (s3_unsupported_q) begin
      error = ERR_UNSUPPORTED;
    end else if (s3_bad_field_q) begin
      error = ERR_BAD_FIELD;
    end else if (s3_bad_distance_q) begin
      error = ERR_BAD_DISTANCE;
    end else if (s3_bad_length_q) begin
      error = ERR_BAD_FIELD;
    end else if (s3_not_adjacent_q) begin
      error = ERR_NOT_ADJACENT;
    end else if (s3_bad_basis_q) begin
      error = ERR_BAD_BASIS;
    end else if (s3_not_allocated_q) begin
      error = ERR_NOT_ALLOCATED;
    end else if (s3_tile_busy_q) begin
      error = ERR_TILE_BUSY;
    end else if (s3_not_merged_q) begin
      error = ERR_NOT_MERGED;
    end else if (s3_past_round_q) begin
      error = ERR_PAST_ROUND;
    end else if (queue_full) begin
      error = ERR_QUEUE_FULL;
    end else begin
      error = ERR_NONE;
    end
  end

  assign check_ctrl_valid_o = s3_valid_q;
  assign check_ctrl_cmd_o = s3_cmd_q;
  assign check_ctrl_slot_o = s3_slot_q;
  assign check_ctrl_accept_o = (error == ERR_NONE);
  assign check_ctrl_error_o = error;
  assign check_ctrl_timed_o = s3_timed_q;
  assign check_ctrl_two_tile_o = s3_two_tile_q;
  assign check_ctrl_close_tiles_o = s3_close_tiles_q;
  assign check_ctrl_tile_a_o = s3_tile_a_q;
  assign check_ctrl_tile_b_o = s3_tile_b_q;
  assign check_ctrl_end_o = s3_end_q;
  assign check_ctrl_vertical_o = s3_vertical_q;
  assign check_ctrl_seam_slot_o = s3_seam_slot_q;

endmodule
