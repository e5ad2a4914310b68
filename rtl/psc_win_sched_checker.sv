// Window scheduler checker

module psc_win_sched_checker
  import psc_pkg::*;
#(
    parameter bit          SURGERY_EN  = 1'b1,
    parameter int unsigned FAULT_DEPTH = 4,
    parameter int unsigned END_DEPTH   = 4,
    parameter int unsigned PENDING_W   = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoder handshakes
    input logic      [NUM_TILES-1:0] sched_dec_job_valid_o,
    input logic      [NUM_TILES-1:0] sched_dec_job_ready_i,
    input dec_job_t  [NUM_TILES-1:0] sched_dec_job_o,
    input logic      [NUM_TILES-1:0] dec_sched_done_valid_i,
    input logic      [NUM_TILES-1:0] sched_dec_done_ready_o,
    input dec_done_t [NUM_TILES-1:0] dec_sched_done_i,

    // Record streams and their queues
    input logic                                      sched_frame_end_valid_o,
    input logic                                      frame_sched_end_ready_i,
    input window_end_t                               sched_frame_end_o,
    input logic                                      sched_health_fault_valid_o,
    input logic                                      health_sched_fault_ready_i,
    input fault_record_t                             sched_health_fault_o,
    input logic                                      fault_push,
    input logic                                      window_abort,
    input logic          [$clog2(FAULT_DEPTH+1)-1:0] fault_count,
    input logic          [  $clog2(END_DEPTH+1)-1:0] end_count,
    input logic          [            PENDING_W-1:0] done_pending,
    input logic          [            PENDING_W-1:0] late_pending,

    // Health
    input logic [NUM_LATE_SOURCES-NUM_TILES-1:0] seam_late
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

  // Windows in flight, from the handshakes
  logic [NUM_TILES-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (dec_sched_done_valid_i[t] && sched_dec_done_ready_o[t]) begin
          in_flight_q[t] <= 1'b0;
        end else if (sched_dec_job_valid_o[t] && sched_dec_job_ready_i[t]) begin
          in_flight_q[t] <= 1'b1;
        end
      end
    end
  end

  // Per-tile rules sit in the tile checker; these need the variant or the decoder's done
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    if (!SURGERY_EN) begin : g_static
      a_job_static_layers :
      assert property (@(posedge clk_i) disable iff (checks_off)
        sched_dec_job_valid_o[t] |->
            (sched_dec_job_o[t].num_layers <= LAYER_COUNT_W'(2 * sched_dec_job_o[t].distance)) &&
            (sched_dec_job_o[t].final_window ||
                (sched_dec_job_o[t].commit_layers == LAYER_COUNT_W'(sched_dec_job_o[t].distance))));
    end

    // Decoder rules, checked so that a bench fault shows at once
    a_done_in_flight :
    assume property (@(posedge clk_i) disable iff (checks_off)
      dec_sched_done_valid_i[t] |-> in_flight_q[t]);

    a_done_stable :
    assume property (@(posedge clk_i) disable iff (checks_off)
      dec_sched_done_valid_i[t] && !sched_dec_done_ready_o[t] |=> dec_sched_done_valid_i[t] &&
          $stable(
        dec_sched_done_i[t].status
    ));
  end

  // Record streams hold their word until taken, and their queues never overflow
  a_end_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_frame_end_valid_o && !frame_sched_end_ready_i |=> sched_frame_end_valid_o && $stable(
      sched_frame_end_o
  ));

  a_fault_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_health_fault_valid_o && !health_sched_fault_ready_i |=> sched_health_fault_valid_o &&
        $stable(
      sched_health_fault_o
  ));

  a_fault_room :
  assert property (@(posedge clk_i) disable iff (checks_off) fault_push |-> (fault_count < ($clog2(
      FAULT_DEPTH + 1
  ))'(FAULT_DEPTH)));

  a_end_room :
  assert property (@(posedge clk_i) disable iff (checks_off) window_abort |-> (end_count < ($clog2(
      END_DEPTH + 1
  ))'(END_DEPTH)));

  // Queued pulses stay far from the counter's limit
  a_pending_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (done_pending < PENDING_W'(200)) && (late_pending < PENDING_W'(200)));

  // Seam windows exist in variant A only
  if (!SURGERY_EN) begin : g_no_seam
    a_seam_late_low :
    assert property (@(posedge clk_i) disable iff (checks_off) seam_late == '0);
  end else begin : g_seam
    logic unused_seam_late;
    assign unused_seam_late = ^{seam_late, sched_dec_job_o};
  end

endmodule

// Binding into every window scheduler
bind psc_win_sched psc_win_sched_checker #(
    .SURGERY_EN(SURGERY_EN)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sched_dec_job_valid_o(sched_dec_job_valid_o),
    .sched_dec_job_ready_i(sched_dec_job_ready_i),
    .sched_dec_job_o(sched_dec_job_o),
    .dec_sched_done_valid_i(dec_sched_done_valid_i),
    .sched_dec_done_ready_o(sched_dec_done_ready_o),
    .dec_sched_done_i(dec_sched_done_i),
    .sched_frame_end_valid_o(sched_frame_end_valid_o),
    .frame_sched_end_ready_i(frame_sched_end_ready_i),
    .sched_frame_end_o(sched_frame_end_o),
    .sched_health_fault_valid_o(sched_health_fault_valid_o),
    .health_sched_fault_ready_i(health_sched_fault_ready_i),
    .sched_health_fault_o(sched_health_fault_o),
    .fault_push(fault_push),
    .window_abort(window_abort),
    .fault_count(fault_count),
    .end_count(end_count),
    .done_pending(done_pending),
    .late_pending(late_pending),
    .seam_late(sched_health_late_o[NUM_LATE_SOURCES-1:NUM_TILES])
);
