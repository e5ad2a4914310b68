// Window scheduler event pulses

module psc_sched_events #(
    parameter int unsigned COUNT_W   = 4,
    parameter int unsigned PENDING_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Events raised in one cycle
    input logic [COUNT_W-1:0] events_i,

    // One pulse per event, at most one per cycle
    output logic                 pulse_o,
    output logic [PENDING_W-1:0] pending_o
);

  logic [  COUNT_W-1:0] events_q;
  logic [PENDING_W-1:0] pending_q;

  // Add this cycle's events and drain one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q  <= '0;
      pending_q <= '0;
    end else begin
      events_q  <= events_i;
      pending_q <= pending_q + PENDING_W'(events_q) - PENDING_W'(pulse_o);
    end
  end

  assign pulse_o   = (pending_q != '0);
  assign pending_o = pending_q;

endmodule
