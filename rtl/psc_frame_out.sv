// Frame and outcome unit

module psc_frame_out
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Result slots and checked commands of the command controller
    output logic                           frame_cmd_slot_free_o,
    output logic      [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input  logic                           cmd_frame_slot_take_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input  logic                           cmd_frame_valid_i,
    input  cmd_word_t                      cmd_frame_cmd_i,
    input  logic                           cmd_frame_accept_i,
    input  error_e                         cmd_frame_error_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_i,

    // Commit records of the tile decoders
    input  logic        [NUM_TILES-1:0] dec_frame_commit_valid_i,
    output logic        [NUM_TILES-1:0] frame_dec_commit_ready_o,
    input  commit_rec_t [NUM_TILES-1:0] dec_frame_commit_i,

    // Windows that ended without a commit record
    input  logic        sched_frame_end_valid_i,
    output logic        frame_sched_end_ready_o,
    input  window_end_t sched_frame_end_i,

    // Raw parity events of the builder
    input  logic       build_frame_event_valid_i,
    output logic       frame_build_event_ready_o,
    input  raw_event_t build_frame_event_i,

    // Seam window results
    input  logic         sched_frame_seam_valid_i,
    output logic         frame_sched_seam_ready_o,
    input  seam_result_t sched_frame_seam_i,

    // Result stream
    output logic                res_tvalid_o,
    input  logic                res_tready_i,
    output logic [RESULT_W-1:0] res_tdata_o,

    // Health
    output logic          [NUM_TILES-1:0] frame_health_untrusted_set_o,
    output logic          [NUM_TILES-1:0] frame_health_alloc_o,
    output logic                          frame_health_fault_valid_o,
    input  logic                          health_frame_fault_ready_i,
    output fault_record_t                 frame_health_fault_o
);

  // Intake stage
  logic run;
  commit_rec_t [NUM_TILES-1:0] commit;
  logic [NUM_TILES-1:0] commit_apply;
  logic [NUM_TILES-1:0] commit_untrusted;
  logic [NUM_TILES-1:0] segment_request;
  round_t [NUM_TILES-1:0] segment_round;
  logic [NUM_TILES-1:0] segment_apply;
  logic end_valid;
  window_end_t window_end;
  logic [NUM_TILES-1:0] end_hit;
  raw_event_t event_word;
  logic start_valid;
  logic split_valid;
  logic split_quiet;
  logic [NUM_TILES-1:0] split_fault_request;
  round_t [NUM_TILES-1:0] split_fault_round;
  logic [NUM_TILES-1:0] split_fault_grant;
  logic [NUM_TILES-1:0] alloc_hit;
  frame_alloc_t [NUM_TILES-1:0] alloc_info;
  logic [NUM_TILES-1:0] realloc;
  frame_alloc_t realloc_info;
  logic [NUM_TILES-1:0] alloc_fault_request;
  round_t [NUM_TILES-1:0] alloc_fault_round;
  logic [NUM_TILES-1:0] alloc_fault_grant;
  logic [NUM_TILES-1:0] live;
  round_t [NUM_TILES-1:0] live_round;
  logic [NUM_TILES-1:0] final_done;
  round_t [NUM_TILES-1:0] committed;
  frame_readout_t [NUM_TILES-1:0] readout;
  logic [NUM_TILES-1:0] form;

  psc_frame_intake #(
      .SURGERY_EN(SURGERY_EN)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(init_done_i),
      .dec_frame_commit_valid_i(dec_frame_commit_valid_i),
      .frame_dec_commit_ready_o(frame_dec_commit_ready_o),
      .dec_frame_commit_i(dec_frame_commit_i),
      .sched_frame_end_valid_i(sched_frame_end_valid_i),
      .frame_sched_end_ready_o(frame_sched_end_ready_o),
      .sched_frame_end_i(sched_frame_end_i),
      .build_frame_event_valid_i(build_frame_event_valid_i),
      .frame_build_event_ready_o(frame_build_event_ready_o),
      .build_frame_event_i(build_frame_event_i),
      .intake_frame_run_o(run),
      .intake_state_commit_o(commit),
      .intake_state_commit_apply_o(commit_apply),
      .intake_state_commit_untrusted_o(commit_untrusted),
      .intake_merge_seg_request_o(segment_request),
      .intake_merge_seg_round_o(segment_round),
      .merge_intake_seg_apply_i(segment_apply),
      .intake_merge_end_valid_o(end_valid),
      .intake_merge_end_o(window_end),
      .intake_state_end_hit_o(end_hit),
      .intake_merge_event_o(event_word),
      .intake_merge_start_valid_o(start_valid),
      .intake_merge_split_valid_o(split_valid),
      .merge_intake_split_quiet_i(split_quiet),
      .intake_outcome_split_fault_request_o(split_fault_request),
      .intake_outcome_split_fault_round_o(split_fault_round),
      .outcome_intake_split_fault_grant_i(split_fault_grant),
      .intake_state_alloc_o(alloc_hit),
      .intake_state_alloc_info_o(alloc_info),
      .intake_state_realloc_o(realloc),
      .intake_state_realloc_info_o(realloc_info),
      .intake_outcome_alloc_fault_request_o(alloc_fault_request),
      .intake_outcome_alloc_fault_round_o(alloc_fault_round),
      .outcome_intake_alloc_fault_grant_i(alloc_fault_grant),
      .intake_frame_live_o(live),
      .intake_frame_alloc_round_o(live_round),
      .intake_outcome_final_done_o(final_done),
      .intake_outcome_committed_o(committed),
      .intake_outcome_readout_o(readout),
      .outcome_intake_form_i(form)
  );

  // Frame stage
  frame_fold_t fold;
  logic [NUM_TILES-1:0] seam_lost;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] segment_term;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] segment_high;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] segment_offset;
  logic [NUM_TILES-1:0] frame_x;
  logic [NUM_TILES-1:0] frame_z;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] frame_high;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] offset;
  logic [NUM_TILES-1:0] untrusted;

  psc_frame_state u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .intake_state_alloc_i(alloc_hit),
      .intake_state_alloc_info_i(alloc_info),
      .intake_state_realloc_i(realloc),
      .intake_state_realloc_info_i(realloc_info),
      .intake_state_commit_i(commit),
      .intake_state_commit_apply_i(commit_apply),
      .intake_state_commit_untrusted_i(commit_untrusted),
      .intake_state_end_hit_i(end_hit),
      .merge_state_fold_i(fold),
      .merge_state_lost_i(seam_lost),
      .state_merge_seg_term_o(segment_term),
      .state_merge_seg_high_o(segment_high),
      .state_merge_seg_offset_o(segment_offset),
      .state_frame_x_o(frame_x),
      .state_frame_z_o(frame_z),
      .state_frame_high_o(frame_high),
      .state_frame_offset_o(offset),
      .state_frame_untrusted_o(untrusted),
      .frame_health_untrusted_set_o(frame_health_untrusted_set_o),
      .frame_health_alloc_o(frame_health_alloc_o)
  );

  // Outcome stage
  logic check_merge;
  logic check_split;
  logic check_close;
  logic [NUM_TILES-1:0] check_tiles;
  logic check_split_wait;
  logic [RESULT_SLOTS-1:0] split_clear;
  logic [RESULT_SLOTS-1:0] slot_hold;
  logic [RESULT_SLOTS-1:0] merge_form;
  logic [RESULT_SLOTS-1:0] merge_value;
  logic [RESULT_SLOTS-1:0] merge_untrusted;

  psc_frame_outcome #(
      .SURGERY_EN(SURGERY_EN)
  ) u_outcome (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .intake_outcome_run_i(run),
      .frame_cmd_slot_free_o(frame_cmd_slot_free_o),
      .frame_cmd_slot_o(frame_cmd_slot_o),
      .cmd_frame_slot_take_i(cmd_frame_slot_take_i),
      .cmd_frame_slot_take_index_i(cmd_frame_slot_take_index_i),
      .cmd_frame_valid_i(cmd_frame_valid_i),
      .cmd_frame_cmd_i(cmd_frame_cmd_i),
      .cmd_frame_accept_i(cmd_frame_accept_i),
      .cmd_frame_error_i(cmd_frame_error_i),
      .cmd_frame_slot_i(cmd_frame_slot_i),
      .intake_outcome_live_i(live),
      .intake_outcome_final_done_i(final_done),
      .intake_outcome_committed_i(committed),
      .intake_outcome_readout_i(readout),
      .outcome_intake_form_o(form),
      .intake_outcome_split_fault_request_i(split_fault_request),
      .intake_outcome_split_fault_round_i(split_fault_round),
      .outcome_intake_split_fault_grant_o(split_fault_grant),
      .intake_outcome_alloc_fault_request_i(alloc_fault_request),
      .intake_outcome_alloc_fault_round_i(alloc_fault_round),
      .outcome_intake_alloc_fault_grant_o(alloc_fault_grant),
      .state_outcome_frame_x_i(frame_x),
      .state_outcome_frame_z_i(frame_z),
      .state_outcome_untrusted_i(untrusted),
      .outcome_merge_check_merge_o(check_merge),
      .outcome_merge_check_split_o(check_split),
      .outcome_merge_check_close_o(check_close),
      .outcome_merge_check_tiles_o(check_tiles),
      .merge_outcome_check_wait_i(check_split_wait),
      .merge_outcome_split_clear_i(split_clear),
      .merge_outcome_hold_i(slot_hold),
      .merge_outcome_form_i(merge_form),
      .merge_outcome_form_value_i(merge_value),
      .merge_outcome_form_untrusted_i(merge_untrusted),
      .res_tvalid_o(res_tvalid_o),
      .res_tready_i(res_tready_i),
      .res_tdata_o(res_tdata_o),
      .frame_health_fault_valid_o(frame_health_fault_valid_o),
      .health_frame_fault_ready_i(health_frame_fault_ready_i),
      .frame_health_fault_o(frame_health_fault_o)
  );

  // Merge outcomes and split byproducts, variant A only
  if (SURGERY_EN) begin : g_merge
    // Take every seam result; the merge unit registers it
    assign frame_sched_seam_ready_o = run;

    psc_frame_merge u_merge (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .frame_merge_check_valid_i(cmd_frame_valid_i),
        .frame_merge_check_slot_i(cmd_frame_slot_i),
        .frame_merge_check_cmd_i(cmd_frame_cmd_i),
        .frame_merge_check_merge_i(check_merge),
        .frame_merge_check_split_i(check_split),
        .frame_merge_check_close_i(check_close),
        .frame_merge_check_tiles_i(check_tiles),
        .merge_frame_check_wait_o(check_split_wait),
        .frame_merge_start_valid_i(start_valid),
        .frame_merge_split_valid_i(split_valid),
        .frame_merge_event_i(event_word),
        .merge_frame_split_quiet_o(split_quiet),
        .frame_merge_seam_valid_i(sched_frame_seam_valid_i && frame_sched_seam_ready_o),
        .frame_merge_seam_i(sched_frame_seam_i),
        .frame_merge_seg_request_i(segment_request),
        .frame_merge_seg_round_i(segment_round),
        .merge_frame_seg_apply_o(segment_apply),
        .frame_merge_seg_term_i(segment_term),
        .frame_merge_seg_high_i(segment_high),
        .frame_merge_seg_offset_i(segment_offset),
        .frame_merge_live_i(live),
        .frame_merge_live_round_i(live_round),
        .frame_merge_form_i(form),
        .frame_merge_end_valid_i(end_valid),
        .frame_merge_end_tile_i(window_end.tile),
        .frame_merge_end_first_i(window_end.first_round),
        .frame_merge_end_round_i(window_end.last_round),
        .frame_merge_end_term_i({frame_z[window_end.tile], frame_x[window_end.tile]}),
        .frame_merge_end_high_i(frame_high[window_end.tile]),
        .frame_merge_end_offset_i(offset[window_end.tile]),
        .frame_merge_untrusted_i(untrusted),
        .merge_frame_fold_valid_o(fold.valid),
        .merge_frame_fold_owner_o(fold.owner),
        .merge_frame_fold_partner_o(fold.partner),
        .merge_frame_fold_vertical_o(fold.vertical),
        .merge_frame_fold_value_o(fold.value),
        .merge_frame_fold_owner_closure_o(fold.owner_closure),
        .merge_frame_fold_partner_closure_o(fold.partner_closure),
        .merge_frame_lost_o(seam_lost),
        .merge_queue_split_clear_o(split_clear),
        .merge_queue_hold_o(slot_hold),
        .merge_queue_form_o(merge_form),
        .merge_queue_form_value_o(merge_value),
        .merge_queue_form_untrusted_o(merge_untrusted)
    );

    // The intake stage applies the final flag of a window end
    logic unused_end;
    assign unused_end = window_end.final_window;
  end else begin : g_no_merge
    // Take seam results without effect; variant B has no merges
    assign frame_sched_seam_ready_o = run;
    assign check_split_wait = 1'b0;
    assign split_quiet = 1'b0;
    assign segment_apply = '0;
    assign fold = '0;
    assign seam_lost = '0;
    assign split_clear = '1;
    assign slot_hold = '0;
    assign merge_form = '0;
    assign merge_value = '0;
    assign merge_untrusted = '0;

    logic unused_merge;
    assign unused_merge = ^{
      sched_frame_seam_valid_i,
      sched_frame_seam_i,
      check_merge,
      check_split,
      check_close,
      check_tiles,
      start_valid,
      split_valid,
      segment_request,
      segment_round,
      segment_term,
      segment_high,
      segment_offset,
      end_valid,
      window_end,
      event_word,
      live_round,
      frame_high,
      offset
    };
  end

endmodule
