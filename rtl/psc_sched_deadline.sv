// Window deadline tracker

module psc_sched_deadline
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Current round and the thresholds of the last round boundary
    input round_t       link_sched_round_i,
    input logic   [7:0] sched_soft_field_i,
    input logic   [7:0] sched_hard_field_i,
    input logic   [8:0] sched_hard_floor_i,

    // Tracked window
    input logic      tile_deadline_valid_i,
    input logic      tile_deadline_stable_i,
    input logic      tile_deadline_load_i,
    input logic      tile_deadline_load_fresh_i,
    input logic      tile_deadline_late_preset_i,
    input logic      tile_deadline_aborted_i,
    input round_t    tile_deadline_last_round_i,
    input round_t    tile_deadline_load_elapsed_i,
    input distance_t tile_deadline_distance_i,

    // Sticky deadline state
    output logic deadline_tile_late_o,
    output logic deadline_tile_late_rise_o,
    output logic deadline_tile_hard_o,

    // Flags including this cycle's result, for a window that moves on
    output logic deadline_tile_late_next_o,
    output logic deadline_tile_hard_next_o
);

  localparam int unsigned LimitW = 9;

  typedef logic [LimitW-1:0] limit_t;

  // Stage 1: rounds elapsed since the last layer; a fresh load starts it at once from the loaded
  // window's rounds elapsed, which come from flops like the held window's last round
  round_t elapsed_held;
  round_t elapsed;
  logic   elapsed_valid_q;
  logic   elapsed_before_q;
  logic   elapsed_far_q;
  limit_t elapsed_low_q;

  assign elapsed_held = link_sched_round_i - tile_deadline_last_round_i;
  assign elapsed = (tile_deadline_load_i && tile_deadline_load_fresh_i) ?
      tile_deadline_load_elapsed_i : elapsed_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_valid_q <= 1'b0;
      elapsed_before_q <= 1'b0;
      elapsed_far_q <= 1'b0;
      elapsed_low_q <= '0;
    end else begin
      elapsed_valid_q <= tile_deadline_load_i ? tile_deadline_load_fresh_i :
          (tile_deadline_valid_i && tile_deadline_stable_i);
      elapsed_before_q <= elapsed[ROUND_W-1];
      elapsed_far_q <= |elapsed[ROUND_W-2:LimitW];
      elapsed_low_q <= elapsed[LimitW-1:0];
    end
  end

  // Stage 2: limits of the window's distance
  limit_t twice_distance;
  limit_t soft_limit;
  limit_t hard_default;
  limit_t hard_limit;
  logic   soft_reached;
  logic   hard_reached;

  assign twice_distance = limit_t'({tile_deadline_distance_i, 1'b0});
  assign soft_limit = (sched_soft_field_i != '0) ? limit_t'(sched_soft_field_i) :
      limit_t'(tile_deadline_distance_i);
  assign hard_default = (twice_distance > sched_hard_floor_i) ? twice_distance : sched_hard_floor_i;
  assign hard_limit = (sched_hard_field_i != '0) ? limit_t'(sched_hard_field_i) : hard_default;

  assign soft_reached = elapsed_valid_q && !elapsed_before_q &&
      (elapsed_far_q || (elapsed_low_q >= soft_limit));
  assign hard_reached = elapsed_valid_q && !elapsed_before_q &&
      (elapsed_far_q || (elapsed_low_q >= hard_limit));

  // Keep both flags until the window leaves
  logic late_q;
  logic hard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
      hard_q <= 1'b0;
    end else if (tile_deadline_load_i) begin
      late_q <= tile_deadline_late_preset_i;
      hard_q <= 1'b0;
    end else if (!tile_deadline_valid_i) begin
      late_q <= 1'b0;
      hard_q <= 1'b0;
    end else begin
      if (soft_reached && !tile_deadline_aborted_i) begin
        late_q <= 1'b1;
      end
      if (hard_reached) begin
        hard_q <= 1'b1;
      end
    end
  end

  assign deadline_tile_late_o = late_q;
  assign deadline_tile_hard_o = hard_q;
  // Count a rise also in the cycle in which the window moves on with it
  assign deadline_tile_late_rise_o = tile_deadline_valid_i && !tile_deadline_aborted_i &&
      soft_reached && !late_q;
  assign deadline_tile_late_next_o = late_q || (soft_reached && !tile_deadline_aborted_i);
  assign deadline_tile_hard_next_o = hard_q || hard_reached;

endmodule
