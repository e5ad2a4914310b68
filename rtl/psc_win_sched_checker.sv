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
    input logic      [NUM_TILES-1:0] sched_dec_abort_o,
    input logic      [NUM_TILES-1:0] dec_sched_done_valid_i,
    input logic      [NUM_TILES-1:0] sched_dec_done_ready_o,
    input dec_done_t [NUM_TILES-1:0] dec_sched_done_i,

    // Release points
    input round_t [NUM_TILES-1:0] sched_link_released_round_o,

    // Rebuilds
    input logic [NUM_TILES-1:0] tile_rebuild_valid,
    input logic [NUM_TILES-1:0] tile_rebuild_grant,
    input logic [NUM_TILES-1:0] tile_rebuilt_valid,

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
    input logic [NUM_LATE_SOURCES-NUM_TILES-1:0] seam_late,

    // Accepted ALLOCs waiting for the plan, per tile
    input logic [NUM_TILES-1:0] alloc_push,
    input logic [NUM_TILES-1:0] alloc_full,

    // Planned window and window queue, per tile
    input logic [NUM_TILES-1:0] plan_due,
    input logic [NUM_TILES-1:0] plan_decided_q,
    input logic [NUM_TILES-1:0] queue_full,
    input logic [NUM_TILES-1:0] push,

    // Release point taken from the builder, per tile
    input logic [NUM_TILES-1:0] release_pass,

    // Windows retired without the decoder
    input logic [NUM_TILES-1:0] retire_grant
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

  // Release points of the cycle before, and whether each of the last two came from the builder
  round_t [NUM_TILES-1:0] released_q;
  logic   [NUM_TILES-1:0] release_pass_q;
  logic   [NUM_TILES-1:0] release_pass_qq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '1;
      release_pass_q <= '1;
      release_pass_qq <= '1;
    end else begin
      released_q <= sched_link_released_round_o;
      release_pass_q <= release_pass;
      release_pass_qq <= release_pass_q;
    end
  end

  // Carry rows that the next job must clear: after a window retired here
  logic [NUM_TILES-1:0] carry_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_stale_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (retire_grant[t]) begin
          carry_stale_q[t] <= 1'b1;
        end else if (sched_dec_job_valid_o[t] && sched_dec_job_ready_i[t]) begin
          carry_stale_q[t] <= 1'b0;
        end
      end
    end
  end

  // Rebuilds asked for and not yet ended, and row errors taken
  logic [NUM_TILES-1:0] rebuild_open_q;
  logic [NUM_TILES-1:0] row_error_q;
  logic [NUM_TILES-1:0] request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_open_q <= '0;
      row_error_q <= '0;
      request_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        row_error_q[t] <= dec_sched_done_valid_i[t] && sched_dec_done_ready_o[t] &&
            (dec_sched_done_i[t].status == DEC_ROW_UNCORRECTABLE);
        request_q[t] <= tile_rebuild_valid[t];
        if (tile_rebuild_grant[t]) begin
          rebuild_open_q[t] <= 1'b1;
        end else if (tile_rebuilt_valid[t]) begin
          rebuild_open_q[t] <= 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    round_t release_back;

    assign release_back = released_q[t] - sched_link_released_round_o[t];

    // Jobs: held until taken, one in flight, shaped by the window rules
    a_job_stable :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] && !sched_dec_job_ready_i[t] |=> sched_dec_job_valid_o[t] &&
          $stable(
        sched_dec_job_o[t]
    ));

    a_job_one_in_flight :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] |-> !in_flight_q[t]);

    a_job_tile :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] |-> (sched_dec_job_o[t].tile == tile_t'(t)));

    a_job_distance :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] |-> sched_dec_job_o[t].distance[0] &&
          (sched_dec_job_o[t].distance >= distance_t'(MIN_DISTANCE)) &&
          (sched_dec_job_o[t].distance <= distance_t'(MAX_DISTANCE)));

    a_job_final_layers :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] && sched_dec_job_o[t].final_window |->
          (sched_dec_job_o[t].commit_layers == sched_dec_job_o[t].num_layers) &&
          (sched_dec_job_o[t].num_layers != '0) &&
          (sched_dec_job_o[t].num_layers <= LAYER_COUNT_W'(MAX_LAYERS)));

    // A window has a buffer of d layers and a commit region from ceil(d / 2) to 32 - d layers,
    // which is d layers without merges
    a_job_full_layers :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] && !sched_dec_job_o[t].final_window |->
          (sched_dec_job_o[t].num_layers == sched_dec_job_o[t].commit_layers +
              LAYER_COUNT_W'(sched_dec_job_o[t].distance)) &&
          (sched_dec_job_o[t].num_layers <= LAYER_COUNT_W'(MAX_LAYERS)) &&
          (sched_dec_job_o[t].commit_layers >=
              ((LAYER_COUNT_W'(sched_dec_job_o[t].distance) + LAYER_COUNT_W'(1)) >> 1)));

    if (!SURGERY_EN) begin : g_static
      a_job_static_layers :
      assert property (@(posedge clk_i) disable iff (checks_off)
        sched_dec_job_valid_o[t] |->
            (sched_dec_job_o[t].num_layers <= LAYER_COUNT_W'(2 * sched_dec_job_o[t].distance)) &&
            (sched_dec_job_o[t].final_window ||
                (sched_dec_job_o[t].commit_layers == LAYER_COUNT_W'(sched_dec_job_o[t].distance))));
    end

    // Aborts only for the window in flight, held until its done
    a_abort_in_flight :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_abort_o[t] |-> in_flight_q[t]);

    a_abort_held :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_abort_o[t] && !(dec_sched_done_valid_i[t] && sched_dec_done_ready_o[t]) |=>
          sched_dec_abort_o[t]);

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

    // A row error asks for one rebuild from the next cycle until the port grants it, and no job
    // goes out until the rebuild ends
    a_rebuild_after_row_error :
    assert property (@(posedge clk_i) disable iff (checks_off)
      row_error_q[t] |-> tile_rebuild_valid[t]);

    a_rebuild_from_row_error :
    assert property (@(posedge clk_i) disable iff (checks_off)
      tile_rebuild_valid[t] && !request_q[t] |-> row_error_q[t]);

    a_rebuild_held :
    assert property (@(posedge clk_i) disable iff (checks_off)
      tile_rebuild_valid[t] && !tile_rebuild_grant[t] |=> tile_rebuild_valid[t]);

    a_rebuild_single :
    assert property (@(posedge clk_i) disable iff (checks_off)
      tile_rebuild_valid[t] |-> !rebuild_open_q[t]);

    a_rebuild_no_job :
    assert property (@(posedge clk_i) disable iff (checks_off)
      tile_rebuild_valid[t] || rebuild_open_q[t] |-> !sched_dec_job_valid_o[t]);

    a_rebuilt_open :
    assume property (@(posedge clk_i) disable iff (checks_off)
      tile_rebuilt_valid[t] |-> rebuild_open_q[t]);

    // The release point never steps back, unless it only follows the builder's point
    a_release_forward :
    assert property (@(posedge clk_i) disable iff (checks_off)
      !(release_pass_q[t] && release_pass_qq[t]) |-> (release_back == '0) ||
          release_back[ROUND_W-1]);

    // The queue bound holds: a window due for the queue never waits, so every window is tracked
    a_queue_room :
    assert property (@(posedge clk_i) disable iff (checks_off) plan_due[t] |-> !queue_full[t]);

    // A window is queued only once the readout round can no longer fall into its span
    a_push_decided :
    assert property (@(posedge clk_i) disable iff (checks_off) push[t] |-> plan_decided_q[t]);

    // Windows end here only with the decoder idle and no job offered
    a_retire_idle :
    assert property (@(posedge clk_i) disable iff (checks_off)
      retire_grant[t] |-> !in_flight_q[t] && !sched_dec_job_valid_o[t]);

    // A job clears the carry row exactly after a window that the decoder did not abort
    a_job_clear_carry :
    assert property (@(posedge clk_i) disable iff (checks_off)
      sched_dec_job_valid_o[t] |-> (sched_dec_job_o[t].clear_carry == carry_stale_q[t]));

    // Every accepted ALLOC finds room: a tile has at most two patches queued in the layout
    // table beyond the one that it builds
    a_alloc_room :
    assert property (@(posedge clk_i) disable iff (checks_off) alloc_push[t] |-> !alloc_full[t]);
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
    assign unused_seam_late = ^seam_late;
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
    .sched_dec_abort_o(sched_dec_abort_o),
    .dec_sched_done_valid_i(dec_sched_done_valid_i),
    .sched_dec_done_ready_o(sched_dec_done_ready_o),
    .dec_sched_done_i(dec_sched_done_i),
    .sched_link_released_round_o(sched_link_released_round_o),
    .tile_rebuild_valid(tile_rebuild_valid),
    .tile_rebuild_grant(tile_rebuild_grant),
    .tile_rebuilt_valid(tile_rebuilt_valid),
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
    .seam_late(sched_health_late_o[NUM_LATE_SOURCES-1:NUM_TILES]),
    .alloc_push({
      g_tile[7].u_tile.cmd_tile_alloc_valid_i,
      g_tile[6].u_tile.cmd_tile_alloc_valid_i,
      g_tile[5].u_tile.cmd_tile_alloc_valid_i,
      g_tile[4].u_tile.cmd_tile_alloc_valid_i,
      g_tile[3].u_tile.cmd_tile_alloc_valid_i,
      g_tile[2].u_tile.cmd_tile_alloc_valid_i,
      g_tile[1].u_tile.cmd_tile_alloc_valid_i,
      g_tile[0].u_tile.cmd_tile_alloc_valid_i
    }),
    .alloc_full({
      g_tile[7].u_tile.alloc_count == 2'd2,
      g_tile[6].u_tile.alloc_count == 2'd2,
      g_tile[5].u_tile.alloc_count == 2'd2,
      g_tile[4].u_tile.alloc_count == 2'd2,
      g_tile[3].u_tile.alloc_count == 2'd2,
      g_tile[2].u_tile.alloc_count == 2'd2,
      g_tile[1].u_tile.alloc_count == 2'd2,
      g_tile[0].u_tile.alloc_count == 2'd2
    }),
    .plan_due({
      g_tile[7].u_tile.plan_due,
      g_tile[6].u_tile.plan_due,
      g_tile[5].u_tile.plan_due,
      g_tile[4].u_tile.plan_due,
      g_tile[3].u_tile.plan_due,
      g_tile[2].u_tile.plan_due,
      g_tile[1].u_tile.plan_due,
      g_tile[0].u_tile.plan_due
    }),
    .plan_decided_q({
      g_tile[7].u_tile.plan_decided_q,
      g_tile[6].u_tile.plan_decided_q,
      g_tile[5].u_tile.plan_decided_q,
      g_tile[4].u_tile.plan_decided_q,
      g_tile[3].u_tile.plan_decided_q,
      g_tile[2].u_tile.plan_decided_q,
      g_tile[1].u_tile.plan_decided_q,
      g_tile[0].u_tile.plan_decided_q
    }),
    .queue_full({
      g_tile[7].u_tile.queue_full,
      g_tile[6].u_tile.queue_full,
      g_tile[5].u_tile.queue_full,
      g_tile[4].u_tile.queue_full,
      g_tile[3].u_tile.queue_full,
      g_tile[2].u_tile.queue_full,
      g_tile[1].u_tile.queue_full,
      g_tile[0].u_tile.queue_full
    }),
    .push({
      g_tile[7].u_tile.push,
      g_tile[6].u_tile.push,
      g_tile[5].u_tile.push,
      g_tile[4].u_tile.push,
      g_tile[3].u_tile.push,
      g_tile[2].u_tile.push,
      g_tile[1].u_tile.push,
      g_tile[0].u_tile.push
    }),
    .release_pass({
      g_tile[7].u_tile.release_pass,
      g_tile[6].u_tile.release_pass,
      g_tile[5].u_tile.release_pass,
      g_tile[4].u_tile.release_pass,
      g_tile[3].u_tile.release_pass,
      g_tile[2].u_tile.release_pass,
      g_tile[1].u_tile.release_pass,
      g_tile[0].u_tile.release_pass
    }),
    .retire_grant(retire_grant)
);
