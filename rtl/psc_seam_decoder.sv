// Seam decoder

module psc_seam_decoder
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the scheduler
    input  logic      sched_seam_job_valid_i,
    output logic      seam_sched_job_ready_o,
    input  seam_job_t sched_seam_job_i,
    input  logic      sched_seam_abort_i,

    // Tile rows and seam store words
    output logic      seam_store_req_valid_o,
    input  logic      store_seam_req_ready_i,
    output seam_req_t seam_store_req_o,
    input  logic      store_seam_rsp_valid_i,
    input  row_rsp_t  store_seam_rsp_i,

    // Results
    output logic        seam_sched_done_valid_o,
    input  logic        sched_seam_done_ready_i,
    output dec_done_t   seam_sched_done_o,
    output logic        seam_sched_commit_valid_o,
    input  logic        sched_seam_commit_ready_i,
    output commit_rec_t seam_sched_commit_o,
    output seam_row_error_t seam_sched_row_error_o,
    output logic        seam_trace_valid_o,
    input  logic        trace_seam_ready_i,
    output correction_t seam_trace_o,
    output seam_carry_t seam_sched_carry_o,

    // ECC events of the decoder's RAMs
    output logic [psc_uf_pkg::DEC_ECC_SOURCES-1:0] seam_health_ecc_corrected_o,
    output logic [psc_uf_pkg::DEC_ECC_SOURCES-1:0] seam_health_ecc_uncorrectable_o
);

  logic decoder_ready;
  logic reader_idle;
  logic job_start;
  logic decoder_start;
  logic staged_q;
  dec_job_t staged_window_q;
  logic committed_q;
  logic row_req_valid;
  logic row_req_ready;
  row_req_t row_req;
  logic row_rsp_valid;
  row_rsp_t row_rsp;
  logic seam_xor_valid;
  seam_xor_t seam_xor;
  carry_row_t carry;

  // Take a job once the reader has no read of the last one in flight and the decoder is idle or
  // has released its last commit record. The decoder then only clears its tables and reads no
  // row, so the reader fetches the new window's rows during the clear pass.
  assign seam_sched_job_ready_o = reader_idle && !staged_q && (decoder_ready || committed_q);
  assign job_start = sched_seam_job_valid_i && seam_sched_job_ready_o;
  assign decoder_start = staged_q && decoder_ready;

  // Hold the job for the decoder until it is ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= 1'b0;
      committed_q <= 1'b0;
    end else begin
      if (job_start) begin
        staged_q <= 1'b1;
      end else if (decoder_start) begin
        staged_q <= 1'b0;
      end
      if (seam_sched_commit_valid_o && sched_seam_commit_ready_i) begin
        committed_q <= 1'b1;
      end else if (decoder_start) begin
        committed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      staged_window_q <= sched_seam_job_i.window;
    end
  end

  // Owner word port, unused in seam mode
  logic peer_req_valid;
  peer_req_t peer_req;

  psc_seam_reader u_reader (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_start_i           (job_start),
      .job_i                 (sched_seam_job_i),
      .idle_o                (reader_idle),
      .dec_reader_req_valid_i(row_req_valid),
      .reader_dec_req_ready_o(row_req_ready),
      .dec_reader_req_i      (row_req),
      .reader_dec_rsp_valid_o(row_rsp_valid),
      .reader_dec_rsp_o      (row_rsp),
      .seam_store_req_valid_o(seam_store_req_valid_o),
      .store_seam_req_ready_i(store_seam_req_ready_i),
      .seam_store_req_o      (seam_store_req_o),
      .store_seam_rsp_valid_i(store_seam_rsp_valid_i),
      .store_seam_rsp_i      (store_seam_rsp_i),
      .reader_seam_row_error_o(seam_sched_row_error_o)
  );

  // Seam mode decodes the virtual rows with the seam graphs and makes no crossing
  psc_tile_decoder #(
      .SEAM_MODE(1'b1)
  ) u_decoder (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sched_dec_job_valid_i (staged_q),
      .sched_dec_job_ready_o (decoder_ready),
      .sched_dec_job_i       (staged_window_q),
      .sched_dec_abort_i     (sched_seam_abort_i),
      .dec_store_req_valid_o (row_req_valid),
      .store_dec_req_ready_i (row_req_ready),
      .dec_store_req_o       (row_req),
      .store_dec_rsp_valid_i (row_rsp_valid),
      .store_dec_rsp_i       (row_rsp),
      .dec_peer_req_valid_o  (peer_req_valid),
      .peer_dec_req_ready_i  (1'b0),
      .dec_peer_req_o        (peer_req),
      .peer_dec_rsp_valid_i  (1'b0),
      .peer_dec_rsp_i        ('0),
      .dec_sched_done_valid_o(seam_sched_done_valid_o),
      .sched_dec_done_ready_i(sched_seam_done_ready_i),
      .dec_sched_done_o      (seam_sched_done_o),
      .dec_commit_valid_o    (seam_sched_commit_valid_o),
      .commit_dec_ready_i    (sched_seam_commit_ready_i),
      .dec_commit_o          (seam_sched_commit_o),
      .dec_trace_valid_o     (seam_trace_valid_o),
      .trace_dec_ready_i     (trace_seam_ready_i),
      .dec_trace_o           (seam_trace_o),
      .dec_carry_o           (carry),
      .dec_seam_xor_valid_o  (seam_xor_valid),
      .seam_dec_xor_ready_i  (1'b1),
      .dec_seam_xor_o        (seam_xor),
      .dec_ecc_corrected_o   (seam_health_ecc_corrected_o),
      .dec_ecc_uncorrectable_o(seam_health_ecc_uncorrectable_o)
  );

  // Pass on the carry bits of the seam nodes, which all sit at h = 0; the scheduler keeps them
  // with the merge, so that any seam decoder can run the merge's next window
  logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0][DET_STRIDE-2:0] carry_unused;

  always_comb begin
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      for (int k = 0; k < MAX_ROWS; k++) begin
        seam_sched_carry_o[g][k] = carry[g][k][0];
        carry_unused[g][k] = carry[g][k][DET_STRIDE-1:1];
      end
    end
  end

  logic unused_seam_xor;
  assign unused_seam_xor = ^{seam_xor_valid, seam_xor, peer_req_valid, peer_req, carry_unused};

endmodule
