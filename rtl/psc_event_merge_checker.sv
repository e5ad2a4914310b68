// Counter event merge checker

module psc_event_merge_checker #(
    parameter int unsigned PENDING_W = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [PENDING_W-1:0] pending_q
);

  // Saturation would lose events
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q != '1);

endmodule

// Binding into every merge
bind psc_event_merge psc_event_merge_checker #(
    .PENDING_W(PENDING_W)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pending_q(pending_q)
);
