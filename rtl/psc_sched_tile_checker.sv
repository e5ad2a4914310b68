// Window scheduler tile checker

module psc_sched_tile_checker
  import psc_pkg::*;
#(
    parameter tile_t       TILE        = '0,
    parameter int unsigned SLOTS       = 32,
    parameter int unsigned PATCHES     = LATER_PATCHES + 2,
    parameter int unsigned ALLOC_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoder handshakes
    input logic        sched_dec_job_valid_o,
    input logic        sched_dec_job_ready_i,
    input dec_job_t    sched_dec_job_o,
    input logic        sched_dec_abort_o,
    input logic        sched_tile_done_accept_i,
    input dec_status_e sched_tile_done_status_i,
    input logic        sched_tile_retire_i,

    // Rebuilds
    input logic sched_build_rebuild_valid_o,
    input logic sched_tile_rebuild_grant_i,
    input logic build_sched_rebuilt_valid_i,

    // Release point, and whether it passes the builder's point through
    input round_t sched_link_released_round_o,
    input logic   release_pass,

    // Accepted ALLOCs waiting for the plan
    input logic                             cmd_tile_alloc_valid_i,
    input logic [$clog2(ALLOC_DEPTH+1)-1:0] alloc_count,

    // Link request and the planned window's first round
    input logic   plan_check_valid_q,
    input round_t plan_first_q,
    input round_t link_limit_q,
    input logic   plan_link_hit_q,

    // Current round, built rounds, the planned window and the window queue
    input round_t link_sched_round_i,
    input round_t built_last_q,
    input logic   plan_due,
    input logic   plan_decided_q,
    input logic   plan_past_q,
    input logic   plan_final_q,
    input round_t plan_alloc_q,
    input round_t plan_last_q,
    input round_t next_alloc_q,
    input logic   tag_after_plan_q,
    input logic   tag_after_next_q,
    input logic   queue_full,
    input logic   push,

    // Patches that the layout shows
    input link_patch_t [PATCHES-1:0] layout_sched_patch_i,

    // Commit region lookup
    input logic [SLOTS-1:0] cover_match,

    // Head pointer, binary and one-hot
    input logic [$clog2(SLOTS)-1:0] head_q,
    input logic [        SLOTS-1:0] head_onehot_q,

    // Retired window and the last committed round
    input logic                       pop,
    input logic                       head_patch_first,
    input round_t                     head_first_round,
    input logic   [LAYER_COUNT_W-1:0] head_commit_layers,
    input round_t                     committed_q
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

  // Window in flight, from the handshakes
  logic in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
    end else if (sched_tile_done_accept_i) begin
      in_flight_q <= 1'b0;
    end else if (sched_dec_job_valid_o && sched_dec_job_ready_i) begin
      in_flight_q <= 1'b1;
    end
  end

  // Release point of the cycle before, and whether each of the last two came from the builder
  round_t released_q;
  logic   release_pass_q;
  logic   release_pass_qq;
  round_t release_back;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '1;
      release_pass_q <= 1'b1;
      release_pass_qq <= 1'b1;
    end else begin
      released_q <= sched_link_released_round_o;
      release_pass_q <= release_pass;
      release_pass_qq <= release_pass_q;
    end
  end

  assign release_back = released_q - sched_link_released_round_o;

  // Carry row that the next job must clear: after a window retired here
  logic carry_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_stale_q <= 1'b0;
    end else if (sched_tile_retire_i) begin
      carry_stale_q <= 1'b1;
    end else if (sched_dec_job_valid_o && sched_dec_job_ready_i) begin
      carry_stale_q <= 1'b0;
    end
  end

  // Rebuild granted and not yet ended, and the row error of the cycle before
  logic rebuild_open_q;
  logic row_error_q;
  logic request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_open_q <= 1'b0;
      row_error_q <= 1'b0;
      request_q <= 1'b0;
    end else begin
      row_error_q <= sched_tile_done_accept_i &&
          (sched_tile_done_status_i == DEC_ROW_UNCORRECTABLE);
      request_q <= sched_build_rebuild_valid_o;
      if (sched_tile_rebuild_grant_i) begin
        rebuild_open_q <= 1'b1;
      end else if (build_sched_rebuilt_valid_i) begin
        rebuild_open_q <= 1'b0;
      end
    end
  end

  // Reference sums for the early link compare and the committed round
  round_t link_gap;
  round_t commit_reference;

  assign link_gap = plan_first_q - link_limit_q;
  assign commit_reference = head_first_round + round_t'(head_commit_layers) - round_t'(1);

  // Distance from the planned window's last round to the current round, and from the last built
  // round to a job's last layer
  round_t plan_age;
  round_t job_built_gap;
  logic   plan_passed;

  assign plan_age = link_sched_round_i - plan_last_q;
  assign plan_passed = (plan_age != '0) && !plan_age[ROUND_W-1];
  assign job_built_gap = built_last_q - (sched_dec_job_o.first_round +
      round_t'(sched_dec_job_o.num_layers) - round_t'(1));

  // Jobs: held until taken, one in flight, shaped by the window rules
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o && !sched_dec_job_ready_i |=> sched_dec_job_valid_o && $stable(
      sched_dec_job_o
  ));

  a_job_one_in_flight :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o |-> !in_flight_q);

  a_job_built :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o |-> !job_built_gap[ROUND_W-1]);

  a_job_tile :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o |-> (sched_dec_job_o.tile == TILE));

  a_job_distance :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o |-> sched_dec_job_o.distance[0] &&
        (sched_dec_job_o.distance >= distance_t'(MIN_DISTANCE)) &&
        (sched_dec_job_o.distance <= distance_t'(MAX_DISTANCE)));

  a_job_final_layers :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o && sched_dec_job_o.final_window |->
        (sched_dec_job_o.commit_layers == sched_dec_job_o.num_layers) &&
        (sched_dec_job_o.num_layers != '0) &&
        (sched_dec_job_o.num_layers <= LAYER_COUNT_W'(MAX_LAYERS)));

  // A window has a buffer of d layers and a commit region from ceil(d / 2) to 32 - d layers
  a_job_full_layers :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o && !sched_dec_job_o.final_window |->
        (sched_dec_job_o.num_layers == sched_dec_job_o.commit_layers +
            LAYER_COUNT_W'(sched_dec_job_o.distance)) &&
        (sched_dec_job_o.num_layers <= LAYER_COUNT_W'(MAX_LAYERS)) &&
        (sched_dec_job_o.commit_layers >=
            ((LAYER_COUNT_W'(sched_dec_job_o.distance) + LAYER_COUNT_W'(1)) >> 1)));

  // Aborts only for the window in flight, held until its done
  a_abort_in_flight :
  assert property (@(posedge clk_i) disable iff (checks_off) sched_dec_abort_o |-> in_flight_q);

  a_abort_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_abort_o && !sched_tile_done_accept_i |=> sched_dec_abort_o);

  // A row error asks for one rebuild from the next cycle until the port grants it, and no job
  // goes out until the rebuild ends
  a_rebuild_after_row_error :
  assert property (@(posedge clk_i) disable iff (checks_off)
    row_error_q |-> sched_build_rebuild_valid_o);

  a_rebuild_from_row_error :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_build_rebuild_valid_o && !request_q |-> row_error_q);

  a_rebuild_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_build_rebuild_valid_o && !sched_tile_rebuild_grant_i |=> sched_build_rebuild_valid_o);

  a_rebuild_single :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_build_rebuild_valid_o |-> !rebuild_open_q);

  a_rebuild_no_job :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_build_rebuild_valid_o || rebuild_open_q |-> !sched_dec_job_valid_o);

  a_rebuilt_open :
  assume property (@(posedge clk_i) disable iff (checks_off)
    build_sched_rebuilt_valid_i |-> rebuild_open_q);

  // The release point never steps back, unless it only follows the builder's point
  a_release_forward :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !(release_pass_q && release_pass_qq) |-> (release_back == '0) || release_back[ROUND_W-1]);

  // The queue bound holds: a window due for the queue never waits, so every window is tracked
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (checks_off) plan_due |-> !queue_full);

  // A window is queued only once the readout round can no longer fall into its span: it is
  // decided, or its last round is before the current round, which no MEASURE still to come can
  // name
  a_push_settled :
  assert property (@(posedge clk_i) disable iff (checks_off)
    push |-> plan_decided_q || plan_passed);

  // Cycles for which the current round has been past the planned window's last layer
  logic [2:0] passed_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_cycles_q <= '0;
    end else if (!plan_check_valid_q || plan_past_q || push || !plan_passed) begin
      passed_cycles_q <= '0;
    end else if (passed_cycles_q != '1) begin
      passed_cycles_q <= passed_cycles_q + 3'd1;
    end
  end

  // A window leaves the plan for the queue within a few cycles of the round boundary that passes
  // its last layer, so the queue tracks the deadlines of every window that can be late
  a_passed_queued :
  assert property (@(posedge clk_i) disable iff (checks_off) passed_cycles_q < 3'd4);

  // Readout rounds that the layout shows for the planned window's patch, inside its span, and
  // whether the layout shows one patch with two readout rounds
  round_t plan_span;
  logic   readout_in_plan;
  logic   readout_conflict;

  assign plan_span = plan_last_q - plan_first_q;

  always_comb begin
    readout_in_plan  = 1'b0;
    readout_conflict = 1'b0;
    for (int p = 0; p < int'(PATCHES); p++) begin
      if (layout_sched_patch_i[p].valid && layout_sched_patch_i[p].measure_valid) begin
        if ((layout_sched_patch_i[p].alloc_round == plan_alloc_q) &&
            (layout_sched_patch_i[p].measure_round - plan_first_q <= plan_span)) begin
          readout_in_plan = 1'b1;
        end
        for (int q = p + 1; q < int'(PATCHES); q++) begin
          if (layout_sched_patch_i[q].valid && layout_sched_patch_i[q].measure_valid &&
              (layout_sched_patch_i[q].alloc_round == layout_sched_patch_i[p].alloc_round) &&
              (layout_sched_patch_i[q].measure_round != layout_sched_patch_i[p].measure_round))
          begin
            readout_conflict = 1'b1;
          end
        end
      end
    end
  end

  // A window is queued as a window with a buffer only while no queued or promoted MEASURE of its
  // patch names a round in its span
  a_push_readout_known :
  assert property (@(posedge clk_i) disable iff (checks_off)
    push && !plan_final_q |-> !readout_in_plan);

  // The layout shows each patch with one readout round
  a_patch_readout_single :
  assert property (@(posedge clk_i) disable iff (checks_off) !readout_conflict);

  // Windows end here only with the decoder idle and no job offered
  a_retire_idle :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_tile_retire_i |-> !in_flight_q && !sched_dec_job_valid_o);

  // A job clears the carry row exactly after a window that the decoder did not abort
  a_job_clear_carry :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_dec_job_valid_o |-> (sched_dec_job_o.clear_carry == carry_stale_q));

  // Every accepted ALLOC finds room: the layout table queues at most two patches of a tile
  // beyond the one that it builds
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    cmd_tile_alloc_valid_i |-> (alloc_count < ($clog2(
      ALLOC_DEPTH + 1
  ))'(ALLOC_DEPTH)));

  // Commit regions of the kept windows never overlap, so a lookup finds at most one
  a_cover_single :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(cover_match));

  // Every tile-round commits once and in order: a retired window starts right after the last
  // committed round, unless it is the first window of a patch
  assert_commit_in_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
    pop && !head_patch_first |-> (head_first_round == committed_q + round_t'(1)));

  // The one-hot head follows the binary head
  a_head_onehot :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot(
      head_onehot_q
  ) && head_onehot_q[head_q]);

  // The committed round is the retired window's first round plus its commit layers, less one
  a_commit_round :
  assert property (@(posedge clk_i) disable iff (checks_off) pop |=> (committed_q == $past(
      commit_reference
  )));

  // The link compare made a cycle early matches the planned window whenever the plan is read
  a_plan_link_hit :
  assert property (@(posedge clk_i) disable iff (checks_off)
    plan_check_valid_q |-> (plan_link_hit_q == link_gap[ROUND_W-1]));

  // The READOUT tag flags made a cycle early match the ALLOC rounds and the last built round
  round_t plan_tag_gap;
  round_t next_tag_gap;

  assign plan_tag_gap = built_last_q - plan_alloc_q;
  assign next_tag_gap = built_last_q - next_alloc_q;

  a_tag_after_plan :
  assert property (@(posedge clk_i) disable iff (checks_off)
    tag_after_plan_q == !plan_tag_gap[ROUND_W-1]);

  a_tag_after_next :
  assert property (@(posedge clk_i) disable iff (checks_off)
    tag_after_next_q == !next_tag_gap[ROUND_W-1]);

endmodule

// Binding into every scheduler tile
bind psc_sched_tile psc_sched_tile_checker #(
    .TILE   (TILE),
    .SLOTS  (SLOTS),
    .PATCHES(PATCHES)
) u_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .sched_dec_job_valid_o      (sched_dec_job_valid_o),
    .sched_dec_job_ready_i      (sched_dec_job_ready_i),
    .sched_dec_job_o            (sched_dec_job_o),
    .sched_dec_abort_o          (sched_dec_abort_o),
    .sched_tile_done_accept_i   (sched_tile_done_accept_i),
    .sched_tile_done_status_i   (sched_tile_done_status_i),
    .sched_tile_retire_i        (sched_tile_retire_i),
    .sched_build_rebuild_valid_o(sched_build_rebuild_valid_o),
    .sched_tile_rebuild_grant_i (sched_tile_rebuild_grant_i),
    .build_sched_rebuilt_valid_i(build_sched_rebuilt_valid_i),
    .sched_link_released_round_o(sched_link_released_round_o),
    .release_pass               (release_pass),
    .cmd_tile_alloc_valid_i     (cmd_tile_alloc_valid_i),
    .alloc_count                (alloc_count),
    .plan_check_valid_q         (plan_check_valid_q),
    .plan_first_q               (plan_first_q),
    .link_limit_q               (link_limit_q),
    .plan_link_hit_q            (plan_link_hit_q),
    .link_sched_round_i         (link_sched_round_i),
    .built_last_q               (built_last_q),
    .plan_due                   (plan_due),
    .plan_decided_q             (plan_decided_q),
    .plan_past_q                (plan_past_q),
    .plan_final_q               (plan_final_q),
    .plan_alloc_q               (plan_alloc_q),
    .plan_last_q                (plan_last_q),
    .next_alloc_q               (next_alloc_q),
    .tag_after_plan_q           (tag_after_plan_q),
    .tag_after_next_q           (tag_after_next_q),
    .queue_full                 (queue_full),
    .push                       (push),
    .layout_sched_patch_i       (layout_sched_patch_i),
    .cover_match                (cover_match),
    .head_q                     (head_q),
    .head_onehot_q              (head_onehot_q),
    .pop                        (pop),
    .head_patch_first           (slot_q[head_q].patch_first),
    .head_first_round           (slot_q[head_q].first_round),
    .head_commit_layers         (slot_q[head_q].commit_layers),
    .committed_q                (committed_q)
);
