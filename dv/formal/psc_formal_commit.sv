// Commit order proof harness

module psc_formal_commit
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input round_t       link_sched_round_i,
    input logic   [7:0] sched_soft_field_i,
    input logic   [7:0] sched_hard_field_i,
    input logic   [8:0] sched_hard_floor_i,

    input logic         build_sched_built_valid_i,
    input built_round_t build_sched_built_i,
    input round_t       build_sched_released_round_i,
    input link_patch_t [LATER_PATCHES+1:0] layout_sched_patch_i,

    input logic      cmd_tile_alloc_valid_i,
    input round_t    cmd_tile_alloc_round_i,
    input distance_t cmd_tile_alloc_distance_i,

    input logic   merge_tile_split_valid_i,
    input round_t merge_tile_split_round_i,

    input round_t seam_tile_cover_round_i,
    input logic   sched_tile_rebuild_grant_i,

    input logic sched_dec_job_ready_i,

    input logic        sched_tile_done_accept_i,
    input dec_status_e sched_tile_done_status_i,
    input logic        sched_tile_retire_i,

    input logic build_sched_rebuilt_valid_i,
    input logic build_sched_rebuilt_failed_i,

    input logic   link_sched_abort_i,
    input round_t link_sched_abort_round_i
);

  localparam int unsigned Slots = 2;
  localparam int unsigned LateEventsW = $clog2(Slots + 2);

  logic                             sched_dec_job_valid;
  dec_job_t                         sched_dec_job;
  logic                             sched_dec_abort;
  logic                             tile_sched_retire;
  round_t                           tile_sched_head_first_round;
  logic         [LAYER_COUNT_W-1:0] tile_sched_head_commit_layers;
  logic                             tile_sched_head_final;
  round_t                           tile_sched_committed_round;
  logic                             tile_seam_cover_found;
  round_t                           tile_seam_cover_last;
  logic                             sched_build_rebuild_valid;
  rebuild_req_t                     sched_build_rebuild;
  round_t                           sched_link_released_round;
  logic                             tile_sched_late;
  logic         [  LateEventsW-1:0] tile_sched_late_events;

  psc_sched_tile #(
      .TILE ('0),
      .SLOTS(Slots)
  ) u_tile (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .link_sched_round_i             (link_sched_round_i),
      .sched_soft_field_i             (sched_soft_field_i),
      .sched_hard_field_i             (sched_hard_field_i),
      .sched_hard_floor_i             (sched_hard_floor_i),
      .build_sched_built_valid_i      (build_sched_built_valid_i),
      .build_sched_built_i            (build_sched_built_i),
      .build_sched_released_round_i   (build_sched_released_round_i),
      .layout_sched_patch_i           (layout_sched_patch_i),
      .cmd_tile_alloc_valid_i         (cmd_tile_alloc_valid_i),
      .cmd_tile_alloc_round_i         (cmd_tile_alloc_round_i),
      .cmd_tile_alloc_distance_i      (cmd_tile_alloc_distance_i),
      .merge_tile_split_valid_i       (merge_tile_split_valid_i),
      .merge_tile_split_round_i       (merge_tile_split_round_i),
      .sched_dec_job_valid_o          (sched_dec_job_valid),
      .sched_dec_job_ready_i          (sched_dec_job_ready_i),
      .sched_dec_job_o                (sched_dec_job),
      .sched_dec_abort_o              (sched_dec_abort),
      .sched_tile_done_accept_i       (sched_tile_done_accept_i),
      .sched_tile_done_status_i       (sched_tile_done_status_i),
      .tile_sched_retire_o            (tile_sched_retire),
      .sched_tile_retire_i            (sched_tile_retire_i),
      .tile_sched_head_first_round_o  (tile_sched_head_first_round),
      .tile_sched_head_commit_layers_o(tile_sched_head_commit_layers),
      .tile_sched_head_final_o        (tile_sched_head_final),
      .tile_sched_committed_round_o   (tile_sched_committed_round),
      .seam_tile_cover_round_i        (seam_tile_cover_round_i),
      .tile_seam_cover_found_o        (tile_seam_cover_found),
      .tile_seam_cover_last_o         (tile_seam_cover_last),
      .sched_build_rebuild_valid_o    (sched_build_rebuild_valid),
      .sched_build_rebuild_o          (sched_build_rebuild),
      .sched_tile_rebuild_grant_i     (sched_tile_rebuild_grant_i),
      .build_sched_rebuilt_valid_i    (build_sched_rebuilt_valid_i),
      .build_sched_rebuilt_failed_i   (build_sched_rebuilt_failed_i),
      .sched_link_released_round_o    (sched_link_released_round),
      .link_sched_abort_i             (link_sched_abort_i),
      .link_sched_abort_round_i       (link_sched_abort_round_i),
      .tile_sched_late_o              (tile_sched_late),
      .tile_sched_late_events_o       (tile_sched_late_events)
  );

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Scheduler retires only a window that the tile ended itself
  always_comb begin
    if (!tile_sched_retire) begin
      assume (!sched_tile_retire_i);
    end
  end

endmodule
