// Tile decoder

module psc_tile_decoder
  import psc_pkg::*;
  import psc_uf_pkg::*;
#(
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the scheduler
    input  logic     sched_dec_job_valid_i,
    output logic     sched_dec_job_ready_o,
    input  dec_job_t sched_dec_job_i,
    input  logic     sched_dec_abort_i,

    // Window store
    output logic     dec_store_req_valid_o,
    input  logic     store_dec_req_ready_i,
    output row_req_t dec_store_req_o,
    input  logic     store_dec_rsp_valid_i,
    input  row_rsp_t store_dec_rsp_i,

    // Seam owner's word 15 of a split round, for a partner tile
    output logic      dec_peer_req_valid_o,
    input  logic      peer_dec_req_ready_i,
    output peer_req_t dec_peer_req_o,
    input  logic      peer_dec_rsp_valid_i,
    input  row_rsp_t  peer_dec_rsp_i,

    // Results
    output logic        dec_sched_done_valid_o,
    input  logic        sched_dec_done_ready_i,
    output dec_done_t   dec_sched_done_o,
    output logic        dec_commit_valid_o,
    input  logic        commit_dec_ready_i,
    output commit_rec_t dec_commit_o,
    output logic        dec_trace_valid_o,
    input  logic        trace_dec_ready_i,
    output correction_t dec_trace_o,
    output carry_row_t  dec_carry_o,

    // Seam crossings of a released window
    output logic      dec_seam_xor_valid_o,
    input  logic      seam_dec_xor_ready_i,
    output seam_xor_t dec_seam_xor_o,

    // ECC events, one bit per source
    output logic [DEC_ECC_SOURCES-1:0] dec_ecc_corrected_o,
    output logic [DEC_ECC_SOURCES-1:0] dec_ecc_uncorrectable_o
);

  typedef enum logic [1:0] {
    DECODER_IDLE,
    DECODER_RUN,
    DECODER_REPORT
  } decoder_state_e;

  decoder_state_e state_q;
  dec_job_t job_q;
  carry_row_t carry_q;
  logic commit_pending_q;
  logic done_pending_q;
  dec_status_e status_q;
  logic [NUM_GRAPHS-1:0] cut_parity_q;
  logic [NUM_GRAPHS-1:0] cut_parity_late_q;
  logic facing_parity_q;
  logic [NUM_GRAPHS-1:0] offset_parity_q;
  logic [NUM_GRAPHS-1:0] cut_high_q;
  logic [NUM_GRAPHS-1:0] cut_high_late_q;
  logic segment_valid_q;
  logic [LAYER_W-1:0] segment_layer_q;
  logic [NUM_GRAPHS-1:0][CYCLE_W-1:0] cycles_q;
  logic [NUM_GRAPHS-1:0] peel_ended_q;

  logic engine_ready;
  logic status_valid;
  dec_status_e status;
  dec_job_t engine_job;
  layer_tag_t [MAX_LAYERS-1:0] tags;
  logic [NUM_GRAPHS-1:0][MAX_LAYERS-1:0][MAX_HCOLS-1:0] facing;
  logic job_accept;
  logic abort;
  logic [ENGINE_ECC_SOURCES-1:0] engine_ecc_corrected;
  logic [ENGINE_ECC_SOURCES-1:0] engine_ecc_uncorrectable;

  logic [NUM_GRAPHS-1:0] peel_start;
  logic [NUM_GRAPHS-1:0] peel_abort;
  logic [NUM_GRAPHS-1:0] defect_valid;
  logic [NUM_GRAPHS-1:0] defect_ready;
  node_addr_t [NUM_GRAPHS-1:0] defect_node;
  logic [NUM_GRAPHS-1:0] defect_end;
  logic [NUM_GRAPHS-1:0] req_valid;
  logic [NUM_GRAPHS-1:0] req_ready;
  logic [NUM_GRAPHS-1:0] req_we;
  node_addr_t [NUM_GRAPHS-1:0] req_addr;
  node_word_t [NUM_GRAPHS-1:0] req_wdata;
  logic [NUM_GRAPHS-1:0] rsp_valid;
  node_word_t [NUM_GRAPHS-1:0] rsp_data;
  logic [NUM_GRAPHS-1:0] rsp_uncorrectable;
  logic [NUM_GRAPHS-1:0] trace_valid;
  logic [NUM_GRAPHS-1:0] trace_ready;
  correction_t [NUM_GRAPHS-1:0] trace;
  logic [NUM_GRAPHS-1:0] peel_done;
  logic [NUM_GRAPHS-1:0] peel_uncorrectable;
  logic [NUM_GRAPHS-1:0] peel_cut_parity;
  logic [NUM_GRAPHS-1:0] peel_cut_parity_late;
  logic [NUM_GRAPHS-1:0] peel_facing_parity;
  logic [NUM_GRAPHS-1:0] peel_offset_parity;
  logic [NUM_GRAPHS-1:0] peel_cut_high;
  logic [NUM_GRAPHS-1:0] peel_cut_high_late;
  logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0][DET_STRIDE-1:0] peel_carry;
  logic [NUM_GRAPHS-1:0][MAX_LAYERS-1:0][SEAM_STAB_BITS-1:0] peel_seam;
  logic [NUM_GRAPHS-1:0] peel_ecc_corrected;
  logic [NUM_GRAPHS-1:0] peel_ecc_uncorrectable;

  // Crossings still to write, one record per merged layer, found by a scan of one layer a cycle
  logic crossing_scan_q;
  logic [LAYER_W-1:0] crossing_layer_q;
  logic crossing_valid_q;
  seam_xor_t crossing_q;
  logic [MAX_LAYERS-1:0] crossing_layers;
  logic crossing_here;
  logic crossing_load;
  logic crossing_step;
  seam_xor_t crossing_next;
  logic crossings_done;

  // Merge start S in the commit region
  logic [MAX_LAYERS-1:0] segment_layers;
  logic segment_valid;
  logic [LAYER_W-1:0] segment_layer;

  assign sched_dec_job_ready_o = (state_q == DECODER_IDLE) && engine_ready;
  assign job_accept = sched_dec_job_valid_i && sched_dec_job_ready_o;
  assign abort = sched_dec_abort_i && (state_q == DECODER_RUN);

  psc_uf_engine #(
      .SEAM_MODE(SEAM_MODE)
  ) u_engine (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .job_start_i                    (job_accept),
      .job_i                          (sched_dec_job_i),
      .carry_i                        (carry_q),
      .abort_i                        (abort),
      .ready_o                        (engine_ready),
      .status_valid_o                 (status_valid),
      .status_o                       (status),
      .dec_store_req_valid_o          (dec_store_req_valid_o),
      .store_dec_req_ready_i          (store_dec_req_ready_i),
      .dec_store_req_o                (dec_store_req_o),
      .store_dec_rsp_valid_i          (store_dec_rsp_valid_i),
      .store_dec_rsp_i                (store_dec_rsp_i),
      .dec_peer_req_valid_o           (dec_peer_req_valid_o),
      .peer_dec_req_ready_i           (peer_dec_req_ready_i),
      .dec_peer_req_o                 (dec_peer_req_o),
      .peer_dec_rsp_valid_i           (peer_dec_rsp_valid_i),
      .peer_dec_rsp_i                 (peer_dec_rsp_i),
      .job_o                          (engine_job),
      .tags_o                         (tags),
      .facing_o                       (facing),
      .engine_peel_start_o            (peel_start),
      .engine_peel_abort_o            (peel_abort),
      .engine_peel_defect_valid_o     (defect_valid),
      .peel_engine_defect_ready_i     (defect_ready),
      .engine_peel_defect_node_o      (defect_node),
      .engine_peel_defect_end_o       (defect_end),
      .peel_engine_req_valid_i        (req_valid),
      .engine_peel_req_ready_o        (req_ready),
      .peel_engine_req_we_i           (req_we),
      .peel_engine_req_addr_i         (req_addr),
      .peel_engine_req_wdata_i        (req_wdata),
      .engine_peel_rsp_valid_o        (rsp_valid),
      .engine_peel_rsp_data_o         (rsp_data),
      .engine_peel_rsp_uncorrectable_o(rsp_uncorrectable),
      .peel_engine_done_i             (peel_done),
      .peel_engine_uncorrectable_i    (peel_uncorrectable),
      .ecc_corrected_o                (engine_ecc_corrected),
      .ecc_uncorrectable_o            (engine_ecc_uncorrectable)
  );

  // ECC events of the engine's RAMs, then of the peeling units
  assign dec_ecc_corrected_o = {peel_ecc_corrected, engine_ecc_corrected};
  assign dec_ecc_uncorrectable_o = {peel_ecc_uncorrectable, engine_ecc_uncorrectable};

  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_peel
    psc_peel #(
        .GRAPH    (graph_e'(g)),
        .SEAM_MODE(SEAM_MODE)
    ) u_peel (
        .clk_i                          (clk_i),
        .rst_ni                         (rst_ni),
        .engine_peel_start_i            (peel_start[g]),
        .engine_peel_abort_i            (peel_abort[g]),
        .engine_peel_job_i              (engine_job),
        .engine_peel_tags_i             (tags),
        .engine_peel_facing_i           (facing[g]),
        .engine_peel_defect_valid_i     (defect_valid[g]),
        .peel_engine_defect_ready_o     (defect_ready[g]),
        .engine_peel_defect_node_i      (defect_node[g]),
        .engine_peel_defect_end_i       (defect_end[g]),
        .peel_engine_req_valid_o        (req_valid[g]),
        .engine_peel_req_ready_i        (req_ready[g]),
        .peel_engine_req_we_o           (req_we[g]),
        .peel_engine_req_addr_o         (req_addr[g]),
        .peel_engine_req_wdata_o        (req_wdata[g]),
        .engine_peel_rsp_valid_i        (rsp_valid[g]),
        .engine_peel_rsp_data_i         (rsp_data[g]),
        .engine_peel_rsp_uncorrectable_i(rsp_uncorrectable[g]),
        .peel_trace_valid_o             (trace_valid[g]),
        .trace_peel_ready_i             (trace_ready[g]),
        .peel_trace_o                   (trace[g]),
        .peel_engine_done_o             (peel_done[g]),
        .peel_engine_uncorrectable_o    (peel_uncorrectable[g]),
        .peel_cut_parity_o              (peel_cut_parity[g]),
        .peel_cut_parity_late_o         (peel_cut_parity_late[g]),
        .peel_facing_parity_o           (peel_facing_parity[g]),
        .peel_offset_parity_o           (peel_offset_parity[g]),
        .peel_cut_high_o                (peel_cut_high[g]),
        .peel_cut_high_late_o           (peel_cut_high_late[g]),
        .peel_carry_o                   (peel_carry[g]),
        .peel_seam_o                    (peel_seam[g]),
        .peel_ecc_corrected_o           (peel_ecc_corrected[g]),
        .peel_ecc_uncorrectable_o       (peel_ecc_uncorrectable[g])
    );
  end

  // Merge the trace streams, alternating when both wait; a waiting beat keeps its source
  logic trace_last_q;
  logic trace_hold_q;
  logic trace_held_q;
  logic trace_select;

  always_comb begin
    if (trace_hold_q && trace_valid[trace_held_q]) begin
      trace_select = trace_held_q;
    end else begin
      trace_select = trace_valid[1] && (!trace_valid[0] || !trace_last_q);
    end
  end

  assign dec_trace_valid_o = |trace_valid;
  assign dec_trace_o = trace[trace_select];
  assign trace_ready[0] = trace_dec_ready_i && !trace_select;
  assign trace_ready[1] = trace_dec_ready_i && trace_select;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_last_q <= 1'b0;
      trace_hold_q <= 1'b0;
      trace_held_q <= 1'b0;
    end else begin
      trace_hold_q <= dec_trace_valid_o && !trace_dec_ready_i;
      trace_held_q <= trace_select;
      if (dec_trace_valid_o && trace_dec_ready_i) begin
        trace_last_q <= trace_select;
      end
    end
  end

  // Engine cycles per graph, from dispatch to the end of peeling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      peel_ended_q <= '0;
    end else if (job_accept) begin
      cycles_q <= '0;
      peel_ended_q <= '0;
    end else if (state_q == DECODER_RUN) begin
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        if (!peel_ended_q[g]) begin
          if (cycles_q[g] != '1) begin
            cycles_q[g] <= cycles_q[g] + 1'b1;
          end
          peel_ended_q[g] <= peel_done[g];
        end
      end
    end
  end

  // Find the merge start S among the commit layers
  always_comb begin
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      segment_layers[l] = (tags[l].seam_phase == SEAM_FIRST)
          && (LAYER_COUNT_W'(l) < engine_job.commit_layers);
    end
    segment_valid = (segment_layers != '0);
    segment_layer = '0;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (segment_layers[l]) begin
        segment_layer = LAYER_W'(l);
      end
    end
  end

  // Layers with a crossing of either graph; seam decoders make none
  always_comb begin
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      crossing_layers[l] = !SEAM_MODE && ((peel_seam[0][l] | peel_seam[1][l]) != '0);
    end
  end

  // Build the record of the scanned layer: seam nodes from the measured graph, facing nodes from
  // the other graph in the field of the west or north tile, or of the east or south tile
  always_comb begin
    logic side_vertical;
    logic side_first;
    side_vertical = (tags[crossing_layer_q].merged_side == SIDE_NORTH)
        || (tags[crossing_layer_q].merged_side == SIDE_SOUTH);
    side_first = (tags[crossing_layer_q].merged_side == SIDE_EAST)
        || (tags[crossing_layer_q].merged_side == SIDE_SOUTH);
    crossing_next = '0;
    crossing_next.merge_slot = tags[crossing_layer_q].seam_slot;
    crossing_next.round_slot = job_q.first_round[SLOT_W-1:0] + SLOT_W'(crossing_layer_q);
    crossing_next.defects[SEAM_FIELD_MEASURED+:SEAM_STAB_BITS] =
        peel_seam[side_vertical][crossing_layer_q];
    if (side_first) begin
      crossing_next.defects[SEAM_FIELD_FACING_LOW+:FACING_NODES] =
          peel_seam[!side_vertical][crossing_layer_q][FACING_NODES-1:0];
    end else begin
      crossing_next.defects[SEAM_FIELD_FACING_HIGH+:FACING_NODES] =
          peel_seam[!side_vertical][crossing_layer_q][FACING_NODES-1:0];
    end
  end

  // Hold one record at the output and load the next as it is taken. The scan skips a layer
  // without crossings in one cycle and runs only for windows with a crossing.
  assign crossing_here = crossing_layers[crossing_layer_q];
  assign crossing_load = (state_q == DECODER_REPORT) && crossing_scan_q && crossing_here
      && (!crossing_valid_q || seam_dec_xor_ready_i);
  assign crossing_step = (state_q == DECODER_REPORT) && crossing_scan_q
      && (!crossing_here || crossing_load);
  assign crossings_done = !crossing_scan_q && !crossing_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_scan_q  <= 1'b0;
      crossing_layer_q <= '0;
      crossing_valid_q <= 1'b0;
    end else if ((state_q == DECODER_RUN) && status_valid) begin
      crossing_scan_q  <= (status == DEC_OK) && (crossing_layers != '0);
      crossing_layer_q <= '0;
      crossing_valid_q <= 1'b0;
    end else begin
      if (crossing_step) begin
        crossing_scan_q  <= (crossing_layer_q != LAYER_W'(MAX_LAYERS - 1));
        crossing_layer_q <= crossing_layer_q + 1'b1;
      end
      if (crossing_load) begin
        crossing_valid_q <= 1'b1;
      end else if (seam_dec_xor_ready_i) begin
        crossing_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (crossing_load) begin
      crossing_q <= crossing_next;
    end
  end

  assign dec_seam_xor_valid_o = crossing_valid_q;
  assign dec_seam_xor_o = crossing_q;

  // Release the staged results only after both graphs peeled cleanly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DECODER_IDLE;
      job_q <= '0;
      carry_q <= '0;
      commit_pending_q <= 1'b0;
      done_pending_q <= 1'b0;
      status_q <= DEC_OK;
      cut_parity_q <= '0;
      cut_parity_late_q <= '0;
      facing_parity_q <= 1'b0;
      offset_parity_q <= '0;
      cut_high_q <= '0;
      cut_high_late_q <= '0;
      segment_valid_q <= 1'b0;
      segment_layer_q <= '0;
    end else begin
      case (state_q)
        DECODER_IDLE: begin
          if (job_accept) begin
            job_q   <= sched_dec_job_i;
            state_q <= DECODER_RUN;
            // Start from a zero carry row after a window that ended without this decoder's abort.
            // The engine reads the carry row two cycles after the job is taken at the earliest.
            if (sched_dec_job_i.clear_carry) begin
              carry_q <= '0;
            end
          end
        end
        DECODER_RUN: begin
          if (status_valid) begin
            status_q <= status;
            done_pending_q <= 1'b1;
            if (status == DEC_OK) begin
              commit_pending_q <= 1'b1;
              cut_parity_q <= peel_cut_parity;
              cut_parity_late_q <= peel_cut_parity_late;
              facing_parity_q <= ^peel_facing_parity;
              offset_parity_q <= peel_offset_parity;
              cut_high_q <= peel_cut_high;
              cut_high_late_q <= peel_cut_high_late;
              segment_valid_q <= segment_valid;
              segment_layer_q <= segment_layer;
              for (int g = 0; g < NUM_GRAPHS; g++) begin
                carry_q[g] <= peel_carry[g];
              end
            end else if (status == DEC_ABORTED) begin
              carry_q <= '0;
            end
            state_q <= DECODER_REPORT;
          end
        end
        DECODER_REPORT: begin
          if (commit_pending_q) begin
            if (commit_dec_ready_i && crossings_done) begin
              commit_pending_q <= 1'b0;
            end
          end else if (done_pending_q) begin
            if (sched_dec_done_ready_i) begin
              done_pending_q <= 1'b0;
              state_q <= DECODER_IDLE;
            end
          end
        end
        default: state_q <= DECODER_IDLE;
      endcase
    end
  end

  // Offer the commit record only after the seam store has taken every crossing of the window
  assign dec_commit_valid_o = commit_pending_q && crossings_done;
  assign dec_commit_o = '{
          tile: job_q.tile,
          first_round: job_q.first_round,
          commit_layers: job_q.commit_layers,
          final_window: job_q.final_window,
          cut_parity: cut_parity_q,
          segment_valid: segment_valid_q,
          segment_layer: segment_layer_q,
          cut_parity_late: cut_parity_late_q,
          facing_parity: facing_parity_q,
          offset_parity: offset_parity_q,
          cut_high: cut_high_q,
          cut_high_late: cut_high_late_q
      };
  assign dec_sched_done_valid_o = done_pending_q && !commit_pending_q;
  assign dec_sched_done_o = '{status: status_q, cycles_z: cycles_q[0], cycles_x: cycles_q[1]};
  assign dec_carry_o = carry_q;

  logic unused_job;
  assign unused_job = ^{job_q.num_layers, job_q.distance, job_q.clear_carry};

endmodule
