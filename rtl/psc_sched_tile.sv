// Window scheduler tile

module psc_sched_tile
  import psc_pkg::*;
#(
    parameter  tile_t       TILE        = '0,
    parameter  int unsigned SLOTS       = 32,
    parameter  int unsigned PATCHES     = LATER_PATCHES + 2,
    localparam int unsigned LateEventsW = $clog2(SLOTS + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Current round and the thresholds of the last round boundary
    input round_t       link_sched_round_i,
    input logic   [7:0] sched_soft_field_i,
    input logic   [7:0] sched_hard_field_i,
    input logic   [8:0] sched_hard_floor_i,

    // Built rounds and release point
    input logic         build_sched_built_valid_i,
    input built_round_t build_sched_built_i,
    input round_t       build_sched_released_round_i,

    // ALLOC and readout rounds of the active patch and of the queued ones
    input link_patch_t [PATCHES-1:0] layout_sched_patch_i,

    // Accepted ALLOC of the tile
    input logic      cmd_tile_alloc_valid_i,
    input round_t    cmd_tile_alloc_round_i,
    input distance_t cmd_tile_alloc_distance_i,

    // Split round of an accepted merge on the tile
    input logic   merge_tile_split_valid_i,
    input round_t merge_tile_split_round_i,

    // Tile decoder
    output logic     sched_dec_job_valid_o,
    input  logic     sched_dec_job_ready_i,
    output dec_job_t sched_dec_job_o,
    output logic     sched_dec_abort_o,

    // Done taken by the scheduler, and the oldest window that it belongs to
    input  logic                            sched_tile_done_accept_i,
    input  dec_status_e                     sched_tile_done_status_i,
    output logic                            tile_sched_retire_o,
    input  logic                            sched_tile_retire_i,
    output round_t                          tile_sched_head_first_round_o,
    output logic        [LAYER_COUNT_W-1:0] tile_sched_head_commit_layers_o,
    output logic                            tile_sched_head_final_o,
    output round_t                          tile_sched_committed_round_o,

    // Last layer of the window that commits a round of a seam window
    input  round_t seam_tile_cover_round_i,
    output logic   tile_seam_cover_found_o,
    output round_t tile_seam_cover_last_o,

    // Rebuild of the oldest window's rows after a row error
    output logic         sched_build_rebuild_valid_o,
    output rebuild_req_t sched_build_rebuild_o,
    input  logic         sched_tile_rebuild_grant_i,
    input  logic         build_sched_rebuilt_valid_i,
    input  logic         build_sched_rebuilt_failed_i,

    // Link receiver
    output round_t sched_link_released_round_o,
    input  logic   link_sched_abort_i,
    input  round_t link_sched_abort_round_i,

    // Late windows
    output logic                   tile_sched_late_o,
    output logic [LateEventsW-1:0] tile_sched_late_events_o
);

  localparam int unsigned SlotW = $clog2(SLOTS);
  localparam int unsigned CountW = $clog2(SLOTS + 1);
  localparam logic [SLOTS-1:0] HeadReset = {{(SLOTS - 1) {1'b0}}, 1'b1};

  typedef logic [LAYER_COUNT_W-1:0] layers_t;

  typedef struct packed {
    round_t first_round;
    round_t last_round;
    layers_t num_layers;
    layers_t commit_layers;
    distance_t distance;
    logic final_window;
    logic patch_first;
  } window_t;

  // Window queue
  window_t [SLOTS-1:0] slot_q;
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOTS-1:0] slot_abort_q;
  logic [SLOTS-1:0] slot_late;
  logic [SLOTS-1:0] slot_late_rise;
  logic [SLOTS-1:0] slot_hard;
  logic [SLOTS-1:0] slot_late_next;
  logic [SLOTS-1:0] slot_hard_next;
  logic [SLOTS-1:0] slot_aborted;
  logic [SLOTS-1:0] slot_aborted_next;
  logic [SlotW-1:0] head_q;
  logic [SLOTS-1:0] head_onehot_q;
  logic head_aborted;
  logic head_built_q;
  logic [SlotW-1:0] tail;
  logic [CountW-1:0] count_q;
  logic in_flight_q;
  logic queue_empty;
  logic queue_full;
  logic push;
  logic pop;
  window_t push_window;

  // Rebuild after a row error
  logic rebuild_wait_q;
  logic rebuild_head_q;
  logic rebuild_request_q;
  rebuild_req_t rebuild_word_q;
  logic rebuild_failed;

  // Current round, built progress and link requests
  round_t round_q;
  round_t built_last_q;
  logic link_abort_q;
  round_t link_limit_q;
  logic plan_link_hit_q;

  // Plan of the open patch: the next window not yet queued
  logic plan_valid_q;
  logic plan_patch_first_q;
  round_t plan_first_q;
  distance_t plan_distance_q;
  round_t plan_alloc_q;
  logic plan_readout_known_q;
  round_t plan_readout_q;

  // Patch that started while the plan was still open
  logic next_valid_q;
  round_t next_alloc_q;
  distance_t next_distance_q;
  logic next_readout_known_q;
  round_t next_readout_q;

  // Plan stages
  logic plan_check_valid_q;
  logic plan_decided_q;
  logic plan_final_q;
  logic plan_past_q;
  round_t plan_last_q;
  layers_t plan_layers_q;
  layers_t plan_commit_q;
  logic plan_ready_q;
  logic plan_passed_q;
  logic plan_late;
  logic plan_late_rise;
  logic plan_hard;
  logic plan_late_next;
  logic plan_hard_next;

  // Plan updates
  logic plan_link_abort;
  logic plan_due;
  logic plan_close;
  logic plan_advance;
  logic plan_update;
  logic plan_new;
  logic open_from_next;
  logic open_from_queue;
  logic next_load;
  logic patch_start;

  // Accepted ALLOCs not yet planned
  typedef struct packed {
    round_t alloc;
    distance_t distance;
  } patch_t;

  localparam int unsigned AllocDepth = 2;
  localparam int unsigned AllocCountW = $clog2(AllocDepth + 1);

  patch_t alloc_head;
  logic alloc_empty;
  logic [AllocCountW-1:0] alloc_count;
  logic alloc_pop;

  // Readout rounds, from the layout's patches or from the READOUT tag
  logic [PATCHES-1:0] patch_to_plan;
  logic [PATCHES-1:0] patch_to_next;
  logic layout_plan_hit;
  logic layout_next_hit;
  round_t layout_plan_round;
  round_t layout_next_round;
  logic tag_readout_q;
  logic tag_to_plan;
  logic tag_to_next;
  logic layout_to_plan;
  logic layout_to_next;
  logic learn_to_plan;
  logic learn_to_next;
  round_t learn_plan_round;
  round_t learn_next_round;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  // Take the current round through a flop of this tile, so that the deadline compares of its
  // windows start from a register and not from the timer's wide fan-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
    end else begin
      round_q <= link_sched_round_i;
    end
  end

  // Track the last built round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_last_q <= '0;
    end else if (build_sched_built_valid_i) begin
      built_last_q <= build_sched_built_i.round;
    end
  end

  // Register the link request, its round moved to a first round, and compare it with the planned
  // window's first round in the same cycle. The result is read only while the plan stage is
  // valid, and that stage drops for two cycles after every plan update, so the first round it was
  // compared with is still the planned one.
  round_t link_limit;

  assign link_limit = link_sched_abort_round_i + round_t'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_abort_q <= 1'b0;
      link_limit_q <= '0;
      plan_link_hit_q <= 1'b0;
    end else begin
      link_abort_q <= link_sched_abort_i;
      link_limit_q <= link_limit;
      plan_link_hit_q <= !round_reached_by(link_limit, plan_first_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------

  // Find the readout round of the open and the held patch among the layout's patches by their
  // ALLOC rounds. A promote can show one patch twice for a cycle, with the same rounds, so the
  // first match is taken.
  always_comb begin
    layout_plan_hit = 1'b0;
    layout_next_hit = 1'b0;
    layout_plan_round = '0;
    layout_next_round = '0;
    for (int p = int'(PATCHES) - 1; p >= 0; p--) begin
      patch_to_plan[p] = layout_sched_patch_i[p].valid && layout_sched_patch_i[p].measure_valid &&
          (layout_sched_patch_i[p].alloc_round == plan_alloc_q);
      patch_to_next[p] = layout_sched_patch_i[p].valid && layout_sched_patch_i[p].measure_valid &&
          (layout_sched_patch_i[p].alloc_round == next_alloc_q);
      if (patch_to_plan[p]) begin
        layout_plan_hit   = 1'b1;
        layout_plan_round = layout_sched_patch_i[p].measure_round;
      end
      if (patch_to_next[p]) begin
        layout_next_hit   = 1'b1;
        layout_next_round = layout_sched_patch_i[p].measure_round;
      end
    end
  end

  assign layout_to_next = next_valid_q && !next_readout_known_q && layout_next_hit;
  assign layout_to_plan = plan_valid_q && !plan_readout_known_q && layout_plan_hit;

  // Give a READOUT tag to the patch whose ALLOC round it follows, the held patch first. The tag
  // is taken a cycle late, with its round in the last built round. The ALLOC rounds are compared
  // with the last built round a cycle ahead, on the values the registers take at the clock edge,
  // so that the plan's load enables see only flags.
  round_t built_last_next;
  logic after_next_held;
  logic after_plan_held;
  logic after_alloc_head;
  logic tag_after_next_q;
  logic tag_after_plan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_readout_q <= 1'b0;
    end else begin
      tag_readout_q <= build_sched_built_valid_i && build_sched_built_i.tag.readout;
    end
  end

  assign built_last_next = build_sched_built_valid_i ? build_sched_built_i.round : built_last_q;
  assign after_next_held = round_reached_by(next_alloc_q, built_last_next);
  assign after_plan_held = round_reached_by(plan_alloc_q, built_last_next);
  assign after_alloc_head = round_reached_by(alloc_head.alloc, built_last_next);

  // Select the compare that matches each register's next ALLOC round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_after_next_q <= 1'b1;
      tag_after_plan_q <= 1'b1;
    end else begin
      tag_after_next_q <= next_load ? after_alloc_head : after_next_held;
      if (open_from_next) begin
        tag_after_plan_q <= after_next_held;
      end else if (open_from_queue) begin
        tag_after_plan_q <= after_alloc_head;
      end else begin
        tag_after_plan_q <= after_plan_held;
      end
    end
  end

  assign tag_to_next = tag_readout_q && next_valid_q && tag_after_next_q;
  assign tag_to_plan = tag_readout_q && plan_valid_q && !tag_to_next && tag_after_plan_q;

  assign learn_to_plan = tag_to_plan || layout_to_plan;
  assign learn_to_next = tag_to_next || layout_to_next;
  assign learn_plan_round = tag_to_plan ? built_last_q : layout_plan_round;
  assign learn_next_round = tag_to_next ? built_last_q : layout_next_round;

  // Queue each accepted ALLOC of the tile, so that the first window of a patch is planned and
  // timed before its ALLOC round is built
  logic [$bits(patch_t)-1:0] alloc_word;

  psc_reg_fifo #(
      .DATA_W($bits(patch_t)),
      .DEPTH (AllocDepth)
  ) u_alloc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (cmd_tile_alloc_valid_i),
      .data_i ({cmd_tile_alloc_round_i, cmd_tile_alloc_distance_i}),
      .pop_i  (alloc_pop),
      .data_o (alloc_word),
      .empty_o(alloc_empty),
      .count_o(alloc_count)
  );

  assign alloc_head = patch_t'(alloc_word);

  // Plan stages 1 and 2: commit region ending exactly at the next split round, final window test,
  // last layer and layer count; the window is decided once the readout round is known or the
  // built rounds have passed its span without a READOUT tag
  psc_sched_span u_span (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .merge_span_split_valid_i (merge_tile_split_valid_i),
      .merge_span_split_round_i (merge_tile_split_round_i),
      .plan_span_valid_i        (plan_valid_q),
      .plan_span_update_i       (plan_update),
      .plan_span_first_i        (plan_first_q),
      .plan_span_distance_i     (plan_distance_q),
      .plan_span_readout_known_i(plan_readout_known_q),
      .plan_span_readout_i      (plan_readout_q),
      .plan_span_built_last_i   (built_last_q),
      .span_plan_valid_o        (plan_check_valid_q),
      .span_plan_commit_layers_o(plan_commit_q),
      .span_plan_num_layers_o   (plan_layers_q),
      .span_plan_last_round_o   (plan_last_q),
      .span_plan_final_o        (plan_final_q),
      .span_plan_past_o         (plan_past_q),
      .span_plan_decided_o      (plan_decided_q)
  );

  // Rounds elapsed since the planned window's last layer, which also start a queued window's
  // deadlines from the push cycle
  round_t push_elapsed;

  assign push_elapsed = round_q - plan_last_q;

  // Plan stage 3: the last layer has been built, or the current round has passed it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_ready_q  <= 1'b0;
      plan_passed_q <= 1'b0;
    end else begin
      plan_ready_q <= plan_check_valid_q && !plan_update &&
          round_reached_by(plan_last_q, built_last_q);
      plan_passed_q <= plan_check_valid_q && !plan_update && (push_elapsed != '0) &&
          !push_elapsed[ROUND_W-1];
    end
  end

  // Queue the planned window once it is ready, once the current round has passed its last layer,
  // or for the link. A window whose last layer is past is settled even when its readout round is
  // unknown: every MEASURE still to come names a round after the current round plus the command
  // lead, and the plan has the readout round of every queued one, so none can fall into its span.
  // The window then keeps its own deadlines in the queue, whatever the windows ahead of it wait
  // for, and no window behind the plan can be late yet.
  assign plan_link_abort = link_abort_q && queue_empty && plan_link_hit_q;
  assign plan_due = plan_check_valid_q && !plan_past_q &&
      (plan_ready_q || plan_passed_q || (plan_decided_q && plan_link_abort));
  assign push = plan_due && !queue_full;

  assign push_window = '{
          first_round: plan_first_q,
          last_round: plan_last_q,
          num_layers: plan_layers_q,
          commit_layers: plan_final_q ? plan_layers_q : plan_commit_q,
          distance: plan_distance_q,
          final_window: plan_final_q,
          patch_first: plan_patch_first_q
      };

  // Step to the next window, or close the patch after its final window
  assign plan_close = plan_check_valid_q && (plan_past_q || (push && plan_final_q));
  assign plan_advance = push && !plan_final_q;

  // Open the plan from the held patch or the oldest queued ALLOC, and hold the next one behind it
  assign patch_start = build_sched_built_valid_i && build_sched_built_i.patch_start;
  assign open_from_next = plan_close && next_valid_q;
  assign open_from_queue = (!plan_valid_q || plan_close) && !next_valid_q && !alloc_empty;
  assign next_load = !alloc_empty && (open_from_next || (plan_valid_q && !plan_close &&
      !next_valid_q));
  assign alloc_pop = open_from_queue || next_load;

  assign plan_new = open_from_next || open_from_queue || plan_advance;
  assign plan_update = plan_new || plan_close || learn_to_plan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
      plan_patch_first_q <= 1'b0;
      plan_first_q <= '0;
      plan_distance_q <= '0;
      plan_alloc_q <= '0;
      plan_readout_known_q <= 1'b0;
      plan_readout_q <= '0;
    end else if (open_from_next) begin
      plan_valid_q <= 1'b1;
      plan_patch_first_q <= 1'b1;
      plan_first_q <= next_alloc_q;
      plan_distance_q <= next_distance_q;
      plan_alloc_q <= next_alloc_q;
      plan_readout_known_q <= next_readout_known_q || learn_to_next;
      plan_readout_q <= learn_to_next ? learn_next_round : next_readout_q;
    end else if (open_from_queue) begin
      plan_valid_q <= 1'b1;
      plan_patch_first_q <= 1'b1;
      plan_first_q <= alloc_head.alloc;
      plan_distance_q <= alloc_head.distance;
      plan_alloc_q <= alloc_head.alloc;
      plan_readout_known_q <= 1'b0;
    end else if (plan_close) begin
      plan_valid_q <= 1'b0;
    end else begin
      if (plan_advance) begin
        plan_patch_first_q <= 1'b0;
        plan_first_q <= plan_first_q + round_t'(plan_commit_q);
      end
      if (learn_to_plan) begin
        plan_readout_known_q <= 1'b1;
        plan_readout_q <= learn_plan_round;
      end
    end
  end

  // Hold one patch behind the open plan
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_alloc_q <= '0;
      next_distance_q <= '0;
      next_readout_known_q <= 1'b0;
      next_readout_q <= '0;
    end else if (next_load) begin
      next_valid_q <= 1'b1;
      next_alloc_q <= alloc_head.alloc;
      next_distance_q <= alloc_head.distance;
      next_readout_known_q <= 1'b0;
    end else if (open_from_next) begin
      next_valid_q <= 1'b0;
    end else if (learn_to_next) begin
      next_readout_known_q <= 1'b1;
      next_readout_q <= learn_next_round;
    end
  end

  // Deadlines of the planned window
  psc_sched_deadline u_plan_deadline (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .link_sched_round_i          (round_q),
      .sched_soft_field_i          (sched_soft_field_i),
      .sched_hard_field_i          (sched_hard_field_i),
      .sched_hard_floor_i          (sched_hard_floor_i),
      .tile_deadline_valid_i       (plan_valid_q),
      .tile_deadline_stable_i      (plan_check_valid_q && !plan_update),
      .tile_deadline_load_i        (plan_new || push),
      .tile_deadline_load_fresh_i  (1'b0),
      .tile_deadline_late_preset_i (1'b0),
      .tile_deadline_aborted_i     (1'b0),
      .tile_deadline_last_round_i  (plan_last_q),
      .tile_deadline_load_elapsed_i('0),
      .tile_deadline_distance_i    (plan_distance_q),
      .deadline_tile_late_o        (plan_late),
      .deadline_tile_late_rise_o   (plan_late_rise),
      .deadline_tile_hard_o        (plan_hard),
      .deadline_tile_late_next_o   (plan_late_next),
      .deadline_tile_hard_next_o   (plan_hard_next)
  );

  // ---------------------------------------------------------------------------
  // Window queue
  // ---------------------------------------------------------------------------

  assign queue_empty = (count_q == '0);
  assign queue_full = (count_q == CountW'(SLOTS));
  assign tail = head_q + SlotW'(count_q);

  // Retire the oldest window once it has committed or ended, in the decoder or here; a table or
  // row error restarts it
  assign pop = sched_tile_retire_i || (sched_tile_done_accept_i &&
      (sched_tile_done_status_i inside {DEC_OK, DEC_ABORTED}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      head_onehot_q <= HeadReset;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_q + SlotW'(1);
        head_onehot_q <= {head_onehot_q[SLOTS-2:0], head_onehot_q[SLOTS-1]};
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[tail] <= push_window;
    end
  end

  // Track the last committed round; rounds of an aborted window count as committed
  localparam int unsigned HighW = ROUND_W - LAYER_COUNT_W;

  typedef logic [HighW-1:0] round_high_t;

  round_t committed_q;
  round_t head_first;
  logic [LAYER_COUNT_W+1:0] commit_low;
  round_high_t head_high;
  round_high_t high_up;
  round_high_t high_down;
  round_high_t commit_high;

  // Add the layer count to the low bits alone, and pick the high bits from three precomputed
  // values. The head select already takes most of the cycle, so a carry must not ripple through
  // the whole round after it.
  assign head_first = slot_q[head_q].first_round;
  assign head_high = head_first[ROUND_W-1:LAYER_COUNT_W];
  assign commit_low = {2'b00, head_first[LAYER_COUNT_W-1:0]} +
      {2'b00, slot_q[head_q].commit_layers} - (LAYER_COUNT_W + 2)'(1);

  // Step the high bits up or down without an adder
  always_comb begin
    for (int i = 0; i < HighW; i++) begin
      logic low_ones;
      logic low_zeros;
      low_ones  = 1'b1;
      low_zeros = 1'b1;
      for (int j = 0; j < i; j++) begin
        low_ones  = low_ones && head_high[j];
        low_zeros = low_zeros && !head_high[j];
      end
      high_up[i]   = head_high[i] ^ low_ones;
      high_down[i] = head_high[i] ^ low_zeros;
    end
  end

  // Select by the carry or borrow of the low sum (2'b10 never occurs)
  always_comb begin
    unique case (commit_low[LAYER_COUNT_W+1:LAYER_COUNT_W])
      2'b01:   commit_high = high_up;
      2'b11:   commit_high = high_down;
      default: commit_high = head_high;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '1;
    end else if (pop) begin
      committed_q <= {commit_high, commit_low[LAYER_COUNT_W-1:0]};
    end
  end

  assign tile_sched_committed_round_o = committed_q;

  // Look up the window that commits a round, among the queued windows and the ones that left
  logic [SLOTS-1:0] slot_written_q;
  logic [SLOTS-1:0] slot_write;
  round_t [SLOTS-1:0] slot_first;
  layers_t [SLOTS-1:0] slot_commit;
  round_t [SLOTS-1:0] slot_last;
  logic [SLOTS-1:0] cover_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_written_q <= '0;
    end else begin
      slot_written_q <= slot_written_q | slot_write;
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_write[i]  = push && (tail == SlotW'(i));
      slot_first[i]  = slot_q[i].first_round;
      slot_commit[i] = slot_q[i].commit_layers;
      slot_last[i]   = slot_q[i].last_round;
    end
  end

  psc_sched_cover #(
      .SLOTS(SLOTS)
  ) u_cover (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seam_cover_round_i (seam_tile_cover_round_i),
      .tile_cover_known_i (slot_written_q),
      .tile_cover_write_i (slot_write),
      .tile_cover_first_i (slot_first),
      .tile_cover_commit_i(slot_commit),
      .tile_cover_last_i  (slot_last),
      .cover_seam_found_o (tile_seam_cover_found_o),
      .cover_seam_last_o  (tile_seam_cover_last_o),
      .cover_seam_match_o (cover_match)
  );

  // Abort the oldest window while the link needs a slot that it holds
  logic head_link_abort;

  assign head_link_abort = link_abort_q && !queue_empty && !round_reached_by(
      link_limit_q, slot_q[head_q].first_round
  );

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    logic slot_push;
    logic slot_pop;

    assign slot_push = push && (tail == SlotW'(i));
    assign slot_pop = pop && head_onehot_q[i];
    assign slot_aborted[i] = slot_abort_q[i] || slot_hard[i];
    assign slot_aborted_next[i] = slot_abort_q[i] || slot_hard_next[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[i] <= 1'b0;
        slot_abort_q[i] <= 1'b0;
      end else if (slot_push) begin
        slot_valid_q[i] <= 1'b1;
        slot_abort_q[i] <= plan_hard_next || plan_link_abort;
      end else if (slot_pop) begin
        slot_valid_q[i] <= 1'b0;
        slot_abort_q[i] <= 1'b0;
      end else if ((head_link_abort || rebuild_failed) && head_onehot_q[i]) begin
        slot_abort_q[i] <= 1'b1;
      end
    end

    // Track a pushed window from its push cycle, so that a push at a round boundary adds no cycle
    psc_sched_deadline u_deadline (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .link_sched_round_i          (round_q),
        .sched_soft_field_i          (sched_soft_field_i),
        .sched_hard_field_i          (sched_hard_field_i),
        .sched_hard_floor_i          (sched_hard_floor_i),
        .tile_deadline_valid_i       (slot_valid_q[i]),
        .tile_deadline_stable_i      (slot_valid_q[i]),
        .tile_deadline_load_i        (slot_push),
        .tile_deadline_load_fresh_i  (1'b1),
        .tile_deadline_late_preset_i (plan_late_next),
        .tile_deadline_aborted_i     (slot_aborted[i]),
        .tile_deadline_last_round_i  (slot_q[i].last_round),
        .tile_deadline_load_elapsed_i(push_elapsed),
        .tile_deadline_distance_i    (slot_q[i].distance),
        .deadline_tile_late_o        (slot_late[i]),
        .deadline_tile_late_rise_o   (slot_late_rise[i]),
        .deadline_tile_hard_o        (slot_hard[i]),
        .deadline_tile_late_next_o   (slot_late_next[i]),
        .deadline_tile_hard_next_o   (slot_hard_next[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  logic dec_ready_q;
  logic offer_q;
  logic clear_carry_q;
  logic head_free;
  logic job_taken;
  logic row_end;

  assign head_free = !queue_empty && !in_flight_q;

  // Read the oldest window's abort through the one-hot head, because the retire request crosses
  // the other tiles' arbitration and their pops in the same cycle
  assign head_aborted = |(slot_aborted & head_onehot_q);
  assign job_taken = sched_dec_job_valid_o && sched_dec_job_ready_i;
  assign row_end = sched_tile_done_accept_i && (sched_tile_done_status_i == DEC_ROW_UNCORRECTABLE);

  // Send the oldest window, again after a restart; one window in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
    end else if (sched_tile_done_accept_i) begin
      in_flight_q <= 1'b0;
    end else if (job_taken) begin
      in_flight_q <= 1'b1;
    end
  end

  // Test whether the oldest window's last layer has been built, because a window whose last layer
  // has passed is queued before its rows are. The flag is found again in the cycle after the head
  // moves.
  round_t head_last;

  always_comb begin
    head_last = '0;
    for (int i = 0; i < SLOTS; i++) begin
      head_last = head_last | (slot_q[i].last_round & {ROUND_W{head_onehot_q[i]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_built_q <= 1'b0;
    end else begin
      head_built_q <= !queue_empty && !pop && round_reached_by(head_last, built_last_q);
    end
  end

  // Offer a built job only to a decoder that was ready in the cycle before, so that no job waits
  // in front of a busy decoder past its hard deadline; an offered job stays offered until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_ready_q <= 1'b0;
      offer_q <= 1'b0;
    end else begin
      dec_ready_q <= sched_dec_job_ready_i;
      offer_q <= sched_dec_job_valid_o && !sched_dec_job_ready_i;
    end
  end

  assign sched_dec_job_valid_o = head_free && !rebuild_wait_q &&
      (offer_q || (dec_ready_q && head_built_q && !head_aborted));

  // End an aborted window that was never sent here, without the decoder
  assign tile_sched_retire_o = head_free && !offer_q && head_aborted;

  // Rebuild the rows of a window that met an uncorrectable detector word, then send it again
  // No job goes out until the rebuild ends, even when the window is retired meanwhile, so that
  // no later window reads rows that are being written. A failed rebuild ends the window as an
  // abort if it is still the oldest.
  assign rebuild_failed = build_sched_rebuilt_valid_i && build_sched_rebuilt_failed_i
      && rebuild_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_wait_q <= 1'b0;
      rebuild_head_q <= 1'b0;
      rebuild_request_q <= 1'b0;
    end else begin
      if (row_end) begin
        rebuild_request_q <= 1'b1;
      end else if (sched_tile_rebuild_grant_i) begin
        rebuild_request_q <= 1'b0;
      end
      if (row_end) begin
        rebuild_wait_q <= 1'b1;
        rebuild_head_q <= 1'b1;
      end else begin
        if (build_sched_rebuilt_valid_i) begin
          rebuild_wait_q <= 1'b0;
          rebuild_head_q <= 1'b0;
        end
        if (pop) begin
          rebuild_head_q <= 1'b0;
        end
      end
    end
  end

  // Ask for the window's rows; the request waits while the port serves a seam window
  always_ff @(posedge clk_i) begin
    if (row_end) begin
      rebuild_word_q <= '{
          first_round: slot_q[head_q].first_round,
          num_layers: slot_q[head_q].num_layers,
          distance: slot_q[head_q].distance,
          patch_first: slot_q[head_q].patch_first
      };
    end
  end

  assign sched_build_rebuild_valid_o = rebuild_request_q;
  assign sched_build_rebuild_o = rebuild_word_q;

  // Clear the decoder's carry row after a window that ended without its abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_carry_q <= 1'b0;
    end else if (sched_tile_retire_i) begin
      clear_carry_q <= 1'b1;
    end else if (job_taken) begin
      clear_carry_q <= 1'b0;
    end
  end

  assign sched_dec_job_o = '{
          tile: TILE,
          first_round: slot_q[head_q].first_round,
          num_layers: slot_q[head_q].num_layers,
          commit_layers: slot_q[head_q].commit_layers,
          distance: slot_q[head_q].distance,
          final_window: slot_q[head_q].final_window,
          clear_carry: clear_carry_q
      };
  assign sched_dec_abort_o = in_flight_q && head_aborted;

  assign tile_sched_head_first_round_o = slot_q[head_q].first_round;
  assign tile_sched_head_commit_layers_o = slot_q[head_q].commit_layers;
  assign tile_sched_head_final_o = slot_q[head_q].final_window;

  // ---------------------------------------------------------------------------
  // Release point
  // ---------------------------------------------------------------------------

  // Hold the oldest window's first round minus 2, else pass the builder's point. The first window
  // of a patch reads no row before its ALLOC round, so it holds its first round minus 1, the
  // builder's point of a free tile with a queued ALLOC: the point then never steps back, and it
  // follows the builder forward over any distance when the tile is idle.
  round_t released_q;
  logic   release_window_q;
  round_t head_back;
  round_t plan_back;
  logic   release_pass;

  assign head_back = slot_q[head_q].patch_first ? round_t'(1) : round_t'(2);
  assign plan_back = plan_patch_first_q ? round_t'(1) : round_t'(2);

  // Mark the builder's point passed through, for the checker
  assign release_pass = queue_empty && !plan_valid_q && !patch_start;

  // Hold a window's point when the windows of a patch ended before the builder reached their
  // rounds, until the builder passes it; a point not taken from a window follows the builder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '1;
      release_window_q <= 1'b0;
    end else if (rebuild_wait_q) begin
      // Hold the point while a rebuild reads the raw ring, even past a retired window
      released_q <= released_q;
    end else if (!queue_empty) begin
      released_q <= slot_q[head_q].first_round - head_back;
      release_window_q <= 1'b1;
    end else if (plan_valid_q) begin
      released_q <= plan_first_q - plan_back;
      release_window_q <= 1'b1;
    end else if (patch_start) begin
      released_q <= build_sched_built_i.round - round_t'(1);
      release_window_q <= 1'b1;
    end else if (!release_window_q ||
                 round_reached_by(released_q, build_sched_released_round_i)) begin
      released_q <= build_sched_released_round_i;
      release_window_q <= 1'b0;
    end
  end

  assign sched_link_released_round_o = released_q;

  // ---------------------------------------------------------------------------
  // Late windows
  // ---------------------------------------------------------------------------

  // Count the windows that became late this cycle
  logic [LateEventsW-1:0] late_events;
  logic [LateEventsW-1:0] late_events_q;

  // A rise of the planned window counts unless the window vanished past the readout round
  always_comb begin
    late_events = LateEventsW'(plan_late_rise && (push || !plan_new));
    for (int i = 0; i < SLOTS; i++) begin
      late_events = late_events + LateEventsW'(slot_late_rise[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_events_q <= '0;
    end else begin
      late_events_q <= late_events;
    end
  end

  // Raise the late flag with this cycle's compare, which makes up for the flop of the round
  assign tile_sched_late_o = (plan_valid_q && plan_late_next && !plan_hard_next) ||
      |(slot_valid_q & slot_late_next & ~slot_aborted_next);
  assign tile_sched_late_events_o = late_events_q;

  logic unused_signals;
  assign unused_signals = ^{build_sched_built_i.tag, build_sched_built_i.distance, slot_late,
      plan_late, plan_hard, cover_match, alloc_count};

endmodule
