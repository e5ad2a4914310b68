// Frame update proof harness

module psc_formal_frame
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic cmd_frame_slot_take_i,
    input logic [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input logic cmd_frame_valid_i,
    input cmd_word_t cmd_frame_cmd_i,
    input logic cmd_frame_accept_i,
    input error_e cmd_frame_error_i,
    input logic [RESULT_INDEX_W-1:0] cmd_frame_slot_i,
    input logic [NUM_TILES-1:0] dec_frame_commit_valid_i,
    input commit_rec_t [NUM_TILES-1:0] dec_frame_commit_i,
    input logic sched_frame_end_valid_i,
    input window_end_t sched_frame_end_i,
    input logic build_frame_event_valid_i,
    input raw_event_t build_frame_event_i,
    input logic sched_frame_seam_valid_i,
    input seam_result_t sched_frame_seam_i,
    input logic res_tready_i,
    input logic health_frame_fault_ready_i
);

  logic frame_cmd_slot_free;
  logic [RESULT_INDEX_W-1:0] frame_cmd_slot;
  logic [NUM_TILES-1:0] frame_dec_commit_ready;
  logic frame_sched_end_ready;
  logic frame_build_event_ready;
  logic frame_sched_seam_ready;
  logic res_tvalid;
  logic [RESULT_W-1:0] res_tdata;
  logic [NUM_TILES-1:0] frame_health_untrusted_set;
  logic [NUM_TILES-1:0] frame_health_alloc;
  logic frame_health_fault_valid;
  fault_record_t frame_health_fault;

  psc_frame_out #(
      .SURGERY_EN(1'b0)
  ) u_frame (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .init_done_i                 (init_done_i),
      .frame_cmd_slot_free_o       (frame_cmd_slot_free),
      .frame_cmd_slot_o            (frame_cmd_slot),
      .cmd_frame_slot_take_i       (cmd_frame_slot_take_i),
      .cmd_frame_slot_take_index_i (cmd_frame_slot_take_index_i),
      .cmd_frame_valid_i           (cmd_frame_valid_i),
      .cmd_frame_cmd_i             (cmd_frame_cmd_i),
      .cmd_frame_accept_i          (cmd_frame_accept_i),
      .cmd_frame_error_i           (cmd_frame_error_i),
      .cmd_frame_slot_i            (cmd_frame_slot_i),
      .dec_frame_commit_valid_i    (dec_frame_commit_valid_i),
      .frame_dec_commit_ready_o    (frame_dec_commit_ready),
      .dec_frame_commit_i          (dec_frame_commit_i),
      .sched_frame_end_valid_i     (sched_frame_end_valid_i),
      .frame_sched_end_ready_o     (frame_sched_end_ready),
      .sched_frame_end_i           (sched_frame_end_i),
      .build_frame_event_valid_i   (build_frame_event_valid_i),
      .frame_build_event_ready_o   (frame_build_event_ready),
      .build_frame_event_i         (build_frame_event_i),
      .sched_frame_seam_valid_i    (sched_frame_seam_valid_i),
      .frame_sched_seam_ready_o    (frame_sched_seam_ready),
      .sched_frame_seam_i          (sched_frame_seam_i),
      .res_tvalid_o                (res_tvalid),
      .res_tready_i                (res_tready_i),
      .res_tdata_o                 (res_tdata),
      .frame_health_untrusted_set_o(frame_health_untrusted_set),
      .frame_health_alloc_o        (frame_health_alloc),
      .frame_health_fault_valid_o  (frame_health_fault_valid),
      .health_frame_fault_ready_i  (health_frame_fault_ready_i),
      .frame_health_fault_o        (frame_health_fault)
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

endmodule
