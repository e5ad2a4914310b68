// Window scheduler span planner checker

module psc_sched_span_checker
  import psc_pkg::*;
#(
    parameter int unsigned SPLITS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             merge_span_split_valid_i,
    input round_t                           merge_span_split_round_i,
    input logic                             plan_span_valid_i,
    input logic                             plan_span_open_i,
    input logic                             plan_span_push_i,
    input round_t                           plan_span_first_i,
    input distance_t                        plan_span_distance_i,
    input logic      [$clog2(SPLITS+1)-1:0] count_q
);

  logic checks_on;
  logic checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  assign checks_off = !checks_on || !rst_ni;

  // Track the first round of the patch's last queued window, the last one fixed
  logic   fixed_valid_q;
  round_t fixed_first_q;
  round_t split_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_valid_q <= 1'b0;
      fixed_first_q <= '0;
    end else if (plan_span_open_i) begin
      fixed_valid_q <= 1'b0;
    end else if (plan_span_push_i) begin
      fixed_valid_q <= 1'b1;
      fixed_first_q <= plan_span_first_i;
    end
  end

  assign split_ahead = merge_span_split_round_i - fixed_first_q;

  // A split learned after a window was fixed leaves at least 2d rounds from its first round to the
  // split, so the rule gives that window c = d, the window that it got before the merge was known
  a_split_keeps_window :
  assert property (@(posedge clk_i) disable iff (checks_off)
    merge_span_split_valid_i && plan_span_valid_i && fixed_valid_q |->
        !split_ahead[ROUND_W-1] && (split_ahead >= round_t'(2 * plan_span_distance_i - 1)));

  a_split_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    merge_span_split_valid_i |-> (count_q < ($clog2(
      SPLITS + 1
  ))'(SPLITS)));

endmodule

// Binding into every scheduler tile, which opens, queues and advances the planned windows
bind psc_sched_tile psc_sched_span_checker u_span_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .merge_span_split_valid_i(merge_tile_split_valid_i),
    .merge_span_split_round_i(merge_tile_split_round_i),
    .plan_span_valid_i       (plan_valid_q),
    .plan_span_open_i        (open_from_next || open_from_queue),
    .plan_span_push_i        (push),
    .plan_span_first_i       (plan_first_q),
    .plan_span_distance_i    (plan_distance_q),
    .count_q                 (u_span.count_q)
);
