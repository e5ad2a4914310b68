// Detector builder

module psc_det_build
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Raw slot states of the link receiver, and the builder's release point
    input  logic   [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_valid_i,
    input  logic   [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_erased_i,
    input  logic   [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_held_i,
    input  round_t [NUM_TILES-1:0]                 link_build_released_round_i,
    output round_t [NUM_TILES-1:0]                 build_link_released_round_o,

    // Promote handshake of the layout table
    output logic   [NUM_TILES-1:0] build_cmd_promote_o,
    output round_t [NUM_TILES-1:0] build_cmd_promote_round_o,
    input  logic   [NUM_TILES-1:0] cmd_build_promote_done_i,
    input  logic   [NUM_TILES-1:0] cmd_build_promoted_i,

    // Shadow and active records
    input layout_rec_t [NUM_TILES-1:0] cmd_build_shadow_i,
    input layout_rec_t [NUM_TILES-1:0] cmd_build_active_i,

    // Window store builder port, one per tile bank
    output logic [NUM_TILES-1:0]                  build_store_req_valid_o,
    input  logic [NUM_TILES-1:0]                  store_build_req_ready_i,
    output logic [NUM_TILES-1:0]                  build_store_req_write_o,
    output logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] build_store_req_addr_o,
    output logic [NUM_TILES-1:0][     WORD_W-1:0] build_store_req_wdata_o,
    input  logic [NUM_TILES-1:0]                  store_build_rsp_valid_i,
    input  logic [NUM_TILES-1:0][     WORD_W-1:0] store_build_rsp_data_i,
    input  logic [NUM_TILES-1:0]                  store_build_rsp_corrected_i,
    input  logic [NUM_TILES-1:0]                  store_build_rsp_uncorrectable_i,

    // Built rounds to the scheduler, one pulse per built round
    output logic         [NUM_TILES-1:0] build_sched_built_valid_o,
    output built_round_t [NUM_TILES-1:0] build_sched_built_o,

    // Rebuilds of a window's rows after an uncorrectable detector word, one per tile at a time
    input  logic         [NUM_TILES-1:0] sched_build_rebuild_valid_i,
    input  rebuild_req_t [NUM_TILES-1:0] sched_build_rebuild_i,
    output logic         [NUM_TILES-1:0] build_sched_rebuilt_valid_o,
    output logic         [NUM_TILES-1:0] build_sched_rebuilt_failed_o,

    // Raw parity events to the frame unit
    output logic       build_frame_event_valid_o,
    input  logic       frame_build_event_ready_i,
    output raw_event_t build_frame_event_o,

    // Health
    output logic          build_health_round_erased_o,
    output logic          build_health_fault_valid_o,
    input  logic          health_build_fault_ready_i,
    output fault_record_t build_health_fault_o
);

  logic [NUM_TILES-1:0] lane_share_event_valid;
  logic [NUM_TILES-1:0] share_lane_event_taken;
  raw_event_t [NUM_TILES-1:0] lane_share_event;
  logic [NUM_TILES-1:0] lane_share_fault_valid;
  logic [NUM_TILES-1:0] share_lane_fault_taken;
  fault_record_t [NUM_TILES-1:0] lane_share_fault;
  logic [NUM_TILES-1:0] rebuild_share_event_valid;
  logic [NUM_TILES-1:0] share_rebuild_event_taken;
  raw_event_t [NUM_TILES-1:0] rebuild_share_event;
  logic [NUM_TILES-1:0] rebuild_share_fault_valid;
  logic [NUM_TILES-1:0] share_rebuild_fault_taken;
  fault_record_t [NUM_TILES-1:0] rebuild_share_fault;

  // Bank ports of the lanes, in front of the rebuilds
  logic [NUM_TILES-1:0] lane_rebuild_req_valid;
  logic [NUM_TILES-1:0] rebuild_lane_req_ready;
  logic [NUM_TILES-1:0] lane_rebuild_req_write;
  logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] lane_rebuild_req_addr;
  logic [NUM_TILES-1:0][WORD_W-1:0] lane_rebuild_req_wdata;
  logic [NUM_TILES-1:0] rebuild_lane_rsp_valid;
  round_t [NUM_TILES-1:0] lane_rebuild_round;

  // Tile lanes
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_lane
    psc_det_lane #(
        .SURGERY_EN(SURGERY_EN),
        .TILE      (t)
    ) u_lane (
        .clk_i                          (clk_i),
        .rst_ni                         (rst_ni),
        .init_done_i                    (init_done_i),
        .link_build_valid_i             (link_build_valid_i[t]),
        .link_build_erased_i            (link_build_erased_i[t]),
        .link_build_released_round_i    (link_build_released_round_i[t]),
        .build_link_released_round_o    (build_link_released_round_o[t]),
        .build_cmd_promote_o            (build_cmd_promote_o[t]),
        .build_cmd_promote_round_o      (build_cmd_promote_round_o[t]),
        .cmd_build_promote_done_i       (cmd_build_promote_done_i[t]),
        .cmd_build_shadow_i             (cmd_build_shadow_i[t]),
        .cmd_build_active_i             (cmd_build_active_i[t]),
        .build_store_req_valid_o        (lane_rebuild_req_valid[t]),
        .store_build_req_ready_i        (rebuild_lane_req_ready[t]),
        .build_store_req_write_o        (lane_rebuild_req_write[t]),
        .build_store_req_addr_o         (lane_rebuild_req_addr[t]),
        .build_store_req_wdata_o        (lane_rebuild_req_wdata[t]),
        .store_build_rsp_valid_i        (rebuild_lane_rsp_valid[t]),
        .store_build_rsp_data_i         (store_build_rsp_data_i[t]),
        .store_build_rsp_uncorrectable_i(store_build_rsp_uncorrectable_i[t]),
        .build_sched_built_valid_o      (build_sched_built_valid_o[t]),
        .build_sched_built_o            (build_sched_built_o[t]),
        .lane_rebuild_round_o           (lane_rebuild_round[t]),
        .lane_share_event_valid_o       (lane_share_event_valid[t]),
        .share_lane_event_taken_i       (share_lane_event_taken[t]),
        .lane_share_event_o             (lane_share_event[t]),
        .lane_share_fault_valid_o       (lane_share_fault_valid[t]),
        .share_lane_fault_taken_i       (share_lane_fault_taken[t]),
        .lane_share_fault_o             (lane_share_fault[t])
    );

    psc_det_rebuild #(
        .SURGERY_EN(SURGERY_EN),
        .TILE      (t)
    ) u_rebuild (
        .clk_i                          (clk_i),
        .rst_ni                         (rst_ni),
        .sched_build_rebuild_valid_i    (sched_build_rebuild_valid_i[t]),
        .sched_build_rebuild_i          (sched_build_rebuild_i[t]),
        .build_sched_rebuilt_valid_o    (build_sched_rebuilt_valid_o[t]),
        .build_sched_rebuilt_failed_o   (build_sched_rebuilt_failed_o[t]),
        .link_rebuild_released_round_i  (link_build_released_round_i[t]),
        .link_rebuild_claimed_i         (link_build_held_i[t] | link_build_erased_i[t]),
        .lane_rebuild_round_i           (lane_rebuild_round[t]),
        .lane_rebuild_req_valid_i       (lane_rebuild_req_valid[t]),
        .rebuild_lane_req_ready_o       (rebuild_lane_req_ready[t]),
        .lane_rebuild_req_write_i       (lane_rebuild_req_write[t]),
        .lane_rebuild_req_addr_i        (lane_rebuild_req_addr[t]),
        .lane_rebuild_req_wdata_i       (lane_rebuild_req_wdata[t]),
        .rebuild_lane_rsp_valid_o       (rebuild_lane_rsp_valid[t]),
        .build_store_req_valid_o        (build_store_req_valid_o[t]),
        .store_build_req_ready_i        (store_build_req_ready_i[t]),
        .build_store_req_write_o        (build_store_req_write_o[t]),
        .build_store_req_addr_o         (build_store_req_addr_o[t]),
        .build_store_req_wdata_o        (build_store_req_wdata_o[t]),
        .store_build_rsp_valid_i        (store_build_rsp_valid_i[t]),
        .store_build_rsp_data_i         (store_build_rsp_data_i[t]),
        .store_build_rsp_uncorrectable_i(store_build_rsp_uncorrectable_i[t]),
        .rebuild_share_event_valid_o    (rebuild_share_event_valid[t]),
        .share_rebuild_event_taken_i    (share_rebuild_event_taken[t]),
        .rebuild_share_event_o          (rebuild_share_event[t]),
        .rebuild_share_fault_valid_o    (rebuild_share_fault_valid[t]),
        .share_rebuild_fault_taken_i    (share_rebuild_fault_taken[t]),
        .rebuild_share_fault_o          (rebuild_share_fault[t])
    );
  end

  // Raw parity events of the lanes and the rebuilds
  psc_det_share #(
      .NUM_LANES(2 * NUM_TILES),
      .DATA_W   ($bits(raw_event_t))
  ) u_event_share (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lane_share_valid_i({rebuild_share_event_valid, lane_share_event_valid}),
      .lane_share_data_i ({rebuild_share_event, lane_share_event}),
      .share_lane_taken_o({share_rebuild_event_taken, share_lane_event_taken}),
      .share_out_valid_o (build_frame_event_valid_o),
      .share_out_ready_i (frame_build_event_ready_i),
      .share_out_data_o  (build_frame_event_o)
  );

  // Fault records of the lanes and the rebuilds
  psc_det_share #(
      .NUM_LANES(2 * NUM_TILES),
      .DATA_W   ($bits(fault_record_t))
  ) u_fault_share (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lane_share_valid_i({rebuild_share_fault_valid, lane_share_fault_valid}),
      .lane_share_data_i ({rebuild_share_fault, lane_share_fault}),
      .share_lane_taken_o({share_rebuild_fault_taken, share_lane_fault_taken}),
      .share_out_valid_o (build_health_fault_valid_o),
      .share_out_ready_i (health_build_fault_ready_i),
      .share_out_data_o  (build_health_fault_o)
  );

  // Count each logged uncorrectable round once, when its record is taken
  assign build_health_round_erased_o = build_health_fault_valid_o && health_build_fault_ready_i;

  // The lanes answer every promote by its done pulse, and no lane reads a corrected flag
  logic unused_port;
  assign unused_port = ^{cmd_build_promoted_i, store_build_rsp_corrected_i};

endmodule
