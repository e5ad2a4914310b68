// Window scheduler tile commit order checks

module psc_formal_commit_inv
  import psc_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned SLOT_W = 1,
    parameter int unsigned COUNT_W = 2,
    parameter int unsigned WINDOW_W = 2 * ROUND_W + 2 * LAYER_COUNT_W + DIST_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   [  SLOTS-1:0][WINDOW_W-1:0] slot_q,
    input logic   [ SLOT_W-1:0]               head_q,
    input logic   [COUNT_W-1:0]               count_q,
    input logic                               pop,
    input logic                               in_flight_q,
    input logic                               sched_tile_done_accept_i,
    input round_t                             committed_q,
    input logic                               plan_valid_q,
    input logic                               plan_patch_first_q,
    input round_t                             plan_first_q
);

  typedef logic [LAYER_COUNT_W-1:0] layers_t;

  // Same layout as the window record of the tile
  typedef struct packed {
    round_t first_round;
    round_t last_round;
    layers_t num_layers;
    layers_t commit_layers;
    distance_t distance;
    logic final_window;
    logic patch_first;
  } window_t;

  window_t head;
  window_t second;
  window_t newest;
  round_t  head_next;
  round_t  newest_next;

  assign head = window_t'(slot_q[head_q]);
  assign second = window_t'(slot_q[head_q+SLOT_W'(1)]);
  assign newest = window_t'(slot_q[head_q+SLOT_W'(count_q)-SLOT_W'(1)]);
  assign head_next = head.first_round + round_t'(head.commit_layers);
  assign newest_next = newest.first_round + round_t'(newest.commit_layers);

  // Decoder answers only a job that it holds
  always_comb begin
    if (!in_flight_q) begin
      assume (!sched_tile_done_accept_i);
    end
  end

  assert property (@(posedge clk_i) !rst_ni || !in_flight_q || (count_q != '0));

  // Retired window starts right after the last committed round, unless it opens a patch
  assert property (@(posedge clk_i) !rst_ni || !pop || (count_q != '0));

  assert property (@(posedge clk_i) !rst_ni || !pop || head.patch_first
      || (head.first_round == committed_q + round_t'(1)));

  // Queued windows and the plan continue each other
  assert property (@(posedge clk_i) !rst_ni || (count_q <= COUNT_W'(SLOTS)));

  assert property (@(posedge clk_i) !rst_ni || (count_q == '0) || head.patch_first
      || (head.first_round == committed_q + round_t'(1)));

  assert property (@(posedge clk_i) !rst_ni || (count_q < COUNT_W'(2)) || second.patch_first
      || (second.first_round == head_next));

  assert property (@(posedge clk_i) !rst_ni || !plan_valid_q || plan_patch_first_q
      || (count_q != '0) || (plan_first_q == committed_q + round_t'(1)));

  assert property (@(posedge clk_i) !rst_ni || !plan_valid_q || plan_patch_first_q
      || (count_q == '0) || (plan_first_q == newest_next));

endmodule

bind psc_sched_tile psc_formal_commit_inv #(
    .SLOTS(SLOTS),
    .SLOT_W(SlotW),
    .COUNT_W(CountW),
    .WINDOW_W($bits(window_t))
) u_formal_commit (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_q(slot_q),
    .head_q(head_q),
    .count_q(count_q),
    .pop(pop),
    .in_flight_q(in_flight_q),
    .sched_tile_done_accept_i(sched_tile_done_accept_i),
    .committed_q(committed_q),
    .plan_valid_q(plan_valid_q),
    .plan_patch_first_q(plan_patch_first_q),
    .plan_first_q(plan_first_q)
);
