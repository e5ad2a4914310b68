// Counter event merge

module psc_event_merge #(
    parameter int unsigned SOURCES   = 8,
    parameter int unsigned PENDING_W = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [SOURCES-1:0] unit_merge_event_i,
    output logic               merge_health_event_o
);

  localparam int unsigned CountW = $clog2(SOURCES + 1);
  localparam logic [PENDING_W-1:0] PendingMax = '1;

  logic [CountW-1:0] arrivals;
  logic [PENDING_W-1:0] pending_q;
  logic [PENDING_W:0] pending_sum;
  logic drain;

  // Count the events of this cycle
  always_comb begin
    arrivals = '0;
    for (int i = 0; i < SOURCES; i++) begin
      arrivals = arrivals + CountW'(unit_merge_event_i[i]);
    end
  end

  // Hand out one event a cycle and keep the rest
  assign drain = (pending_q != '0);
  assign pending_sum = {1'b0, pending_q} + (PENDING_W + 1)'(arrivals) - (PENDING_W + 1)'(drain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_sum[PENDING_W] ? PendingMax : pending_sum[PENDING_W-1:0];
    end
  end

  assign merge_health_event_o = drain;

endmodule
