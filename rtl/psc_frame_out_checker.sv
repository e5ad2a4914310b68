// Frame and outcome unit checker

module psc_frame_out_checker
  import psc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         sched_frame_seam_valid_i,
    input logic         frame_sched_seam_ready_o,
    input seam_result_t sched_frame_seam_i
);

  // Assertions start two edges after reset, so that every $past reaches a reset value
  logic [1:0] warmup_q;
  logic checks_off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q <= '0;
    end else begin
      warmup_q <= {warmup_q[0], 1'b1};
    end
  end

  assign checks_off = !warmup_q[1] || !rst_ni;

  // Sender rule of the seam result stream
  assume_seam_hold :
  assume property (@(posedge clk_i) disable iff (checks_off)
    sched_frame_seam_valid_i && !frame_sched_seam_ready_o |=> sched_frame_seam_valid_i && $stable(
      sched_frame_seam_i
  ));

endmodule

// Binding into every frame and outcome unit
bind psc_frame_out psc_frame_out_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sched_frame_seam_valid_i(sched_frame_seam_valid_i),
    .frame_sched_seam_ready_o(frame_sched_seam_ready_o),
    .sched_frame_seam_i(sched_frame_seam_i)
);
