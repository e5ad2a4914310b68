// Window scheduler tile checker

module psc_sched_tile_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   pop,
    input logic   head_patch_first,
    input round_t head_first_round,
    input round_t committed_q
);

  // Checks start on the first edge after reset, and stop at once when reset is asserted
  logic checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 1'b0;
    end else begin
      checks_q <= 1'b1;
    end
  end

  // Every tile-round commits once and in order: a retired window starts right after the last
  // committed round, unless it is the first window of a patch
  assert_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!checks_q)
    pop && !head_patch_first |-> (head_first_round == committed_q + round_t'(1)));

endmodule

bind psc_sched_tile psc_sched_tile_checker u_tile_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .pop             (pop),
    .head_patch_first(slot_q[head_q].patch_first),
    .head_first_round(slot_q[head_q].first_round),
    .committed_q     (committed_q)
);
