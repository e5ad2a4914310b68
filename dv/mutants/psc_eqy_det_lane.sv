// Builder lane equivalence harness

module psc_eqy_det_lane
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic   [RING_SLOTS-1:0] link_build_valid_i,
    input  logic   [RING_SLOTS-1:0] link_build_erased_i,
    input  round_t                  link_build_released_round_i,
    output round_t                  build_link_released_round_o,

    output logic   build_cmd_promote_o,
    output round_t build_cmd_promote_round_o,
    input  logic   cmd_build_promote_done_i,

    input layout_rec_t cmd_build_shadow_i,
    input layout_rec_t cmd_build_active_i,

    output logic                   build_store_req_valid_o,
    input  logic                   store_build_req_ready_i,
    output logic                   build_store_req_write_o,
    output logic [BANK_ADDR_W-1:0] build_store_req_addr_o,
    output logic [     WORD_W-1:0] build_store_req_wdata_o,
    input  logic                   store_build_rsp_valid_i,
    input  logic [     WORD_W-1:0] store_build_rsp_data_i,
    input  logic                   store_build_rsp_uncorrectable_i,

    output logic         build_sched_built_valid_o,
    output built_round_t build_sched_built_o,

    output logic       lane_share_event_valid_o,
    input  logic       share_lane_event_taken_i,
    output raw_event_t lane_share_event_o,

    output logic          lane_share_fault_valid_o,
    input  logic          share_lane_fault_taken_i,
    output fault_record_t lane_share_fault_o
);

  psc_det_lane #(
      .SURGERY_EN(1'b1),
      .TILE      (0)
  ) u_lane (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .init_done_i                    (init_done_i),
      .link_build_valid_i             (link_build_valid_i),
      .link_build_erased_i            (link_build_erased_i),
      .link_build_released_round_i    (link_build_released_round_i),
      .build_link_released_round_o    (build_link_released_round_o),
      .build_cmd_promote_o            (build_cmd_promote_o),
      .build_cmd_promote_round_o      (build_cmd_promote_round_o),
      .cmd_build_promote_done_i       (cmd_build_promote_done_i),
      .cmd_build_shadow_i             (cmd_build_shadow_i),
      .cmd_build_active_i             (cmd_build_active_i),
      .build_store_req_valid_o        (build_store_req_valid_o),
      .store_build_req_ready_i        (store_build_req_ready_i),
      .build_store_req_write_o        (build_store_req_write_o),
      .build_store_req_addr_o         (build_store_req_addr_o),
      .build_store_req_wdata_o        (build_store_req_wdata_o),
      .store_build_rsp_valid_i        (store_build_rsp_valid_i),
      .store_build_rsp_data_i         (store_build_rsp_data_i),
      .store_build_rsp_uncorrectable_i(store_build_rsp_uncorrectable_i),
      .build_sched_built_valid_o      (build_sched_built_valid_o),
      .build_sched_built_o            (build_sched_built_o),
      .lane_share_event_valid_o       (lane_share_event_valid_o),
      .share_lane_event_taken_i       (share_lane_event_taken_i),
      .lane_share_event_o             (lane_share_event_o),
      .lane_share_fault_valid_o       (lane_share_fault_valid_o),
      .share_lane_fault_taken_i       (share_lane_fault_taken_i),
      .lane_share_fault_o             (lane_share_fault_o)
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
