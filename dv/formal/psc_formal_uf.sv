// Union-find proof harness

module psc_formal_uf
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input dec_job_t job_i,
    input carry_row_t carry_i,
    input logic abort_i,
    input logic store_dec_req_ready_i,
    input logic store_dec_rsp_valid_i,
    input row_rsp_t store_dec_rsp_i,
    input logic [NUM_GRAPHS-1:0] peel_engine_defect_ready_i,
    input logic [NUM_GRAPHS-1:0] peel_engine_req_valid_i,
    input logic [NUM_GRAPHS-1:0] peel_engine_req_we_i,
    input node_addr_t [NUM_GRAPHS-1:0] peel_engine_req_addr_i,
    input node_word_t [NUM_GRAPHS-1:0] peel_engine_req_wdata_i,
    input logic [NUM_GRAPHS-1:0] peel_engine_done_i,
    input logic [NUM_GRAPHS-1:0] peel_engine_uncorrectable_i
);

  logic ready;
  logic status_valid;
  dec_status_e status;
  logic dec_store_req_valid;
  row_req_t dec_store_req;
  dec_job_t job;
  layer_tag_t [MAX_LAYERS-1:0] tags;
  logic [NUM_GRAPHS-1:0] engine_peel_start;
  logic [NUM_GRAPHS-1:0] engine_peel_abort;
  logic [NUM_GRAPHS-1:0] engine_peel_defect_valid;
  node_addr_t [NUM_GRAPHS-1:0] engine_peel_defect_node;
  logic [NUM_GRAPHS-1:0] engine_peel_defect_end;
  logic [NUM_GRAPHS-1:0] engine_peel_req_ready;
  logic [NUM_GRAPHS-1:0] engine_peel_rsp_valid;
  node_word_t [NUM_GRAPHS-1:0] engine_peel_rsp_data;
  logic [NUM_GRAPHS-1:0] engine_peel_rsp_uncorrectable;
  logic [ENGINE_ECC_SOURCES-1:0] ecc_corrected;
  logic [ENGINE_ECC_SOURCES-1:0] ecc_uncorrectable;

  psc_uf_engine #(
      .SEAM_MODE(1'b0)
  ) u_engine (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .job_start_i                    (job_start_i),
      .job_i                          (job_i),
      .carry_i                        (carry_i),
      .abort_i                        (abort_i),
      .ready_o                        (ready),
      .status_valid_o                 (status_valid),
      .status_o                       (status),
      .dec_store_req_valid_o          (dec_store_req_valid),
      .store_dec_req_ready_i          (store_dec_req_ready_i),
      .dec_store_req_o                (dec_store_req),
      .store_dec_rsp_valid_i          (store_dec_rsp_valid_i),
      .store_dec_rsp_i                (store_dec_rsp_i),
      .job_o                          (job),
      .tags_o                         (tags),
      .engine_peel_start_o            (engine_peel_start),
      .engine_peel_abort_o            (engine_peel_abort),
      .engine_peel_defect_valid_o     (engine_peel_defect_valid),
      .peel_engine_defect_ready_i     (peel_engine_defect_ready_i),
      .engine_peel_defect_node_o      (engine_peel_defect_node),
      .engine_peel_defect_end_o       (engine_peel_defect_end),
      .peel_engine_req_valid_i        (peel_engine_req_valid_i),
      .engine_peel_req_ready_o        (engine_peel_req_ready),
      .peel_engine_req_we_i           (peel_engine_req_we_i),
      .peel_engine_req_addr_i         (peel_engine_req_addr_i),
      .peel_engine_req_wdata_i        (peel_engine_req_wdata_i),
      .engine_peel_rsp_valid_o        (engine_peel_rsp_valid),
      .engine_peel_rsp_data_o         (engine_peel_rsp_data),
      .engine_peel_rsp_uncorrectable_o(engine_peel_rsp_uncorrectable),
      .peel_engine_done_i             (peel_engine_done_i),
      .peel_engine_uncorrectable_i    (peel_engine_uncorrectable_i),
      .ecc_corrected_o                (ecc_corrected),
      .ecc_uncorrectable_o            (ecc_uncorrectable)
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

  // Hold reset released once the run starts
  logic released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  always_comb begin
    if (released_q) begin
      assume (rst_ni);
    end
  end

  // Jobs of a distance-3 window within the table
  always_comb begin
    if (job_start_i) begin
      assume (job_i.distance == distance_t'(3));
      assume ((job_i.num_layers != '0) && (job_i.num_layers <= LAYER_COUNT_W'(MAX_LAYERS)));
      assume ((job_i.commit_layers != '0) && (job_i.commit_layers <= job_i.num_layers));
    end
  end

  // Store answers only requests that it took, in order
  logic [4:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 5'(dec_store_req_valid && store_dec_req_ready_i)
          - 5'(store_dec_rsp_valid_i);
    end
  end

  always_comb begin
    if (outstanding_q == '0) begin
      assume (!store_dec_rsp_valid_i);
    end
    assume (!store_dec_rsp_i.uncorrectable);
  end

  // Peel units neither read nor write the tables
  always_comb begin
    assume (peel_engine_req_valid_i == '0);
    assume (peel_engine_uncorrectable_i == '0);
  end

endmodule
