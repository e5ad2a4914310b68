// Current-round timer

module psc_round_timer
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        init_done_i,
    input logic        csr_timer_start_i,
    input logic [15:0] csr_timer_period_i,

    // Good first transmission of a live tile, with r + 1
    input logic   link_timer_anchor_i,
    input logic   link_timer_anchor_window_i,
    input round_t link_timer_anchor_round_i,

    output round_t timer_link_round_o,
    output logic   timer_link_tick_o,
    output logic   timer_link_running_o
);

  localparam int unsigned PeriodW = 16;
  localparam int unsigned FreeW = 2;
  localparam logic [FreeW-1:0] CoastTicks = FreeW'(2);
  localparam int unsigned WaitW = PKT_ROUND_W;

  logic running_q;
  logic [PeriodW-1:0] phase_q;
  logic [PeriodW-1:0] phase_d;
  logic [PeriodW:0] phase_elapsed_q;
  logic [PeriodW:0] phase_elapsed_d;
  round_t round_q;
  round_t round_d;
  logic anchored_q;
  logic anchored_d;
  logic [FreeW-1:0] free_q;
  logic [FreeW-1:0] free_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  round_t round_incremented_q;
  logic [WaitW-1:0] wait_decremented_q;
  logic tick_q;

  logic period_end;
  round_t anchor_distance;
  logic anchor_newer;
  logic anchor_equal;
  logic anchor_older;
  logic [WaitW-1:0] anchor_lead;
  logic coasting;
  logic waiting;
  logic anchor_allowed;
  logic anchor_jump;
  logic anchor_restart;
  logic anchor_hold;

  // Run once started and swept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= init_done_i && csr_timer_start_i;
    end
  end

  // End the period once the cycles elapsed reach the register value in force, and never in its
  // first cycle, which treats a period below two as two. The count of elapsed cycles is kept in
  // its own register so that the register value feeds a compare and nothing else.
  assign period_end = running_q && (phase_q != '0)
      && (phase_elapsed_q >= {1'b0, csr_timer_period_i});

  // Compare r + 1 with the current round, modulo 2^24
  assign anchor_distance = link_timer_anchor_round_i - round_q;
  assign anchor_newer = (anchor_distance != '0) && !anchor_distance[ROUND_W-1];
  assign anchor_equal = (anchor_distance == '0);
  assign anchor_older = anchor_distance[ROUND_W-1];
  assign anchor_lead = round_q[WaitW-1:0] - link_timer_anchor_round_i[WaitW-1:0];

  // Coast after two ticks without an anchor; then any first transmission realigns the timer
  assign coasting = (free_q == CoastTicks);
  assign anchor_allowed = running_q && link_timer_anchor_i &&
      (link_timer_anchor_window_i || coasting);
  assign anchor_jump = anchor_allowed && anchor_newer;
  assign anchor_restart = anchor_allowed && anchor_equal && !anchored_q;
  assign anchor_hold = anchor_allowed && anchor_older && coasting;
  assign waiting = (wait_q != '0);

  // An anchor wins over a period end in the same cycle. The round moves, and ticks, on a jump to a
  // newer round or at a period end without a restart, hold or wait, so the tick needs no compare
  // of rounds. A hold restarts the phase and skips the next cur - (r + 1) period ends, so that the
  // round waits for the stream to catch up instead of moving back.
  always_comb begin
    round_d = round_q;
    phase_d = phase_q;
    phase_elapsed_d = phase_elapsed_q;
    anchored_d = anchored_q;
    free_d = free_q;
    wait_d = wait_q;
    if (anchor_jump) begin
      round_d = link_timer_anchor_round_i;
      phase_d = '0;
      phase_elapsed_d = (PeriodW + 1)'(1);
      anchored_d = 1'b1;
      free_d = '0;
      wait_d = '0;
    end else if (anchor_restart) begin
      phase_d = '0;
      phase_elapsed_d = (PeriodW + 1)'(1);
      anchored_d = 1'b1;
      free_d = '0;
      wait_d = '0;
    end else if (anchor_hold) begin
      phase_d = '0;
      phase_elapsed_d = (PeriodW + 1)'(1);
      wait_d = anchor_lead;
    end else if (period_end && waiting) begin
      phase_d = '0;
      phase_elapsed_d = (PeriodW + 1)'(1);
      wait_d = wait_decremented_q;
    end else if (period_end) begin
      round_d = round_incremented_q;
      phase_d = '0;
      phase_elapsed_d = (PeriodW + 1)'(1);
      anchored_d = 1'b0;
      if (!coasting) begin
        free_d = free_q + FreeW'(1);
      end
    end else if (running_q) begin
      phase_d = phase_q + PeriodW'(1);
      phase_elapsed_d = phase_elapsed_q + (PeriodW + 1)'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
      phase_q <= '0;
      phase_elapsed_q <= (PeriodW + 1)'(1);
      anchored_q <= 1'b0;
      free_q <= '0;
      wait_q <= '0;
      tick_q <= 1'b0;
      round_incremented_q <= ROUND_W'(1);
      wait_decremented_q <= '1;
    end else begin
      round_q <= round_d;
      phase_q <= phase_d;
      phase_elapsed_q <= phase_elapsed_d;
      anchored_q <= anchored_d;
      free_q <= free_d;
      wait_q <= wait_d;
      tick_q <= anchor_jump || (period_end && !anchor_restart && !anchor_hold && !waiting);
      // Keep the next round and the next wait in registers, so that a period end only selects
      // them. They lag by one cycle, which is never seen: every change of the round or the wait
      // restarts the phase, and a period end needs a phase above zero.
      round_incremented_q <= round_q + ROUND_W'(1);
      wait_decremented_q <= wait_q - WaitW'(1);
    end
  end

  assign timer_link_round_o = round_q;
  assign timer_link_tick_o = tick_q;
  assign timer_link_running_o = running_q;

endmodule
