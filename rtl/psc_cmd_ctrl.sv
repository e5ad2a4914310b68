// Command and layout controller

module psc_cmd_ctrl
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned GRID_ROWS = 2,
    parameter int unsigned GRID_COLS = 4,
    parameter int unsigned RESULT_SLOT_W = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Command stream
    input  logic             cmd_tvalid_i,
    output logic             cmd_tready_o,
    input  logic [CMD_W-1:0] cmd_tdata_i,

    // Timer and registers
    input round_t       link_cmd_round_i,
    input logic   [7:0] csr_cmd_lead_i,

    // Result slots
    input  logic                     frame_cmd_slot_free_i,
    input  logic [RESULT_SLOT_W-1:0] frame_cmd_slot_i,
    output logic                     cmd_frame_slot_take_o,
    output logic [RESULT_SLOT_W-1:0] cmd_frame_slot_take_index_o,

    // Checked commands
    output logic                          cmd_frame_valid_o,
    output cmd_word_t                     cmd_frame_cmd_o,
    output logic                          cmd_frame_accept_o,
    output error_e                        cmd_frame_error_o,
    output logic      [RESULT_SLOT_W-1:0] cmd_frame_slot_o,

    // Counter events
    output logic cmd_csr_accept_o,
    output logic cmd_csr_reject_o,

    // Promote handshake of the builder
    input  logic   [NUM_TILES-1:0] build_cmd_promote_i,
    input  round_t [NUM_TILES-1:0] build_cmd_promote_round_i,
    output logic   [NUM_TILES-1:0] cmd_build_promote_done_o,
    output logic   [NUM_TILES-1:0] cmd_build_promoted_o,

    // Shadow and active records
    output layout_rec_t [NUM_TILES-1:0] cmd_build_shadow_o,
    output layout_rec_t [NUM_TILES-1:0] cmd_build_active_o,

    // Live range of the patch that the link receives
    output logic [NUM_TILES-1:0] layout_link_live_o,
    output round_t [NUM_TILES-1:0] layout_link_alloc_round_o,
    output logic [NUM_TILES-1:0] layout_link_measure_valid_o,
    output round_t [NUM_TILES-1:0] layout_link_measure_round_o,
    output link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_link_later_o
);

  localparam int unsigned NumTiles = GRID_ROWS * GRID_COLS;
  localparam int unsigned SweepW = $clog2(NUM_TILES);
  localparam round_t StaleFirst = round_t'(1) << 21;
  localparam round_t StaleLast = round_t'(5) << 21;

  if (NumTiles > NUM_TILES || NumTiles < 2) begin : g_grid_check
    $error("psc_cmd_ctrl: the grid must hold 2 to NUM_TILES tiles");
  end

  // Round r lies 2^21 to 2^23 + 2^21 rounds behind round x
  function automatic logic round_stale(input round_t r, input round_t x);
    round_t age;
    age = x - r;
    return (age >= StaleFirst) && (age < StaleLast);
  endfunction

  // First check stage
  logic s1_valid_q;
  cmd_word_t s1_cmd_q;
  round_t s1_current_q;
  logic [7:0] s1_lead_q;
  logic [RESULT_SLOT_W-1:0] s1_slot_q;

  // Take a command when a result slot is free and no command is in the first check stage
  logic init_done_q;
  logic tready_q;
  logic take;

  assign take = cmd_tvalid_i && tready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      tready_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
      tready_q <= init_done_q && frame_cmd_slot_free_i && !take && !s1_valid_q;
    end
  end

  assign cmd_tready_o = tready_q;

  // Register the command with the timer, the lead and the slot of its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_cmd_q <= cmd_word_t'(cmd_tdata_i);
      s1_current_q <= link_cmd_round_i;
      s1_lead_q <= csr_cmd_lead_i;
      s1_slot_q <= frame_cmd_slot_i;
    end
  end

  assign cmd_frame_slot_take_o = s1_valid_q;
  assign cmd_frame_slot_take_index_o = s1_slot_q;

  // Projected state
  logic [NUM_TILES-1:0] live_q;
  distance_t [NUM_TILES-1:0] distance_q;
  logic [NUM_TILES-1:0] open_q;
  tile_t [NUM_TILES-1:0] partner_q;
  round_t [NUM_TILES-1:0] end_q;
  logic [NUM_TILES-1:0] closed_q;
  tile_t [NUM_TILES-1:0] closed_partner_q;
  round_t [NUM_TILES-1:0] closed_end_q;
  round_t [NUM_TILES-1:0] last_q;
  logic [NUM_TILES-1:0] pending_q;

  // Check pipeline
  logic check_valid;
  cmd_word_t check_cmd;
  logic [RESULT_SLOT_W-1:0] check_slot;
  logic check_accept;
  error_e check_error;
  logic check_timed;
  logic check_two_tile;
  logic [NUM_TILES-1:0] check_close_tiles;
  tile_t check_tile_a;
  tile_t check_tile_b;
  round_t check_end;
  logic check_vertical;
  logic [1:0] check_seam_slot;
  logic [NUM_TILES-1:0] table_full;

  psc_cmd_check #(
      .SURGERY_EN(SURGERY_EN),
      .GRID_ROWS(GRID_ROWS),
      .GRID_COLS(GRID_COLS),
      .RESULT_SLOT_W(RESULT_SLOT_W)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctrl_check_valid_i(s1_valid_q),
      .ctrl_check_cmd_i(s1_cmd_q),
      .ctrl_check_current_i(s1_current_q),
      .ctrl_check_lead_i(s1_lead_q),
      .ctrl_check_slot_i(s1_slot_q),
      .ctrl_check_live_i(live_q),
      .ctrl_check_distance_i(distance_q),
      .ctrl_check_open_i(open_q),
      .ctrl_check_partner_i(partner_q),
      .ctrl_check_end_i(end_q),
      .ctrl_check_closed_i(closed_q),
      .ctrl_check_closed_partner_i(closed_partner_q),
      .ctrl_check_closed_end_i(closed_end_q),
      .ctrl_check_last_i(last_q),
      .ctrl_check_pending_i(pending_q),
      .table_check_full_i(table_full),
      .check_ctrl_valid_o(check_valid),
      .check_ctrl_cmd_o(check_cmd),
      .check_ctrl_slot_o(check_slot),
      .check_ctrl_accept_o(check_accept),
      .check_ctrl_error_o(check_error),
      .check_ctrl_timed_o(check_timed),
      .check_ctrl_two_tile_o(check_two_tile),
      .check_ctrl_close_tiles_o(check_close_tiles),
      .check_ctrl_tile_a_o(check_tile_a),
      .check_ctrl_tile_b_o(check_tile_b),
      .check_ctrl_end_o(check_end),
      .check_ctrl_vertical_o(check_vertical),
      .check_ctrl_seam_slot_o(check_seam_slot)
  );

  // Commit an accepted timed command to every tile that it names
  logic commit;
  logic [NUM_TILES-1:0] commit_tiles;

  assign commit = check_valid && check_accept && check_timed;

  always_comb begin
    commit_tiles = '0;
    if (commit) begin
      commit_tiles[check_tile_a] = 1'b1;
      if (check_two_tile) begin
        commit_tiles[check_tile_b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      distance_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (commit_tiles[t] && (check_cmd.opcode == OP_ALLOC)) begin
          live_q[t] <= 1'b1;
          distance_q[t] <= check_cmd.distance;
        end
        if (commit_tiles[t] && (check_cmd.opcode == OP_MEASURE)) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  // Retire a last command round once the current round has reached it, one tile a cycle
  round_t current_q;
  logic [SweepW-1:0] sweep_q;
  logic sweep_retire;

  assign sweep_retire = pending_q[sweep_q] && round_reached_by(last_q[sweep_q], current_q);

  // Forget a merge whose E lies 2^21 to 2^23 + 2^21 rounds behind the current round
  // Past that, a round compare with E modulo 2^24 would call a valid command's round not after E
  // or the same pair's next merge. Both tiles of an open merge are cleared together.
  logic stale_open;
  logic stale_closed;
  logic [NUM_TILES-1:0] stale_open_tiles;

  assign stale_open   = open_q[sweep_q] && round_stale(end_q[sweep_q], current_q);
  assign stale_closed = closed_q[sweep_q] && round_stale(closed_end_q[sweep_q], current_q);

  always_comb begin
    stale_open_tiles = '0;
    if (stale_open) begin
      stale_open_tiles[sweep_q] = 1'b1;
      stale_open_tiles[partner_q[sweep_q]] = 1'b1;
    end
  end

  // Close the merges that the command ends, then apply its own effect
  // A closing command and a SPLIT both leave the merge as the tile's last closed merge, and an
  // implicit close makes E the last command round of the partner tile, as the SPLIT would have.
  logic [NUM_TILES-1:0] close_tiles;

  assign close_tiles = commit ? check_close_tiles : '0;

  // Merge state exists in variant A only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      partner_q <= '0;
      end_q <= '0;
      closed_q <= '0;
      closed_partner_q <= '0;
      closed_end_q <= '0;
    end else if (SURGERY_EN) begin
      if (stale_closed) begin
        closed_q[sweep_q] <= 1'b0;
      end
      for (int t = 0; t < NUM_TILES; t++) begin
        if (stale_open_tiles[t]) begin
          open_q[t] <= 1'b0;
        end
        if (close_tiles[t] || (commit_tiles[t] && (check_cmd.opcode == OP_SPLIT))) begin
          open_q[t] <= 1'b0;
          closed_q[t] <= 1'b1;
          closed_partner_q[t] <= partner_q[t];
          closed_end_q[t] <= end_q[t];
        end
        if (commit_tiles[t] && (check_cmd.opcode == OP_MERGE)) begin
          open_q[t] <= 1'b1;
          partner_q[t] <= (check_tile_a == tile_t'(t)) ? check_tile_b : check_tile_a;
          end_q[t] <= check_end;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      sweep_q <= '0;
      last_q <= '0;
      pending_q <= '0;
    end else begin
      current_q <= link_cmd_round_i;
      sweep_q   <= sweep_q + 1'b1;
      if (sweep_retire) begin
        pending_q[sweep_q] <= 1'b0;
      end
      for (int t = 0; t < NUM_TILES; t++) begin
        if (SURGERY_EN && close_tiles[t]) begin
          last_q[t] <= end_q[t];
          pending_q[t] <= 1'b1;
        end
        if (commit_tiles[t]) begin
          last_q[t] <= check_cmd.round;
          pending_q[t] <= 1'b1;
        end
      end
    end
  end

  // Register the push, which reaches the queues one cycle after the projected state
  logic push_q;
  logic [NUM_TILES-1:0] push_tiles_q;
  logic push_two_tile_q;
  tile_t push_tile_a_q;
  tile_t push_tile_b_q;
  opcode_e push_op_q;
  round_t push_round_q;
  basis_e push_basis_q;
  distance_t push_distance_q;
  round_t push_end_q;
  logic push_vertical_q;
  logic [1:0] push_seam_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      push_tiles_q <= '0;
    end else begin
      push_q <= commit;
      push_tiles_q <= commit_tiles;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      push_two_tile_q <= check_two_tile;
      push_tile_a_q <= check_tile_a;
      push_tile_b_q <= check_tile_b;
      push_op_q <= opcode_e'(check_cmd.opcode);
      push_round_q <= check_cmd.round;
      push_basis_q <= basis_e'(check_cmd.basis);
      push_distance_q <= check_cmd.distance;
      push_end_q <= check_end;
      push_vertical_q <= check_vertical;
      push_seam_slot_q <= check_seam_slot;
    end
  end

  // Timed queues and layout table
  psc_layout_table #(
      .SURGERY_EN(SURGERY_EN)
  ) u_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctrl_table_push_i(push_q),
      .ctrl_table_push_tiles_i(push_tiles_q),
      .ctrl_table_two_tile_i(push_two_tile_q),
      .ctrl_table_tile_a_i(push_tile_a_q),
      .ctrl_table_tile_b_i(push_tile_b_q),
      .ctrl_table_op_i(push_op_q),
      .ctrl_table_round_i(push_round_q),
      .ctrl_table_basis_i(push_basis_q),
      .ctrl_table_distance_i(push_distance_q),
      .ctrl_table_end_i(push_end_q),
      .ctrl_table_vertical_i(push_vertical_q),
      .ctrl_table_seam_slot_i(push_seam_slot_q),
      .table_ctrl_full_o(table_full),
      .build_cmd_promote_i(build_cmd_promote_i),
      .build_cmd_promote_round_i(build_cmd_promote_round_i),
      .cmd_build_promote_done_o(cmd_build_promote_done_o),
      .cmd_build_promoted_o(cmd_build_promoted_o),
      .cmd_build_shadow_o(cmd_build_shadow_o),
      .cmd_build_active_o(cmd_build_active_o),
      .layout_link_live_o(layout_link_live_o),
      .layout_link_alloc_round_o(layout_link_alloc_round_o),
      .layout_link_measure_valid_o(layout_link_measure_valid_o),
      .layout_link_measure_round_o(layout_link_measure_round_o),
      .layout_link_later_o(layout_link_later_o)
  );

  // Report every checked command
  logic out_valid_q;
  cmd_word_t out_cmd_q;
  logic out_accept_q;
  error_e out_error_q;
  logic [RESULT_SLOT_W-1:0] out_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_cmd_q <= '0;
      out_accept_q <= 1'b0;
      out_error_q <= ERR_NONE;
      out_slot_q <= '0;
    end else begin
      out_valid_q <= check_valid;
      if (check_valid) begin
        out_cmd_q <= check_cmd;
        out_accept_q <= check_accept;
        out_error_q <= check_error;
        out_slot_q <= check_slot;
      end
    end
  end

  assign cmd_frame_valid_o = out_valid_q;
  assign cmd_frame_cmd_o = out_cmd_q;
  assign cmd_frame_accept_o = out_accept_q;
  assign cmd_frame_error_o = out_error_q;
  assign cmd_frame_slot_o = out_slot_q;
  assign cmd_csr_accept_o = out_valid_q && out_accept_q;
  assign cmd_csr_reject_o = out_valid_q && !out_accept_q;

endmodule
