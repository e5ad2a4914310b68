// Union-find engine

module psc_uf_engine
  import psc_pkg::*;
  import psc_uf_pkg::*;
#(
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  logic        job_start_i,
    input  dec_job_t    job_i,
    input  carry_row_t  carry_i,
    input  logic        abort_i,
    output logic        ready_o,
    output logic        status_valid_o,
    output dec_status_e status_o,

    // Window store
    output logic     dec_store_req_valid_o,
    input  logic     store_dec_req_ready_i,
    output row_req_t dec_store_req_o,
    input  logic     store_dec_rsp_valid_i,
    input  row_rsp_t store_dec_rsp_i,

    // Seam owner's word 15 of a split round
    output logic      dec_peer_req_valid_o,
    input  logic      peer_dec_req_ready_i,
    output peer_req_t dec_peer_req_o,
    input  logic      peer_dec_rsp_valid_i,
    input  row_rsp_t  peer_dec_rsp_i,

    // Window fields for the peel units
    output dec_job_t                                             job_o,
    output layer_tag_t [MAX_LAYERS-1:0]                          tags_o,
    output logic       [NUM_GRAPHS-1:0][MAX_LAYERS-1:0][MAX_HCOLS-1:0] facing_o,

    // Peel units, one per graph
    output logic       [NUM_GRAPHS-1:0] engine_peel_start_o,
    output logic       [NUM_GRAPHS-1:0] engine_peel_abort_o,
    output logic       [NUM_GRAPHS-1:0] engine_peel_defect_valid_o,
    input  logic       [NUM_GRAPHS-1:0] peel_engine_defect_ready_i,
    output node_addr_t [NUM_GRAPHS-1:0] engine_peel_defect_node_o,
    output logic       [NUM_GRAPHS-1:0] engine_peel_defect_end_o,
    input  logic       [NUM_GRAPHS-1:0] peel_engine_req_valid_i,
    output logic       [NUM_GRAPHS-1:0] engine_peel_req_ready_o,
    input  logic       [NUM_GRAPHS-1:0] peel_engine_req_we_i,
    input  node_addr_t [NUM_GRAPHS-1:0] peel_engine_req_addr_i,
    input  node_word_t [NUM_GRAPHS-1:0] peel_engine_req_wdata_i,
    output logic       [NUM_GRAPHS-1:0] engine_peel_rsp_valid_o,
    output node_word_t [NUM_GRAPHS-1:0] engine_peel_rsp_data_o,
    output logic       [NUM_GRAPHS-1:0] engine_peel_rsp_uncorrectable_o,
    input  logic       [NUM_GRAPHS-1:0] peel_engine_done_i,
    input  logic       [NUM_GRAPHS-1:0] peel_engine_uncorrectable_i,

    // ECC events of the node tables and queues
    output logic [ENGINE_ECC_SOURCES-1:0] ecc_corrected_o,
    output logic [ENGINE_ECC_SOURCES-1:0] ecc_uncorrectable_o
);

  typedef enum logic [2:0] {
    ENGINE_CLEAR,
    ENGINE_IDLE,
    ENGINE_RUN,
    ENGINE_STOP,
    ENGINE_DONE
  } engine_state_e;

  engine_state_e state_q;
  dec_job_t job_q;

  logic reader_idle;
  logic row_error;
  logic [NUM_GRAPHS-1:0] det_valid;
  logic [DET_INDEX_W-1:0] det_index;
  logic [WORD_W-1:0] det_data;
  logic rows_done;
  logic scan_valid;
  logic [LAYER_W-1:0] scan_layer;
  logic [DATA_QUBITS-1:0] erasure;
  logic [NUM_GRAPHS-1:0] scan_ack;
  logic scan_finished;
  layer_tag_t [MAX_LAYERS-1:0] tags;

  logic [NUM_GRAPHS-1:0] graph_clean;
  logic [NUM_GRAPHS-1:0] graph_peel_ok;
  logic [NUM_GRAPHS-1:0] graph_error;
  logic [NUM_GRAPHS-1:0] graph_stopped;
  logic [NUM_GRAPHS-1:0][GRAPH_ECC_SOURCES-1:0] graph_corrected;
  logic [NUM_GRAPHS-1:0][GRAPH_ECC_SOURCES-1:0] graph_uncorrectable;

  logic job_start;
  logic stop;
  logic restart;

  assign job_start = job_start_i && ready_o;

  // The reader reads nothing of the job in its start cycle, so the held job serves it and the
  // start strobe stays off its job-dependent logic
  psc_uf_reader #(
      .SEAM_MODE(SEAM_MODE)
  ) u_reader (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .start_i              (job_start),
      .stop_i               (stop),
      .job_i                (job_q),
      .carry_i              (carry_i),
      .idle_o               (reader_idle),
      .row_error_o          (row_error),
      .dec_store_req_valid_o(dec_store_req_valid_o),
      .store_dec_req_ready_i(store_dec_req_ready_i),
      .dec_store_req_o      (dec_store_req_o),
      .store_dec_rsp_valid_i(store_dec_rsp_valid_i),
      .store_dec_rsp_i      (store_dec_rsp_i),
      .dec_peer_req_valid_o (dec_peer_req_valid_o),
      .peer_dec_req_ready_i (peer_dec_req_ready_i),
      .dec_peer_req_o       (dec_peer_req_o),
      .peer_dec_rsp_valid_i (peer_dec_rsp_valid_i),
      .peer_dec_rsp_i       (peer_dec_rsp_i),
      .tags_o               (tags),
      .facing_o             (facing_o),
      .det_valid_o          (det_valid),
      .det_index_o          (det_index),
      .det_data_o           (det_data),
      .rows_done_o          (rows_done),
      .scan_valid_o         (scan_valid),
      .scan_layer_o         (scan_layer),
      .erasure_o            (erasure),
      .scan_ack_i           (scan_ack),
      .scan_finished_o      (scan_finished)
  );

  // One node table and control per graph
  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_graph
    logic table_req;
    logic table_we;
    node_addr_t table_addr;
    code_word_t table_wdata;
    code_word_t table_rdata;

    psc_ram_sp #(
        .DEPTH(NODE_COUNT),
        .WIDTH(CODE_W)
    ) u_table (
        .clk_i  (clk_i),
        .req_i  (table_req),
        .we_i   (table_we),
        .addr_i (table_addr),
        .wdata_i(table_wdata),
        .rdata_o(table_rdata)
    );

    psc_uf_graph #(
        .GRAPH    (graph_e'(g)),
        .SEAM_MODE(SEAM_MODE)
    ) u_graph (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .start_i                 (job_start),
        .job_i                   (job_q),
        .tags_i                  (tags),
        .stop_i                  (stop),
        .restart_i               (restart),
        .clean_o                 (graph_clean[g]),
        .peel_ok_o               (graph_peel_ok[g]),
        .error_o                 (graph_error[g]),
        .stopped_o               (graph_stopped[g]),
        .det_valid_i             (det_valid[g]),
        .det_index_i             (det_index),
        .det_data_i              (det_data),
        .rows_done_i             (rows_done),
        .scan_valid_i            (scan_valid),
        .scan_layer_i            (scan_layer),
        .erasure_i               (erasure),
        .scan_finished_i         (scan_finished),
        .scan_ack_o              (scan_ack[g]),
        .peel_start_o            (engine_peel_start_o[g]),
        .peel_abort_o            (engine_peel_abort_o[g]),
        .peel_defect_valid_o     (engine_peel_defect_valid_o[g]),
        .peel_defect_ready_i     (peel_engine_defect_ready_i[g]),
        .peel_defect_node_o      (engine_peel_defect_node_o[g]),
        .peel_defect_end_o       (engine_peel_defect_end_o[g]),
        .peel_req_valid_i        (peel_engine_req_valid_i[g]),
        .peel_req_ready_o        (engine_peel_req_ready_o[g]),
        .peel_req_we_i           (peel_engine_req_we_i[g]),
        .peel_req_addr_i         (peel_engine_req_addr_i[g]),
        .peel_req_wdata_i        (peel_engine_req_wdata_i[g]),
        .peel_rsp_valid_o        (engine_peel_rsp_valid_o[g]),
        .peel_rsp_data_o         (engine_peel_rsp_data_o[g]),
        .peel_rsp_uncorrectable_o(engine_peel_rsp_uncorrectable_o[g]),
        .peel_done_i             (peel_engine_done_i[g]),
        .peel_uncorrectable_i    (peel_engine_uncorrectable_i[g]),
        .ecc_corrected_o         (graph_corrected[g]),
        .ecc_uncorrectable_o     (graph_uncorrectable[g]),
        .table_req_o             (table_req),
        .table_we_o              (table_we),
        .table_addr_o            (table_addr),
        .table_wdata_o           (table_wdata),
        .table_rdata_i           (table_rdata)
    );
  end

  // Sort the ECC events by source and register them
  logic [ENGINE_ECC_SOURCES-1:0] ecc_corrected;
  logic [ENGINE_ECC_SOURCES-1:0] ecc_uncorrectable;

  always_comb begin
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      ecc_corrected[ECC_SOURCE_TABLE+g] = graph_corrected[g][0];
      ecc_corrected[ECC_SOURCE_LIST+g] = graph_corrected[g][1];
      ecc_corrected[ECC_SOURCE_PARKED+g] = graph_corrected[g][2];
      ecc_corrected[ECC_SOURCE_DEFECTS+g] = graph_corrected[g][3];
      ecc_corrected[ECC_SOURCE_TOUCHED+g] = graph_corrected[g][4];
      ecc_uncorrectable[ECC_SOURCE_TABLE+g] = graph_uncorrectable[g][0];
      ecc_uncorrectable[ECC_SOURCE_LIST+g] = graph_uncorrectable[g][1];
      ecc_uncorrectable[ECC_SOURCE_PARKED+g] = graph_uncorrectable[g][2];
      ecc_uncorrectable[ECC_SOURCE_DEFECTS+g] = graph_uncorrectable[g][3];
      ecc_uncorrectable[ECC_SOURCE_TOUCHED+g] = graph_uncorrectable[g][4];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o <= '0;
      ecc_uncorrectable_o <= '0;
    end else begin
      ecc_corrected_o <= ecc_corrected;
      ecc_uncorrectable_o <= ecc_uncorrectable;
    end
  end

  // Stop on an uncorrectable word or an abort, before both peels have ended
  logic run_error;
  dec_status_e stop_status;

  assign run_error = (graph_error != '0) || row_error;
  assign stop = (state_q == ENGINE_RUN) && !(&graph_peel_ok) && (run_error || abort_i);

  always_comb begin
    if (graph_error != '0) begin
      stop_status = DEC_TABLE_UNCORRECTABLE;
    end else if (row_error) begin
      stop_status = DEC_ROW_UNCORRECTABLE;
    end else begin
      stop_status = DEC_ABORTED;
    end
  end

  // Clear the tables once both graphs and the reader have stopped
  assign restart = (state_q == ENGINE_STOP) && (&graph_stopped) && reader_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENGINE_CLEAR;
      job_q   <= '0;
    end else begin
      case (state_q)
        ENGINE_CLEAR: begin
          if ((&graph_clean) && reader_idle) begin
            state_q <= ENGINE_IDLE;
          end
        end
        ENGINE_IDLE: begin
          if (job_start) begin
            job_q   <= job_i;
            state_q <= ENGINE_RUN;
          end
        end
        ENGINE_RUN: begin
          if (stop) begin
            state_q <= ENGINE_STOP;
          end else if (&graph_peel_ok) begin
            state_q <= ENGINE_DONE;
          end
        end
        ENGINE_STOP: begin
          if (restart) begin
            state_q <= ENGINE_CLEAR;
          end
        end
        ENGINE_DONE: begin
          if ((&graph_clean) && reader_idle) begin
            state_q <= ENGINE_IDLE;
          end
        end
        default: state_q <= ENGINE_CLEAR;
      endcase
    end
  end

  assign ready_o = (state_q == ENGINE_IDLE) && (&graph_clean) && reader_idle;
  assign status_valid_o = stop || ((state_q == ENGINE_RUN) && (&graph_peel_ok));
  assign status_o = stop ? stop_status : DEC_OK;
  assign job_o = job_q;
  assign tags_o = tags;

endmodule
