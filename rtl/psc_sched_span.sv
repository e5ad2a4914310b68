// Window scheduler span planner

module psc_sched_span
  import psc_pkg::*;
#(
    parameter int unsigned SPLITS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Split rounds of accepted merges, in the order of the tile's commands
    input logic   merge_span_split_valid_i,
    input round_t merge_span_split_round_i,

    // Planned window, its patch and the last built round
    input logic      plan_span_valid_i,
    input logic      plan_span_update_i,
    input round_t    plan_span_first_i,
    input distance_t plan_span_distance_i,
    input logic      plan_span_readout_known_i,
    input round_t    plan_span_readout_i,
    input round_t    plan_span_built_last_i,

    // Planned window, two cycles after the plan and the split queue's head last changed
    output logic                       span_plan_valid_o,
    output logic   [LAYER_COUNT_W-1:0] span_plan_commit_layers_o,
    output logic   [LAYER_COUNT_W-1:0] span_plan_num_layers_o,
    output round_t                     span_plan_last_round_o,
    output logic                       span_plan_final_o,
    output logic                       span_plan_past_o,
    output logic                       span_plan_decided_o
);

  localparam int unsigned IndexW = $clog2(SPLITS);
  localparam int unsigned CountW = $clog2(SPLITS + 1);

  typedef logic [LAYER_COUNT_W-1:0] layers_t;

  // Add two rounds and a carry in. The carries come from a parallel prefix network rather than
  // the + operator, which synthesis builds as a ripple chain here: every test of the rule sits
  // behind such a sum, and a ripple through all round bits took most of the cycle.
  function automatic round_t round_add(round_t x, round_t y, logic carry_in);
    round_t propagate_bits;
    round_t group_generate;
    round_t group_propagate;

    // Bit terms, with the carry in folded into bit 0
    propagate_bits = x ^ y;
    group_generate = x & y;
    group_generate[0] = group_generate[0] | (propagate_bits[0] & carry_in);
    group_propagate = propagate_bits;

    // Merge groups of 1, 2, 4 and more bits (Kogge-Stone)
    for (int step = 1; step < int'(ROUND_W); step = 2 * step) begin
      for (int bit_index = int'(ROUND_W) - 1; bit_index >= step; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-step]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-step];
      end
    end

    return propagate_bits ^ {group_generate[ROUND_W-2:0], carry_in};
  endfunction

  // Subtract round y from round x
  function automatic round_t round_diff(round_t x, round_t y);
    return round_add(x, ~y, 1'b1);
  endfunction

  // Test whether a forward distance of less than half the round space is at least limit
  function automatic logic at_least(round_t distance, layers_t limit);
    return !distance[ROUND_W-1] &&
        ((distance[ROUND_W-2:LAYER_COUNT_W] != '0) ||
         (distance[LAYER_COUNT_W-1:0] >= limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Split queue
  // ---------------------------------------------------------------------------

  round_t [SPLITS-1:0] split_q;
  logic [IndexW-1:0] head_q;
  logic [CountW-1:0] count_q;
  round_t split_head_q;
  logic split_head_valid;
  round_t split_head;
  round_t split_ahead;
  logic split_stale;
  logic split_push;
  logic split_pop;
  logic split_change;

  assign split_head_valid = (count_q != '0);
  assign split_head = split_head_q;
  assign split_ahead = round_diff(split_head, plan_span_first_i);

  // Drop a split that the planned window has passed
  assign split_stale = split_head_valid && plan_span_valid_i && split_ahead[ROUND_W-1];
  assign split_push = merge_span_split_valid_i;
  assign split_pop = split_stale && !plan_span_update_i;
  assign split_change = split_pop || (split_push && !split_head_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (split_pop) begin
        head_q <= head_q + IndexW'(1);
      end
      count_q <= count_q + CountW'(split_push) - CountW'(split_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_push) begin
      split_q[head_q+IndexW'(count_q)] <= merge_span_split_round_i;
    end
  end

  // Keep a copy of the head, so that the rule starts from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_head_q <= '0;
    end else if (split_pop) begin
      split_head_q <= (count_q == CountW'(1)) ? merge_span_split_round_i :
          split_q[head_q+IndexW'(1)];
    end else if (!split_head_valid) begin
      split_head_q <= merge_span_split_round_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: distances and sums of the rule
  // ---------------------------------------------------------------------------

  // Keep every subtract and add of the rule in this stage, from flops, and the rest of the rule in
  // the next one. Each of them still takes most of the cycle after synthesis, which leaves no room
  // for the case select and the final window's wide select behind it.
  typedef struct packed {
    logic    split_far;
    layers_t left;
    logic    readout_behind;
    logic    readout_in_full;
    logic    readout_in_last;
    logic    readout_in_before;
    layers_t readout_layers;
    round_t  end_full;
    round_t  end_last;
    logic    built_full;
    logic    built_last;
    logic    built_before;
  } rule_t;

  layers_t distance_layers;
  layers_t twice_distance;

  assign distance_layers = layers_t'(plan_span_distance_i);
  assign twice_distance  = {distance_layers[LAYER_COUNT_W-2:0], 1'b0};

  // Distances from the first round, the split and the built rounds; a split after the known
  // readout round belongs to a later patch
  round_t readout_ahead;
  round_t readout_after_split;
  round_t built_ahead;
  round_t built_after_split;
  logic   split_applies;
  rule_t  rule;

  assign readout_ahead = round_diff(plan_span_readout_i, plan_span_first_i);
  assign readout_after_split = round_diff(plan_span_readout_i, split_head);
  assign built_ahead = round_diff(plan_span_built_last_i, plan_span_first_i);
  assign built_after_split = round_diff(plan_span_built_last_i, split_head);

  assign split_applies = split_head_valid && !split_ahead[ROUND_W-1] &&
      !(plan_span_readout_known_i && readout_after_split[ROUND_W-1]);

  // Reduce each distance to the tests of the rule, and form the last round of two cases
  assign rule.split_far = !split_applies || (split_ahead[ROUND_W-2:LAYER_COUNT_W-1] != '0);
  assign rule.left = layers_t'(split_ahead[LAYER_COUNT_W-2:0]) + layers_t'(1);
  assign rule.readout_behind = readout_ahead[ROUND_W-1];
  assign rule.readout_in_full = !at_least(readout_ahead, twice_distance);
  assign rule.readout_in_last = !at_least(readout_after_split, distance_layers + layers_t'(1));
  assign rule.readout_in_before = (readout_after_split == '0);
  assign rule.readout_layers = layers_t'(readout_ahead) + layers_t'(1);
  assign rule.end_full = round_add(plan_span_first_i, round_t'(twice_distance) - round_t'(1), 1'b0);
  assign rule.end_last = round_add(split_head, round_t'(plan_span_distance_i), 1'b0);
  assign rule.built_full = at_least(built_ahead, twice_distance - layers_t'(1));
  assign rule.built_last = at_least(built_after_split, distance_layers);
  assign rule.built_before = !built_after_split[ROUND_W-1];

  // The stage is valid only when the plan and the split head held through it. The built tests
  // follow the built rounds a cycle late, which only delays a decision.
  logic  rule_stable;
  logic  rule_valid_q;
  rule_t rule_q;

  assign rule_stable = plan_span_valid_i && !plan_span_update_i && !split_stale && !split_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_valid_q <= 1'b0;
      rule_q <= '0;
    end else begin
      rule_valid_q <= rule_stable;
      rule_q <= rule;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: commit rule and final window
  // ---------------------------------------------------------------------------

  // Pick the case of the rule: a window of 2d rounds, the last window of the span ending at
  // E + d, or the window before it ending at E
  logic case_full;
  logic case_last;

  assign case_full = rule_q.split_far || (rule_q.left >= twice_distance);
  assign case_last = !case_full && (rule_q.left <= layers_t'(MAX_LAYERS) - distance_layers);

  round_t  span_end;
  layers_t span_commit;
  layers_t span_layers;
  logic    readout_in_span;
  logic    span_built;

  always_comb begin
    if (case_full) begin
      span_end = rule_q.end_full;
      span_commit = distance_layers;
      span_layers = twice_distance;
      readout_in_span = rule_q.readout_in_full;
      span_built = rule_q.built_full;
    end else if (case_last) begin
      span_end = rule_q.end_last;
      span_commit = rule_q.left;
      span_layers = rule_q.left + distance_layers;
      readout_in_span = rule_q.readout_in_last;
      span_built = rule_q.built_last;
    end else begin
      span_end = split_head;
      span_commit = rule_q.left - distance_layers;
      span_layers = rule_q.left;
      readout_in_span = rule_q.readout_in_before;
      span_built = rule_q.built_before;
    end
  end

  // The window is final when its span holds the known readout round, and decided once the readout
  // round is known or the built rounds have passed its span without a READOUT tag
  logic final_d;

  assign final_d = plan_span_readout_known_i && !rule_q.readout_behind && readout_in_span;

  logic    valid_q;
  logic    final_q;
  logic    past_q;
  logic    decided_q;
  round_t  last_q;
  layers_t layers_q;
  layers_t commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      final_q <= 1'b0;
      past_q <= 1'b0;
      decided_q <= 1'b0;
      last_q <= '0;
      layers_q <= '0;
      commit_q <= '0;
    end else begin
      valid_q <= rule_valid_q && rule_stable;
      final_q <= final_d;
      past_q <= plan_span_readout_known_i && rule_q.readout_behind;
      decided_q <= plan_span_readout_known_i || span_built;
      last_q <= final_d ? plan_span_readout_i : span_end;
      layers_q <= final_d ? rule_q.readout_layers : span_layers;
      commit_q <= span_commit;
    end
  end

  assign span_plan_valid_o = valid_q;
  assign span_plan_commit_layers_o = commit_q;
  assign span_plan_num_layers_o = layers_q;
  assign span_plan_last_round_o = last_q;
  assign span_plan_final_o = final_q;
  assign span_plan_past_o = past_q;
  assign span_plan_decided_o = decided_q;

endmodule
