// Pescara-QEC top level

module psc_top
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned GRID_ROWS = 2,
    parameter int unsigned GRID_COLS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Syndrome stream
    input  logic                  syn_tvalid_i,
    output logic                  syn_tready_o,
    input  logic [SYN_DATA_W-1:0] syn_tdata_i,
    input  logic                  syn_tlast_i,

    // Replay request stream
    output logic                replay_tvalid_o,
    input  logic                replay_tready_i,
    output logic [REPLAY_W-1:0] replay_tdata_o,

    // Command stream
    input  logic             cmd_tvalid_i,
    output logic             cmd_tready_o,
    input  logic [CMD_W-1:0] cmd_tdata_i,

    // Result stream
    output logic                res_tvalid_o,
    input  logic                res_tready_i,
    output logic [RESULT_W-1:0] res_tdata_o,

    // Register port
    input  logic                  csr_awvalid_i,
    output logic                  csr_awready_o,
    input  logic [CSR_ADDR_W-1:0] csr_awaddr_i,
    input  logic                  csr_wvalid_i,
    output logic                  csr_wready_o,
    input  logic [CSR_DATA_W-1:0] csr_wdata_i,
    input  logic [           3:0] csr_wstrb_i,
    output logic                  csr_bvalid_o,
    input  logic                  csr_bready_i,
    output logic [           1:0] csr_bresp_o,
    input  logic                  csr_arvalid_i,
    output logic                  csr_arready_o,
    input  logic [CSR_ADDR_W-1:0] csr_araddr_i,
    output logic                  csr_rvalid_o,
    input  logic                  csr_rready_i,
    output logic [CSR_DATA_W-1:0] csr_rdata_o,
    output logic [           1:0] csr_rresp_o,

    output logic hold_logical_clock_o
);

  localparam int unsigned NumEngines = NUM_TILES + NUM_SEAM_ENGINES;

  // Reset release
  logic rst_n;

  psc_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register settings
  logic csr_link_start;
  logic [15:0] csr_link_round_period;
  logic [7:0] csr_cmd_lead;
  logic [3:0] csr_link_miss_rounds;
  logic [3:0] csr_link_retry_rounds;
  logic [7:0] csr_link_replay_deadline;
  logic [3:0] csr_link_ahead_rounds;
  logic [7:0] csr_sched_soft_deadline;
  logic [7:0] csr_sched_hard_deadline;
  logic csr_store_scrub_en;
  logic [15:0] csr_store_scrub_interval;

  // Initialization
  logic store_init_done;
  logic [NUM_TILES-1:0] dec_job_ready;
  logic init_done_q;

  // Timer
  round_t link_round;
  logic link_round_tick;
  logic link_running;

  // Layout
  logic [NUM_TILES-1:0] layout_live;
  round_t [NUM_TILES-1:0] layout_alloc_round;
  logic [NUM_TILES-1:0] layout_measure_valid;
  round_t [NUM_TILES-1:0] layout_measure_round;
  link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_later;
  logic [NUM_TILES-1:0] promote;
  round_t [NUM_TILES-1:0] promote_round;
  logic [NUM_TILES-1:0] promote_done;
  logic [NUM_TILES-1:0] promoted;
  layout_rec_t [NUM_TILES-1:0] shadow_rec;
  layout_rec_t [NUM_TILES-1:0] active_rec;
  link_patch_t [NUM_TILES-1:0] sched_active_patch;
  link_patch_t [NUM_TILES-1:0] sched_open_patch;

  // Result slots and checked commands
  logic slot_free;
  logic [RESULT_INDEX_W-1:0] slot_offer;
  logic slot_take;
  logic [RESULT_INDEX_W-1:0] slot_take_index;
  logic checked_valid;
  cmd_word_t checked_cmd;
  logic checked_accept;
  error_e checked_error;
  logic [RESULT_INDEX_W-1:0] checked_slot;
  logic cmd_accept_event;
  logic cmd_reject_event;

  // Raw ring
  logic [NUM_TILES-1:0] link_write_valid;
  logic [NUM_TILES-1:0] link_write_ready;
  logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] link_write_addr;
  logic [NUM_TILES-1:0][WORD_W-1:0] link_write_data;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_valid;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_erased;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] slot_held;
  round_t [NUM_TILES-1:0] link_released;
  round_t [NUM_TILES-1:0] build_released;
  round_t [NUM_TILES-1:0] sched_released;
  logic [NUM_TILES-1:0] link_abort;
  round_t [NUM_TILES-1:0] link_abort_round;
  logic [NUM_COUNTERS-1:0] link_events;

  // Builder accesses
  logic [NUM_TILES-1:0] build_req_valid;
  logic [NUM_TILES-1:0] build_req_ready;
  logic [NUM_TILES-1:0] build_req_write;
  logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] build_req_addr;
  logic [NUM_TILES-1:0][WORD_W-1:0] build_req_wdata;
  logic [NUM_TILES-1:0] build_rsp_valid;
  logic [NUM_TILES-1:0][WORD_W-1:0] build_rsp_data;
  logic [NUM_TILES-1:0] build_rsp_corrected;
  logic [NUM_TILES-1:0] build_rsp_uncorrectable;

  // Builder results
  logic [NUM_TILES-1:0] built_valid;
  built_round_t [NUM_TILES-1:0] built;
  logic [NUM_TILES-1:0] rebuild_valid;
  rebuild_req_t [NUM_TILES-1:0] rebuild;
  logic [NUM_TILES-1:0] rebuilt_valid;
  logic [NUM_TILES-1:0] rebuilt_failed;
  logic raw_event_valid;
  logic raw_event_ready;
  raw_event_t raw_event;
  logic build_round_erased;

  // Decoder accesses
  logic [NUM_TILES-1:0] dec_req_valid;
  logic [NUM_TILES-1:0] dec_req_ready;
  row_req_t [NUM_TILES-1:0] dec_req;
  logic [NUM_TILES-1:0] dec_rsp_valid;
  row_rsp_t [NUM_TILES-1:0] dec_rsp;
  logic [NUM_TILES-1:0] peer_req_valid;
  logic [NUM_TILES-1:0] peer_req_ready;
  peer_req_t [NUM_TILES-1:0] peer_req;
  logic [NUM_TILES-1:0] peer_rsp_valid;
  row_rsp_t [NUM_TILES-1:0] peer_rsp;

  // Store ECC events
  logic [NUM_TILES-1:0] ecc_corrected;
  logic [NUM_TILES-1:0] ecc_uncorrectable;
  logic seam_store_ecc_corrected;
  logic seam_store_ecc_uncorrectable;

  // Decoder ECC events
  logic [NUM_TILES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] dec_ecc_corrected;
  logic [NUM_TILES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] dec_ecc_uncorrectable;
  logic [NUM_SEAM_ENGINES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] seam_ecc_corrected;
  logic [NUM_SEAM_ENGINES-1:0][psc_uf_pkg::DEC_ECC_SOURCES-1:0] seam_ecc_uncorrectable;

  // Jobs and results of the tile decoders
  logic [NUM_TILES-1:0] job_valid;
  dec_job_t [NUM_TILES-1:0] job;
  logic [NUM_TILES-1:0] dec_abort;
  logic [NUM_TILES-1:0] done_valid;
  logic [NUM_TILES-1:0] done_ready;
  dec_done_t [NUM_TILES-1:0] done;
  logic [NUM_TILES-1:0] commit_valid;
  logic [NUM_TILES-1:0] commit_ready;
  commit_rec_t [NUM_TILES-1:0] commit;

  // Scheduler results
  logic window_end_valid;
  logic window_end_ready;
  window_end_t window_end;
  logic [NUM_LATE_SOURCES-1:0] late;
  logic window_done_event;
  logic window_late_event;
  logic window_abort_event;
  logic window_restart_event;

  // Health inputs
  logic [NUM_COUNTERS-1:0] health_events;
  logic [NUM_FAULT_SOURCES-1:0] fault_valid;
  logic [NUM_FAULT_SOURCES-1:0] fault_ready;
  fault_record_t [NUM_FAULT_SOURCES-1:0] fault;
  logic [NUM_TILES-1:0] untrusted_set;
  logic [NUM_TILES-1:0] frame_alloc;
  logic [NUM_TILES-1:0] frame_untrusted;
  logic [NumEngines-1:0] engine_done_valid;
  dec_done_t [NumEngines-1:0] engine_done;

  // Finish initialization once the banks and every node table are swept
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (store_init_done && (&dec_job_ready)) begin
      init_done_q <= 1'b1;
    end
  end

  // Link receiver
  psc_link_rx u_link_rx (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_n),
      .init_done_i                 (init_done_q),
      .syn_tvalid_i                (syn_tvalid_i),
      .syn_tready_o                (syn_tready_o),
      .syn_tdata_i                 (syn_tdata_i),
      .syn_tlast_i                 (syn_tlast_i),
      .replay_tvalid_o             (replay_tvalid_o),
      .replay_tready_i             (replay_tready_i),
      .replay_tdata_o              (replay_tdata_o),
      .csr_link_start_i            (csr_link_start),
      .csr_link_round_period_i     (csr_link_round_period),
      .csr_link_miss_rounds_i      (csr_link_miss_rounds),
      .csr_link_retry_rounds_i     (csr_link_retry_rounds),
      .csr_link_replay_deadline_i  (csr_link_replay_deadline),
      .csr_link_ahead_rounds_i     (csr_link_ahead_rounds),
      .link_round_o                (link_round),
      .link_round_tick_o           (link_round_tick),
      .link_running_o              (link_running),
      .layout_link_live_i          (layout_live),
      .layout_link_alloc_round_i   (layout_alloc_round),
      .layout_link_measure_valid_i (layout_measure_valid),
      .layout_link_measure_round_i (layout_measure_round),
      .layout_link_later_i         (layout_later),
      .build_link_released_round_i (build_released),
      .sched_link_released_round_i (sched_released),
      .link_sched_abort_o          (link_abort),
      .link_sched_abort_round_o    (link_abort_round),
      .link_store_write_valid_o    (link_write_valid),
      .store_link_write_ready_i    (link_write_ready),
      .link_store_write_addr_o     (link_write_addr),
      .link_store_write_data_o     (link_write_data),
      .link_build_valid_o          (slot_valid),
      .link_build_erased_o         (slot_erased),
      .link_build_held_o           (slot_held),
      .link_build_released_round_o (link_released),
      .link_health_pkt_good_o      (link_events[CNT_PKT_GOOD]),
      .link_health_pkt_crc_o       (link_events[CNT_PKT_CRC]),
      .link_health_pkt_stray_o     (link_events[CNT_PKT_STRAY]),
      .link_health_pkt_duplicate_o (link_events[CNT_PKT_DUPLICATE]),
      .link_health_pkt_late_o      (link_events[CNT_PKT_LATE]),
      .link_health_replay_request_o(link_events[CNT_REPLAY_REQUEST]),
      .link_health_replay_drop_o   (link_events[CNT_REPLAY_DROP]),
      .link_health_round_erased_o  (link_events[CNT_ROUND_ERASED])
  );

  assign link_events[NUM_COUNTERS-1:CNT_ECC_CORRECTED] = '0;

  // Keep the command lead at least two rounds beyond the receive window
  logic [7:0] cmd_lead_floor;
  logic [7:0] cmd_lead;

  assign cmd_lead_floor = 8'(csr_link_ahead_rounds) + 8'd2;
  assign cmd_lead = (csr_cmd_lead < cmd_lead_floor) ? cmd_lead_floor : csr_cmd_lead;

  // Command and layout controller
  psc_cmd_ctrl #(
      .SURGERY_EN   (SURGERY_EN),
      .GRID_ROWS    (GRID_ROWS),
      .GRID_COLS    (GRID_COLS),
      .RESULT_SLOT_W(RESULT_INDEX_W)
  ) u_cmd_ctrl (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .init_done_i                (init_done_q),
      .cmd_tvalid_i               (cmd_tvalid_i),
      .cmd_tready_o               (cmd_tready_o),
      .cmd_tdata_i                (cmd_tdata_i),
      .link_cmd_round_i           (link_round),
      .csr_cmd_lead_i             (cmd_lead),
      .frame_cmd_slot_free_i      (slot_free),
      .frame_cmd_slot_i           (slot_offer),
      .cmd_frame_slot_take_o      (slot_take),
      .cmd_frame_slot_take_index_o(slot_take_index),
      .cmd_frame_valid_o          (checked_valid),
      .cmd_frame_cmd_o            (checked_cmd),
      .cmd_frame_accept_o         (checked_accept),
      .cmd_frame_error_o          (checked_error),
      .cmd_frame_slot_o           (checked_slot),
      .cmd_csr_accept_o           (cmd_accept_event),
      .cmd_csr_reject_o           (cmd_reject_event),
      .build_cmd_promote_i        (promote),
      .build_cmd_promote_round_i  (promote_round),
      .cmd_build_promote_done_o   (promote_done),
      .cmd_build_promoted_o       (promoted),
      .cmd_build_shadow_o         (shadow_rec),
      .cmd_build_active_o         (active_rec),
      .layout_link_live_o         (layout_live),
      .layout_link_alloc_round_o  (layout_alloc_round),
      .layout_link_measure_valid_o(layout_measure_valid),
      .layout_link_measure_round_o(layout_measure_round),
      .layout_link_later_o        (layout_later)
  );

  // Give the scheduler the ALLOC and readout rounds of the active patch and of every queued one,
  // so that a readout round of the active patch hides no queued MEASURE
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      sched_active_patch[t] = '{
          valid: active_rec[t].live,
          alloc_round: active_rec[t].first_round,
          measure_valid: active_rec[t].readout_valid,
          measure_round: active_rec[t].readout_round
      };
      sched_open_patch[t] = '{
          valid: layout_live[t],
          alloc_round: layout_alloc_round[t],
          measure_valid: layout_measure_valid[t],
          measure_round: layout_measure_round[t]
      };
    end
  end

  // Detector builder
  psc_det_build #(
      .SURGERY_EN(SURGERY_EN)
  ) u_det_build (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_n),
      .init_done_i                    (init_done_q),
      .link_build_valid_i             (slot_valid),
      .link_build_erased_i            (slot_erased),
      .link_build_held_i              (slot_held),
      .link_build_released_round_i    (link_released),
      .build_link_released_round_o    (build_released),
      .build_cmd_promote_o            (promote),
      .build_cmd_promote_round_o      (promote_round),
      .cmd_build_promote_done_i       (promote_done),
      .cmd_build_promoted_i           (promoted),
      .cmd_build_shadow_i             (shadow_rec),
      .cmd_build_active_i             (active_rec),
      .build_store_req_valid_o        (build_req_valid),
      .store_build_req_ready_i        (build_req_ready),
      .build_store_req_write_o        (build_req_write),
      .build_store_req_addr_o         (build_req_addr),
      .build_store_req_wdata_o        (build_req_wdata),
      .store_build_rsp_valid_i        (build_rsp_valid),
      .store_build_rsp_data_i         (build_rsp_data),
      .store_build_rsp_corrected_i    (build_rsp_corrected),
      .store_build_rsp_uncorrectable_i(build_rsp_uncorrectable),
      .build_sched_built_valid_o      (built_valid),
      .build_sched_built_o            (built),
      .sched_build_rebuild_valid_i    (rebuild_valid),
      .sched_build_rebuild_i          (rebuild),
      .build_sched_rebuilt_valid_o    (rebuilt_valid),
      .build_sched_rebuilt_failed_o   (rebuilt_failed),
      .build_frame_event_valid_o      (raw_event_valid),
      .frame_build_event_ready_i      (raw_event_ready),
      .build_frame_event_o            (raw_event),
      .build_health_round_erased_o    (build_round_erased),
      .build_health_fault_valid_o     (fault_valid[FAULT_SOURCE_BUILD]),
      .health_build_fault_ready_i     (fault_ready[FAULT_SOURCE_BUILD]),
      .build_health_fault_o           (fault[FAULT_SOURCE_BUILD])
  );

  // Seam crossings from the tile decoders, declared ahead of the store that takes them
  logic      [       NUM_TILES-1:0] seam_xor_valid;
  logic      [       NUM_TILES-1:0] seam_xor_ready;
  seam_xor_t [       NUM_TILES-1:0] seam_xor;

  // Seam decoder reads of tile rows and seam store words
  logic      [NUM_SEAM_ENGINES-1:0] seam_req_valid;
  logic      [NUM_SEAM_ENGINES-1:0] seam_req_ready;
  seam_req_t [NUM_SEAM_ENGINES-1:0] seam_req;
  logic      [NUM_SEAM_ENGINES-1:0] seam_rsp_valid;
  row_rsp_t  [NUM_SEAM_ENGINES-1:0] seam_rsp;

  // Window store
  psc_win_store #(
      .SURGERY_EN(SURGERY_EN)
  ) u_win_store (
      .clk_i                              (clk_i),
      .rst_ni                             (rst_n),
      .init_done_o                        (store_init_done),
      .csr_store_scrub_en_i               (csr_store_scrub_en),
      .csr_store_scrub_interval_i         (csr_store_scrub_interval),
      .link_store_write_valid_i           (link_write_valid),
      .store_link_write_ready_o           (link_write_ready),
      .link_store_write_addr_i            (link_write_addr),
      .link_store_write_data_i            (link_write_data),
      .build_store_req_valid_i            (build_req_valid),
      .store_build_req_ready_o            (build_req_ready),
      .build_store_req_write_i            (build_req_write),
      .build_store_req_addr_i             (build_req_addr),
      .build_store_req_wdata_i            (build_req_wdata),
      .store_build_rsp_valid_o            (build_rsp_valid),
      .store_build_rsp_data_o             (build_rsp_data),
      .store_build_rsp_corrected_o        (build_rsp_corrected),
      .store_build_rsp_uncorrectable_o    (build_rsp_uncorrectable),
      .dec_store_req_valid_i              (dec_req_valid),
      .store_dec_req_ready_o              (dec_req_ready),
      .dec_store_req_i                    (dec_req),
      .store_dec_rsp_valid_o              (dec_rsp_valid),
      .store_dec_rsp_o                    (dec_rsp),
      .dec_peer_req_valid_i               (peer_req_valid),
      .store_peer_req_ready_o             (peer_req_ready),
      .dec_peer_req_i                     (peer_req),
      .store_peer_rsp_valid_o             (peer_rsp_valid),
      .store_peer_rsp_o                   (peer_rsp),
      .build_store_built_valid_i          (built_valid),
      .build_store_built_i                (built),
      .dec_store_xor_valid_i              (seam_xor_valid),
      .store_dec_xor_ready_o              (seam_xor_ready),
      .dec_store_xor_i                    (seam_xor),
      .seam_store_req_valid_i             (seam_req_valid),
      .store_seam_req_ready_o             (seam_req_ready),
      .seam_store_req_i                   (seam_req),
      .store_seam_rsp_valid_o             (seam_rsp_valid),
      .store_seam_rsp_o                   (seam_rsp),
      .store_unit_ecc_corrected_o         (ecc_corrected),
      .store_unit_ecc_uncorrectable_o     (ecc_uncorrectable),
      .store_unit_seam_ecc_corrected_o    (seam_store_ecc_corrected),
      .store_unit_seam_ecc_uncorrectable_o(seam_store_ecc_uncorrectable)
  );

  // Seam results to the frame unit
  logic                                   seam_result_valid;
  logic                                   seam_result_ready;
  seam_result_t                           seam_result;

  // Seam decoder ports
  logic            [NUM_SEAM_ENGINES-1:0] seam_job_valid;
  logic            [NUM_SEAM_ENGINES-1:0] seam_job_ready;
  seam_job_t       [NUM_SEAM_ENGINES-1:0] seam_job;
  logic            [NUM_SEAM_ENGINES-1:0] seam_abort;
  logic            [NUM_SEAM_ENGINES-1:0] seam_done_valid;
  logic            [NUM_SEAM_ENGINES-1:0] seam_done_ready;
  dec_done_t       [NUM_SEAM_ENGINES-1:0] seam_done;
  logic            [NUM_SEAM_ENGINES-1:0] seam_commit_valid;
  logic            [NUM_SEAM_ENGINES-1:0] seam_commit_ready;
  commit_rec_t     [NUM_SEAM_ENGINES-1:0] seam_commit;
  seam_row_error_t [NUM_SEAM_ENGINES-1:0] seam_row_error;
  seam_carry_t     [NUM_SEAM_ENGINES-1:0] seam_carry;

  // Seam decoders; the correction trace is for checking only and is always taken
  if (SURGERY_EN) begin : g_seam
    for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
      logic        trace_valid;
      correction_t trace;

      psc_seam_decoder u_seam_decoder (
          .clk_i                          (clk_i),
          .rst_ni                         (rst_n),
          .sched_seam_job_valid_i         (seam_job_valid[e]),
          .seam_sched_job_ready_o         (seam_job_ready[e]),
          .sched_seam_job_i               (seam_job[e]),
          .sched_seam_abort_i             (seam_abort[e]),
          .seam_store_req_valid_o         (seam_req_valid[e]),
          .store_seam_req_ready_i         (seam_req_ready[e]),
          .seam_store_req_o               (seam_req[e]),
          .store_seam_rsp_valid_i         (seam_rsp_valid[e]),
          .store_seam_rsp_i               (seam_rsp[e]),
          .seam_sched_done_valid_o        (seam_done_valid[e]),
          .sched_seam_done_ready_i        (seam_done_ready[e]),
          .seam_sched_done_o              (seam_done[e]),
          .seam_sched_commit_valid_o      (seam_commit_valid[e]),
          .sched_seam_commit_ready_i      (seam_commit_ready[e]),
          .seam_sched_commit_o            (seam_commit[e]),
          .seam_sched_row_error_o         (seam_row_error[e]),
          .seam_trace_valid_o             (trace_valid),
          .trace_seam_ready_i             (1'b1),
          .seam_trace_o                   (trace),
          .seam_sched_carry_o             (seam_carry[e]),
          .seam_health_ecc_corrected_o    (seam_ecc_corrected[e]),
          .seam_health_ecc_uncorrectable_o(seam_ecc_uncorrectable[e])
      );

      logic unused_seam_decoder;
      assign unused_seam_decoder = ^{trace_valid, trace};
    end
  end else begin : g_no_seam
    // Variant B has no seam decoder
    assign seam_job_ready = '0;
    assign seam_done_valid = '0;
    assign seam_done = '0;
    assign seam_commit_valid = '0;
    assign seam_commit = '0;
    assign seam_row_error = '0;
    assign seam_carry = '0;
    assign seam_req_valid = '0;
    assign seam_req = '0;
    assign seam_ecc_corrected = '0;
    assign seam_ecc_uncorrectable = '0;

    logic unused_seam_decoders;
    assign unused_seam_decoders = ^{seam_job_valid, seam_job, seam_abort, seam_done_ready,
                                    seam_commit_ready, seam_req_ready, seam_rsp_valid, seam_rsp};
  end

  // Window scheduler
  psc_win_sched #(
      .SURGERY_EN(SURGERY_EN)
  ) u_win_sched (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_n),
      .link_sched_round_i             (link_round),
      .csr_sched_soft_deadline_i      (csr_sched_soft_deadline),
      .csr_sched_hard_deadline_i      (csr_sched_hard_deadline),
      .csr_sched_replay_deadline_i    (csr_link_replay_deadline),
      .csr_sched_ahead_rounds_i       (csr_link_ahead_rounds),
      .cmd_sched_valid_i              (checked_valid),
      .cmd_sched_cmd_i                (checked_cmd),
      .cmd_sched_accept_i             (checked_accept),
      .build_sched_built_valid_i      (built_valid),
      .build_sched_built_i            (built),
      .build_sched_released_round_i   (build_released),
      .layout_sched_active_i          (sched_active_patch),
      .layout_sched_open_i            (sched_open_patch),
      .layout_sched_later_i           (layout_later),
      .sched_dec_job_valid_o          (job_valid),
      .sched_dec_job_ready_i          (dec_job_ready),
      .sched_dec_job_o                (job),
      .sched_dec_abort_o              (dec_abort),
      .dec_sched_done_valid_i         (done_valid),
      .sched_dec_done_ready_o         (done_ready),
      .dec_sched_done_i               (done),
      .sched_seam_job_valid_o         (seam_job_valid),
      .seam_sched_job_ready_i         (seam_job_ready),
      .sched_seam_job_o               (seam_job),
      .sched_seam_abort_o             (seam_abort),
      .seam_sched_done_valid_i        (seam_done_valid),
      .sched_seam_done_ready_o        (seam_done_ready),
      .seam_sched_done_i              (seam_done),
      .seam_sched_commit_valid_i      (seam_commit_valid),
      .sched_seam_commit_ready_o      (seam_commit_ready),
      .seam_sched_commit_i            (seam_commit),
      .seam_sched_row_error_i         (seam_row_error),
      .seam_sched_carry_i             (seam_carry),
      .sched_build_rebuild_valid_o    (rebuild_valid),
      .sched_build_rebuild_o          (rebuild),
      .build_sched_rebuilt_valid_i    (rebuilt_valid),
      .build_sched_rebuilt_failed_i   (rebuilt_failed),
      .sched_link_released_round_o    (sched_released),
      .link_sched_abort_i             (link_abort),
      .link_sched_abort_round_i       (link_abort_round),
      .sched_frame_end_valid_o        (window_end_valid),
      .frame_sched_end_ready_i        (window_end_ready),
      .sched_frame_end_o              (window_end),
      .sched_frame_seam_valid_o       (seam_result_valid),
      .frame_sched_seam_ready_i       (seam_result_ready),
      .sched_frame_seam_o             (seam_result),
      .sched_health_late_o            (late),
      .sched_health_window_done_o     (window_done_event),
      .sched_health_window_late_o     (window_late_event),
      .sched_health_window_abort_o    (window_abort_event),
      .sched_health_window_restart_o  (window_restart_event),
      .sched_health_fault_valid_o     (fault_valid[FAULT_SOURCE_SCHED]),
      .health_sched_fault_ready_i     (fault_ready[FAULT_SOURCE_SCHED]),
      .sched_health_fault_o           (fault[FAULT_SOURCE_SCHED]),
      .sched_health_seam_fault_valid_o(fault_valid[FAULT_SOURCE_SEAM]),
      .health_sched_seam_fault_ready_i(fault_ready[FAULT_SOURCE_SEAM]),
      .sched_health_seam_fault_o      (fault[FAULT_SOURCE_SEAM])
  );

  // Tile decoders, one per tile; the correction trace is for checking only and is always taken
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    logic        trace_valid;
    correction_t trace;
    carry_row_t  carry;

    psc_tile_decoder u_decoder (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_n),
        .sched_dec_job_valid_i  (job_valid[t]),
        .sched_dec_job_ready_o  (dec_job_ready[t]),
        .sched_dec_job_i        (job[t]),
        .sched_dec_abort_i      (dec_abort[t]),
        .dec_store_req_valid_o  (dec_req_valid[t]),
        .store_dec_req_ready_i  (dec_req_ready[t]),
        .dec_store_req_o        (dec_req[t]),
        .store_dec_rsp_valid_i  (dec_rsp_valid[t]),
        .store_dec_rsp_i        (dec_rsp[t]),
        .dec_peer_req_valid_o   (peer_req_valid[t]),
        .peer_dec_req_ready_i   (peer_req_ready[t]),
        .dec_peer_req_o         (peer_req[t]),
        .peer_dec_rsp_valid_i   (peer_rsp_valid[t]),
        .peer_dec_rsp_i         (peer_rsp[t]),
        .dec_sched_done_valid_o (done_valid[t]),
        .sched_dec_done_ready_i (done_ready[t]),
        .dec_sched_done_o       (done[t]),
        .dec_commit_valid_o     (commit_valid[t]),
        .commit_dec_ready_i     (commit_ready[t]),
        .dec_commit_o           (commit[t]),
        .dec_trace_valid_o      (trace_valid),
        .trace_dec_ready_i      (1'b1),
        .dec_trace_o            (trace),
        .dec_carry_o            (carry),
        .dec_seam_xor_valid_o   (seam_xor_valid[t]),
        .seam_dec_xor_ready_i   (seam_xor_ready[t]),
        .dec_seam_xor_o         (seam_xor[t]),
        .dec_ecc_corrected_o    (dec_ecc_corrected[t]),
        .dec_ecc_uncorrectable_o(dec_ecc_uncorrectable[t])
    );

    logic unused_decoder;
    assign unused_decoder = ^{trace_valid, trace, carry};
  end

  // Frame and outcome unit
  psc_frame_out #(
      .SURGERY_EN(SURGERY_EN)
  ) u_frame_out (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_n),
      .init_done_i                 (init_done_q),
      .frame_cmd_slot_free_o       (slot_free),
      .frame_cmd_slot_o            (slot_offer),
      .cmd_frame_slot_take_i       (slot_take),
      .cmd_frame_slot_take_index_i (slot_take_index),
      .cmd_frame_valid_i           (checked_valid),
      .cmd_frame_cmd_i             (checked_cmd),
      .cmd_frame_accept_i          (checked_accept),
      .cmd_frame_error_i           (checked_error),
      .cmd_frame_slot_i            (checked_slot),
      .dec_frame_commit_valid_i    (commit_valid),
      .frame_dec_commit_ready_o    (commit_ready),
      .dec_frame_commit_i          (commit),
      .sched_frame_end_valid_i     (window_end_valid),
      .frame_sched_end_ready_o     (window_end_ready),
      .sched_frame_end_i           (window_end),
      .build_frame_event_valid_i   (raw_event_valid),
      .frame_build_event_ready_o   (raw_event_ready),
      .build_frame_event_i         (raw_event),
      .sched_frame_seam_valid_i    (seam_result_valid),
      .frame_sched_seam_ready_o    (seam_result_ready),
      .sched_frame_seam_i          (seam_result),
      .res_tvalid_o                (res_tvalid_o),
      .res_tready_i                (res_tready_i),
      .res_tdata_o                 (res_tdata_o),
      .frame_health_untrusted_set_o(untrusted_set),
      .frame_health_alloc_o        (frame_alloc),
      .frame_health_fault_valid_o  (fault_valid[FAULT_SOURCE_FRAME]),
      .health_frame_fault_ready_i  (fault_ready[FAULT_SOURCE_FRAME]),
      .frame_health_fault_o        (fault[FAULT_SOURCE_FRAME])
  );

  // Merge the ECC events of every bank and tile decoder and the erased rounds of two units
  logic ecc_corrected_event;
  logic ecc_uncorrectable_event;
  logic round_erased_event;

  psc_event_merge #(
      .SOURCES(NUM_TILES + 1 + (NUM_TILES + NUM_SEAM_ENGINES) * psc_uf_pkg::DEC_ECC_SOURCES)
  ) u_merge_corrected (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .unit_merge_event_i({
        seam_ecc_corrected, dec_ecc_corrected, seam_store_ecc_corrected, ecc_corrected
      }),
      .merge_health_event_o(ecc_corrected_event)
  );

  psc_event_merge #(
      .SOURCES(NUM_TILES + 1 + (NUM_TILES + NUM_SEAM_ENGINES) * psc_uf_pkg::DEC_ECC_SOURCES)
  ) u_merge_uncorrectable (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .unit_merge_event_i({
        seam_ecc_uncorrectable,
        dec_ecc_uncorrectable,
        seam_store_ecc_uncorrectable,
        ecc_uncorrectable
      }),
      .merge_health_event_o(ecc_uncorrectable_event)
  );

  psc_event_merge #(
      .SOURCES(2)
  ) u_merge_erased (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .unit_merge_event_i  ({build_round_erased, link_events[CNT_ROUND_ERASED]}),
      .merge_health_event_o(round_erased_event)
  );

  // Collect the counter events
  always_comb begin
    health_events = link_events;
    health_events[CNT_ROUND_ERASED] = round_erased_event;
    health_events[CNT_ECC_CORRECTED] = ecc_corrected_event;
    health_events[CNT_ECC_UNCORRECTABLE] = ecc_uncorrectable_event;
    health_events[CNT_WINDOW_DONE] = window_done_event;
    health_events[CNT_WINDOW_LATE] = window_late_event;
    health_events[CNT_WINDOW_ABORT] = window_abort_event;
    health_events[CNT_CMD_ACCEPT] = cmd_accept_event;
    health_events[CNT_CMD_REJECT] = cmd_reject_event;
    health_events[CNT_WINDOW_RESTART] = window_restart_event;
  end

  // Engine times of the tile decoders, then of the seam decoders
  always_comb begin
    engine_done_valid = '0;
    engine_done = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      engine_done_valid[t] = done_valid[t] && done_ready[t];
      engine_done[t] = done[t];
    end
    for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
      engine_done_valid[NUM_TILES+e] = seam_done_valid[e] && seam_done_ready[e];
      engine_done[NUM_TILES+e] = seam_done[e];
    end
  end

  // Health and CSR unit
  psc_health_csr #(
      .SURGERY_EN   (SURGERY_EN),
      .GRID_ROWS    (GRID_ROWS),
      .GRID_COLS    (GRID_COLS),
      .FAULT_SOURCES(NUM_FAULT_SOURCES),
      .LATE_SOURCES (NUM_LATE_SOURCES)
  ) u_health_csr (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .csr_awvalid_i              (csr_awvalid_i),
      .csr_awready_o              (csr_awready_o),
      .csr_awaddr_i               (csr_awaddr_i),
      .csr_wvalid_i               (csr_wvalid_i),
      .csr_wready_o               (csr_wready_o),
      .csr_wdata_i                (csr_wdata_i),
      .csr_wstrb_i                (csr_wstrb_i),
      .csr_bvalid_o               (csr_bvalid_o),
      .csr_bready_i               (csr_bready_i),
      .csr_bresp_o                (csr_bresp_o),
      .csr_arvalid_i              (csr_arvalid_i),
      .csr_arready_o              (csr_arready_o),
      .csr_araddr_i               (csr_araddr_i),
      .csr_rvalid_o               (csr_rvalid_o),
      .csr_rready_i               (csr_rready_i),
      .csr_rdata_o                (csr_rdata_o),
      .csr_rresp_o                (csr_rresp_o),
      .init_done_i                (init_done_q),
      .link_health_running_i      (link_running),
      .link_health_round_i        (link_round),
      .unit_health_event_i        (health_events),
      .unit_health_fault_valid_i  (fault_valid),
      .unit_health_fault_i        (fault),
      .health_unit_fault_ready_o  (fault_ready),
      .unit_health_untrusted_set_i(untrusted_set),
      .frame_health_alloc_i       (frame_alloc),
      .csr_frame_untrusted_o      (frame_untrusted),
      .sched_health_late_i        (late),
      .hold_logical_clock_o       (hold_logical_clock_o),
      .dec_health_done_valid_i    (engine_done_valid),
      .dec_health_done_i          (engine_done),
      .csr_link_start_o           (csr_link_start),
      .csr_link_round_period_o    (csr_link_round_period),
      .csr_cmd_lead_o             (csr_cmd_lead),
      .csr_link_miss_rounds_o     (csr_link_miss_rounds),
      .csr_link_retry_rounds_o    (csr_link_retry_rounds),
      .csr_link_replay_deadline_o (csr_link_replay_deadline),
      .csr_link_ahead_rounds_o    (csr_link_ahead_rounds),
      .csr_sched_soft_deadline_o  (csr_sched_soft_deadline),
      .csr_sched_hard_deadline_o  (csr_sched_hard_deadline),
      .csr_store_scrub_en_o       (csr_store_scrub_en),
      .csr_store_scrub_interval_o (csr_store_scrub_interval)
  );

  logic unused_top;
  assign unused_top = ^{link_round_tick, frame_untrusted};

endmodule
