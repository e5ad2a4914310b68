// Layout table induction helpers

module psc_formal_layout_inv
  import psc_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned ENTRY_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [NUM_TILES-1:0]                               build_cmd_promote_i,
    input round_t      [NUM_TILES-1:0]                               build_cmd_promote_round_i,
    input logic        [NUM_TILES-1:0][    COUNT_W-1:0]              count_q,
    input logic        [NUM_TILES-1:0][QUEUE_DEPTH-1:0][ENTRY_W-1:0] entry_q,
    input round_t      [NUM_TILES-1:0]                               head_round,
    input opcode_e     [NUM_TILES-1:0]                               head_op,
    input layout_rec_t [NUM_TILES-1:0]                               shadow_q,
    input logic        [NUM_TILES-1:0]                               request_q,
    input logic        [NUM_TILES-1:0]                               pop_q
);

  localparam int unsigned RoundMsb = ROUND_W - 1;

  function automatic logic round_reached(input round_t r, input round_t x);
    round_t diff;
    diff = x - r;
    return !diff[RoundMsb];
  endfunction

  // Restate what the proof needs of the table state, so that induction starts from it
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    round_t request_round_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_round_q <= '0;
      end else if (build_cmd_promote_i[t]) begin
        request_round_q <= build_cmd_promote_round_i[t];
      end
    end

    assert property (@(posedge clk_i) !rst_ni || (count_q[t] <= COUNT_W'(QUEUE_DEPTH)));

    assert property (@(posedge clk_i) !rst_ni || (shadow_q[t].valid == (count_q[t] != '0)));

    assert property (@(posedge clk_i) !rst_ni || !shadow_q[t].valid
        || ((shadow_q[t].round == head_round[t]) && (shadow_q[t].op == head_op[t])));

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      assert property (@(posedge clk_i) !rst_ni || (COUNT_W'(i) >= count_q[t])
          || (opcode_e'(entry_q[t][i][ENTRY_W-1-:4]) inside {OP_ALLOC, OP_MERGE, OP_SPLIT,
          OP_MEASURE}));
    end

    assert property (@(posedge clk_i) !rst_ni || !pop_q[t] || request_q[t]);

    assert property (@(posedge clk_i) !rst_ni || !pop_q[t] || (shadow_q[t].valid && round_reached(
        shadow_q[t].round, request_round_q
    )));
  end

endmodule

bind psc_layout_table psc_formal_layout_inv #(
    .QUEUE_DEPTH(QueueDepth),
    .COUNT_W(CountW),
    .ENTRY_W($bits(entry_t))
) u_formal_inv (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .build_cmd_promote_i(build_cmd_promote_i),
    .build_cmd_promote_round_i(build_cmd_promote_round_i),
    .count_q(count_q),
    .entry_q(entry_q),
    .head_round(head_round),
    .head_op(head_op),
    .shadow_q(shadow_q),
    .request_q(request_q),
    .pop_q(pop_q)
);
