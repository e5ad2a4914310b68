// Current-round timer checker

module psc_round_timer_checker
  import psc_pkg::*;
#(
    parameter int unsigned PERIOD_W = 16,
    parameter int unsigned WAIT_W   = PKT_ROUND_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [PERIOD_W-1:0] csr_timer_period_i,
    input logic running_q,
    input logic [PERIOD_W-1:0] phase_q,
    input logic [PERIOD_W:0] phase_elapsed_q,
    input round_t round_q,
    input round_t round_incremented_q,
    input logic [WAIT_W-1:0] wait_q,
    input logic [WAIT_W-1:0] wait_decremented_q,
    input logic period_end
);

  // Assertions are off while reset is asserted and until the first edge after it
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

  // Last phase of a period by the register rule, with a period below two taken as two
  logic [PERIOD_W-1:0] period_last;

  assign period_last = (csr_timer_period_i < PERIOD_W'(2)) ? PERIOD_W'(1) :
      (csr_timer_period_i - PERIOD_W'(1));

  a_period_end_rule :
  assert property (@(posedge clk_i) disable iff (checks_off)
    period_end == (running_q && (phase_q >= period_last)));

  a_phase_elapsed :
  assert property (@(posedge clk_i) disable iff (checks_off)
    phase_elapsed_q == {1'b0, phase_q} + (PERIOD_W + 1)'(1));

  // The next round and the next wait are current whenever a period end can take them
  a_round_incremented :
  assert property (@(posedge clk_i) disable iff (checks_off)
    period_end |-> (round_incremented_q == round_q + ROUND_W'(1)));

  a_wait_decremented :
  assert property (@(posedge clk_i) disable iff (checks_off)
    period_end && (wait_q != '0) |-> (wait_decremented_q == wait_q - WAIT_W'(1)));

  cover_wait_end :
  cover property (@(posedge clk_i) disable iff (checks_off) period_end && (wait_q != '0));

endmodule

// Binding into every current-round timer
bind psc_round_timer psc_round_timer_checker #(
    .PERIOD_W(PeriodW),
    .WAIT_W  (WaitW)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .csr_timer_period_i(csr_timer_period_i),
    .running_q(running_q),
    .phase_q(phase_q),
    .phase_elapsed_q(phase_elapsed_q),
    .round_q(round_q),
    .round_incremented_q(round_incremented_q),
    .wait_q(wait_q),
    .wait_decremented_q(wait_decremented_q),
    .period_end(period_end)
);
