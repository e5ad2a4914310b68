// Detector builder checker

module psc_det_build_checker
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input round_t [NUM_TILES-1:0] build_link_released_round_o,

    // Link's release point and claimed raw slots
    input round_t [NUM_TILES-1:0]                 link_build_released_round_i,
    input logic   [NUM_TILES-1:0][RING_SLOTS-1:0] link_claimed,

    // Promote handshake
    input logic   [NUM_TILES-1:0] build_cmd_promote_o,
    input round_t [NUM_TILES-1:0] build_cmd_promote_round_o,
    input logic   [NUM_TILES-1:0] cmd_build_promote_done_i,

    // Bank ports of the lanes, in front of the rebuilds
    input logic [NUM_TILES-1:0]                  build_store_req_valid_o,
    input logic [NUM_TILES-1:0]                  store_build_req_ready_i,
    input logic [NUM_TILES-1:0]                  build_store_req_write_o,
    input logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] build_store_req_addr_o,
    input logic [NUM_TILES-1:0][     WORD_W-1:0] build_store_req_wdata_o,

    // Bank ports
    input logic [NUM_TILES-1:0]                  bank_req_valid,
    input logic [NUM_TILES-1:0]                  bank_req_ready,
    input logic [NUM_TILES-1:0]                  bank_req_write,
    input logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] bank_req_addr,
    input logic [NUM_TILES-1:0][     WORD_W-1:0] bank_req_wdata,

    // Rebuilds and the reads that they have outstanding at the bank
    input logic [NUM_TILES-1:0]      sched_build_rebuild_valid_i,
    input logic [NUM_TILES-1:0]      build_sched_rebuilt_valid_o,
    input logic [NUM_TILES-1:0]      build_sched_rebuilt_failed_o,
    input logic [NUM_TILES-1:0][3:0] owner_count,

    // Bank requests of the rebuilds, the rounds that they rebuild and the lanes' newest rounds
    input logic   [NUM_TILES-1:0] rebuild_select,
    input round_t [NUM_TILES-1:0] rebuild_round,
    input round_t [NUM_TILES-1:0] lane_round,
    input logic   [NUM_TILES-1:0] lane_far,

    // Rebuild stops at a lost header pair whose layout is not known
    input logic [NUM_TILES-1:0] layout_stop,

    // Built rounds
    input logic         [NUM_TILES-1:0] build_sched_built_valid_o,
    input built_round_t [NUM_TILES-1:0] build_sched_built_o,

    // Shared ports
    input logic          build_frame_event_valid_o,
    input logic          frame_build_event_ready_i,
    input raw_event_t    build_frame_event_o,
    input logic          build_health_round_erased_o,
    input logic          build_health_fault_valid_o,
    input logic          health_build_fault_ready_i,
    input fault_record_t build_health_fault_o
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

  // Shared ports hold their word until it is taken
  a_event_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_frame_event_valid_o && !frame_build_event_ready_i |=> build_frame_event_valid_o &&
        $stable(
      build_frame_event_o
  ));

  // An event of an erased round, or an allocation event whose products are lost, has parity 0
  a_event_erased_parity :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_frame_event_valid_o && build_frame_event_o.erased |-> (build_frame_event_o.parity == '0));

  // Only a split event carries closure parities
  a_event_closure :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_frame_event_valid_o && ((build_frame_event_o.kind != RAW_SEAM_SPLIT) ||
        build_frame_event_o.erased) |-> (build_frame_event_o.closure == '0));

  a_fault_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_health_fault_valid_o && !health_build_fault_ready_i |=> build_health_fault_valid_o &&
        $stable(
      build_health_fault_o
  ));

  a_fault_kind :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_health_fault_valid_o |-> (build_health_fault_o.kind == FAULT_LOG_UNCORRECTABLE));

  a_erased_with_fault :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_health_round_erased_o |-> build_health_fault_valid_o);

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    logic [ROW_WORDS-1:1] written_nonzero_q;
    logic [ROW_WORD_W:0] written_count_q;
    logic header_written_q;
    logic [SLOT_W-1:0] header_slot_q;
    logic raw_tag_written_q;
    logic [SLOT_W-1:0] raw_tag_slot_q;
    logic raw_tag_write;
    logic built_seen_q;
    round_t built_round_q;
    logic store_take;
    logic det_write;
    logic [ROW_WORD_W-1:0] write_word;
    row_header_t header;

    assign store_take = build_store_req_valid_o[t] && store_build_req_ready_i[t];
    assign det_write = store_take && build_store_req_write_o[t]
        && (build_store_req_addr_o[t][BANK_ADDR_W-1] == RING_DET);
    assign write_word = build_store_req_addr_o[t][ROW_WORD_W-1:0];
    assign raw_tag_write = store_take && build_store_req_write_o[t]
        && (build_store_req_addr_o[t][BANK_ADDR_W-1] == RING_RAW)
        && (write_word == ROW_WORD_W'(ROW_WORD_HEADER));
    assign header = row_header_t'(build_store_req_wdata_o[t]);

    // Rebuilds of one tile come one at a time, and the response routing never overflows
    logic rebuild_open_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rebuild_open_q <= 1'b0;
      end else if (sched_build_rebuild_valid_i[t]) begin
        rebuild_open_q <= 1'b1;
      end else if (build_sched_rebuilt_valid_o[t]) begin
        rebuild_open_q <= 1'b0;
      end
    end

    a_rebuild_single :
    assume property (@(posedge clk_i) disable iff (checks_off)
      sched_build_rebuild_valid_i[t] |-> !rebuild_open_q);

    a_rebuilt_open :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_rebuilt_valid_o[t] |-> rebuild_open_q);

    a_owner_room :
    assert property (@(posedge clk_i) disable iff (checks_off) owner_count[t] < 4'd8);

    // A rebuild that meets a lost header pair of unknown layout writes nothing more and fails
    logic layout_stopped_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        layout_stopped_q <= 1'b0;
      end else if (sched_build_rebuild_valid_i[t] || build_sched_rebuilt_valid_o[t]) begin
        layout_stopped_q <= 1'b0;
      end else if (layout_stop[t]) begin
        layout_stopped_q <= 1'b1;
      end
    end

    a_rebuild_layout_no_write :
    assert property (@(posedge clk_i) disable iff (checks_off)
      (layout_stop[t] || layout_stopped_q) && rebuild_select[t] |-> !bank_req_write[t]);

    a_rebuild_layout_fails :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_rebuilt_valid_o[t] && layout_stopped_q |-> build_sched_rebuilt_failed_o[t]);

    // Record the round of the lane's last write into every slot of both rings
    logic [1:0][RING_SLOTS-1:0] lane_seen_q;
    round_t [1:0][RING_SLOTS-1:0] lane_slot_round_q;
    logic rebuild_write;
    logic rebuild_ring;
    logic [SLOT_W-1:0] rebuild_slot;
    round_t lane_lead;
    round_t release_lead;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_seen_q <= '0;
        lane_slot_round_q <= '0;
      end else if (store_take && build_store_req_write_o[t]) begin
        lane_seen_q[build_store_req_addr_o[t][BANK_ADDR_W-1]][
            build_store_req_addr_o[t][ROW_WORD_W+:SLOT_W]] <= 1'b1;
        lane_slot_round_q[build_store_req_addr_o[t][BANK_ADDR_W-1]][
            build_store_req_addr_o[t][ROW_WORD_W+:SLOT_W]] <= lane_round[t];
      end
    end

    assign rebuild_write = bank_req_valid[t] && bank_req_ready[t] && bank_req_write[t]
        && rebuild_select[t];
    assign rebuild_ring = bank_req_addr[t][BANK_ADDR_W-1];
    assign rebuild_slot = bank_req_addr[t][ROW_WORD_W+:SLOT_W];
    assign lane_lead = lane_slot_round_q[rebuild_ring][rebuild_slot] - rebuild_round[t];
    assign release_lead = link_build_released_round_i[t] - rebuild_round[t];

    // A rebuild writes only the slot of its round, and never over a newer round of the lane
    a_rebuild_own_slot :
    assert property (@(posedge clk_i) disable iff (checks_off)
      rebuild_write |-> (rebuild_slot == rebuild_round[t][SLOT_W-1:0]));

    a_rebuild_not_newer :
    assert property (@(posedge clk_i) disable iff (checks_off)
      rebuild_write && lane_seen_q[rebuild_ring][rebuild_slot] |->
          lane_lead[ROUND_W-1] || (lane_lead == '0));

    // A raw-ring write goes to the bank in the cycle that it is shown
    a_rebuild_raw_taken :
    assert property (@(posedge clk_i) disable iff (checks_off)
      bank_req_valid[t] && rebuild_select[t] && bank_req_write[t] && (rebuild_ring == RING_RAW)
          |-> bank_req_ready[t]);

    // Nor into a raw slot that the link may have claimed for the round 64 later
    a_rebuild_raw_unclaimed :
    assert property (@(posedge clk_i) disable iff (checks_off)
      rebuild_write && (rebuild_ring == RING_RAW) |->
          release_lead[ROUND_W-1] || !link_claimed[t][rebuild_slot]);

    a_bank_stable :
    assert property (@(posedge clk_i) disable iff (checks_off)
      bank_req_valid[t] && !bank_req_ready[t] |=> bank_req_valid[t] && $stable(
        bank_req_write[t]
    ) && $stable(
        bank_req_addr[t]
    ) && $stable(
        bank_req_wdata[t]
    ));

    // Bank requests hold until taken
    a_store_stable :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_store_req_valid_o[t] && !store_build_req_ready_i[t] |=> build_store_req_valid_o[t]
          && $stable(
        build_store_req_write_o[t]
    ) && $stable(
        build_store_req_addr_o[t]
    ) && $stable(
        build_store_req_wdata_o[t]
    ));

    // One promote in flight, answered two cycles later
    a_promote_single :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_cmd_promote_o[t] |=> !build_cmd_promote_o[t] ##1 !build_cmd_promote_o[t]);

    a_promote_answer :
    assume property (@(posedge clk_i) disable iff (checks_off)
      build_cmd_promote_o[t] |-> ##2 cmd_build_promote_done_i[t]);

    // The lane's newest round moves only with a promote, and is the round that is built
    a_lane_round_promote :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_cmd_promote_o[t] |-> (lane_round[t] == build_cmd_promote_round_o[t]));

    a_lane_round_stable :
    assert property (@(posedge clk_i) disable iff (checks_off) !build_cmd_promote_o[t] |-> $stable(
        lane_round[t]
    ));

    a_lane_round_built :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_built_valid_o[t] |-> (lane_round[t] == build_sched_built_o[t].round));

    // The rebuild's lap test finds the lane a ring or more ahead exactly as a subtraction would
    a_lane_far :
    assert property (@(posedge clk_i) disable iff (checks_off)
      lane_far[t] == ((lane_round[t] - rebuild_round[t]) >= round_t'(RING_SLOTS)));

    // Track the detector words of the row being written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_nonzero_q <= '0;
        written_count_q <= '0;
        header_written_q <= 1'b0;
        header_slot_q <= '0;
      end else begin
        if (det_write && (write_word == ROW_WORD_W'(ROW_WORD_HEADER))) begin
          written_nonzero_q <= '0;
          written_count_q <= '0;
          header_written_q <= 1'b1;
          header_slot_q <= build_store_req_addr_o[t][ROW_WORD_W+:SLOT_W];
        end else if (det_write) begin
          written_nonzero_q[write_word] <= (build_store_req_wdata_o[t] != '0);
          written_count_q <= written_count_q + (ROW_WORD_W + 1)'(1);
        end
        if (build_sched_built_valid_o[t]) begin
          header_written_q <= 1'b0;
        end
      end
    end

    // The header follows every other word of its row and sums them up
    a_header_summary :
    assert property (@(posedge clk_i) disable iff (checks_off)
      det_write && (write_word == ROW_WORD_W'(ROW_WORD_HEADER)) |->
          (header.summary == {written_nonzero_q, 1'b0}) &&
          (written_count_q == (ROW_WORD_W + 1)'(ROW_WORDS - 1)));

    a_header_tag_reserved :
    assert property (@(posedge clk_i) disable iff (checks_off)
      det_write && (write_word == ROW_WORD_W'(ROW_WORD_HEADER)) |->
          !header.tag.reserved && (SURGERY_EN || (header.tag.seam_phase == SEAM_NONE)));

    // Seam fields and the seam word belong to the rounds from S to E only
    a_seam_fields_in_merge :
    assert property (@(posedge clk_i) disable iff (checks_off)
      det_write && (write_word == ROW_WORD_W'(ROW_WORD_HEADER))
          && (header.tag.seam_phase == SEAM_NONE) |->
          !header.tag.seam_owner && (header.tag.seam_slot == '0)
          && (header.tag.merged_side == SIDE_WEST) && !header.summary[ROW_WORD_SEAM]);

    // An erased round has no detector, erasure or seam bit
    a_erased_row_zero :
    assert property (@(posedge clk_i) disable iff (checks_off)
      det_write && (write_word == ROW_WORD_W'(ROW_WORD_HEADER)) && header.tag.erased |->
          (header.summary == '0));

    // Track the raw tag of the row being written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_tag_written_q <= 1'b0;
        raw_tag_slot_q <= '0;
      end else begin
        if (raw_tag_write) begin
          raw_tag_written_q <= 1'b1;
          raw_tag_slot_q <= build_store_req_addr_o[t][ROW_WORD_W+:SLOT_W];
        end else if (build_sched_built_valid_o[t]) begin
          raw_tag_written_q <= 1'b0;
        end
      end
    end

    // A built round has its row and its raw tag written
    a_built_after_raw_tag :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_built_valid_o[t] |-> raw_tag_written_q &&
          (raw_tag_slot_q == build_sched_built_o[t].round[SLOT_W-1:0]));

    a_built_after_row :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_built_valid_o[t] |-> header_written_q &&
          (header_slot_q == build_sched_built_o[t].round[SLOT_W-1:0]));

    // Rounds of a patch are built in order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        built_seen_q  <= 1'b0;
        built_round_q <= '0;
      end else begin
        if (build_sched_built_valid_o[t]) begin
          built_seen_q  <= 1'b1;
          built_round_q <= build_sched_built_o[t].round;
        end
      end
    end

    // The release point follows the built rounds
    a_release_built :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_built_valid_o[t] |-> (build_link_released_round_o[t] ==
          build_sched_built_o[t].round));

    a_built_in_order :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_sched_built_valid_o[t] && !build_sched_built_o[t].patch_start |->
          built_seen_q && (build_sched_built_o[t].round == built_round_q + round_t'(1)));

    a_promote_after_release :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_cmd_promote_o[t] |-> (build_cmd_promote_round_o[t] - build_link_released_round_o[t]
          == round_t'(1)));
  end

endmodule

// Binding into every detector builder
bind psc_det_build psc_det_build_checker #(
    .SURGERY_EN(SURGERY_EN)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .build_link_released_round_o(build_link_released_round_o),
    .link_build_released_round_i(link_build_released_round_i),
    .link_claimed(link_build_held_i | link_build_erased_i),
    .build_cmd_promote_o(build_cmd_promote_o),
    .build_cmd_promote_round_o(build_cmd_promote_round_o),
    .cmd_build_promote_done_i(cmd_build_promote_done_i),
    .build_store_req_valid_o(lane_rebuild_req_valid),
    .store_build_req_ready_i(rebuild_lane_req_ready),
    .build_store_req_write_o(lane_rebuild_req_write),
    .build_store_req_addr_o(lane_rebuild_req_addr),
    .build_store_req_wdata_o(lane_rebuild_req_wdata),
    .bank_req_valid(build_store_req_valid_o),
    .bank_req_ready(store_build_req_ready_i),
    .bank_req_write(build_store_req_write_o),
    .bank_req_addr(build_store_req_addr_o),
    .bank_req_wdata(build_store_req_wdata_o),
    .sched_build_rebuild_valid_i(sched_build_rebuild_valid_i),
    .build_sched_rebuilt_valid_o(build_sched_rebuilt_valid_o),
    .build_sched_rebuilt_failed_o(build_sched_rebuilt_failed_o),
    .owner_count({
      g_lane[7].u_rebuild.owner_count_q,
      g_lane[6].u_rebuild.owner_count_q,
      g_lane[5].u_rebuild.owner_count_q,
      g_lane[4].u_rebuild.owner_count_q,
      g_lane[3].u_rebuild.owner_count_q,
      g_lane[2].u_rebuild.owner_count_q,
      g_lane[1].u_rebuild.owner_count_q,
      g_lane[0].u_rebuild.owner_count_q
    }),
    .rebuild_select({
      g_lane[7].u_rebuild.select_rebuild,
      g_lane[6].u_rebuild.select_rebuild,
      g_lane[5].u_rebuild.select_rebuild,
      g_lane[4].u_rebuild.select_rebuild,
      g_lane[3].u_rebuild.select_rebuild,
      g_lane[2].u_rebuild.select_rebuild,
      g_lane[1].u_rebuild.select_rebuild,
      g_lane[0].u_rebuild.select_rebuild
    }),
    .rebuild_round({
      g_lane[7].u_rebuild.round_q,
      g_lane[6].u_rebuild.round_q,
      g_lane[5].u_rebuild.round_q,
      g_lane[4].u_rebuild.round_q,
      g_lane[3].u_rebuild.round_q,
      g_lane[2].u_rebuild.round_q,
      g_lane[1].u_rebuild.round_q,
      g_lane[0].u_rebuild.round_q
    }),
    .lane_round(lane_rebuild_round),
    .lane_far({
      g_lane[7].u_rebuild.lane_far,
      g_lane[6].u_rebuild.lane_far,
      g_lane[5].u_rebuild.lane_far,
      g_lane[4].u_rebuild.lane_far,
      g_lane[3].u_rebuild.lane_far,
      g_lane[2].u_rebuild.lane_far,
      g_lane[1].u_rebuild.lane_far,
      g_lane[0].u_rebuild.lane_far
    }),
    .layout_stop({
      g_lane[7].u_rebuild.layout_stop,
      g_lane[6].u_rebuild.layout_stop,
      g_lane[5].u_rebuild.layout_stop,
      g_lane[4].u_rebuild.layout_stop,
      g_lane[3].u_rebuild.layout_stop,
      g_lane[2].u_rebuild.layout_stop,
      g_lane[1].u_rebuild.layout_stop,
      g_lane[0].u_rebuild.layout_stop
    }),
    .build_sched_built_valid_o(build_sched_built_valid_o),
    .build_sched_built_o(build_sched_built_o),
    .build_frame_event_valid_o(build_frame_event_valid_o),
    .frame_build_event_ready_i(frame_build_event_ready_i),
    .build_frame_event_o(build_frame_event_o),
    .build_health_round_erased_o(build_health_round_erased_o),
    .build_health_fault_valid_o(build_health_fault_valid_o),
    .health_build_fault_ready_i(health_build_fault_ready_i),
    .build_health_fault_o(build_health_fault_o)
);
