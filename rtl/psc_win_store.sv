// Window store

module psc_win_store
  import psc_pkg::*;
#(
    parameter  int unsigned NUM_BANKS  = NUM_TILES,
    localparam int unsigned IntervalW  = 16,
    localparam int unsigned RequesterW = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Scrubber registers
    input logic                 csr_store_scrub_en_i,
    input logic [IntervalW-1:0] csr_store_scrub_interval_i,

    // Raw log writes, one port per tile bank
    input  logic [NUM_BANKS-1:0]                  link_store_write_valid_i,
    output logic [NUM_BANKS-1:0]                  store_link_write_ready_o,
    input  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] link_store_write_addr_i,
    input  logic [NUM_BANKS-1:0][     WORD_W-1:0] link_store_write_data_i,

    // Builder accesses
    input  logic [NUM_BANKS-1:0]                  build_store_req_valid_i,
    output logic [NUM_BANKS-1:0]                  store_build_req_ready_o,
    input  logic [NUM_BANKS-1:0]                  build_store_req_write_i,
    input  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] build_store_req_addr_i,
    input  logic [NUM_BANKS-1:0][     WORD_W-1:0] build_store_req_wdata_i,
    output logic [NUM_BANKS-1:0]                  store_build_rsp_valid_o,
    output logic [NUM_BANKS-1:0][     WORD_W-1:0] store_build_rsp_data_o,
    output logic [NUM_BANKS-1:0]                  store_build_rsp_corrected_o,
    output logic [NUM_BANKS-1:0]                  store_build_rsp_uncorrectable_o,

    // Detector row reads of the tile decoders
    input  logic     [NUM_BANKS-1:0] dec_store_req_valid_i,
    output logic     [NUM_BANKS-1:0] store_dec_req_ready_o,
    input  row_req_t [NUM_BANKS-1:0] dec_store_req_i,
    output logic     [NUM_BANKS-1:0] store_dec_rsp_valid_o,
    output row_rsp_t [NUM_BANKS-1:0] store_dec_rsp_o,

    // ECC events
    output logic [NUM_BANKS-1:0]                  store_unit_ecc_corrected_o,
    output logic [NUM_BANKS-1:0]                  store_unit_ecc_uncorrectable_o,
    output logic [NUM_BANKS-1:0][ RequesterW-1:0] store_unit_ecc_requester_o,
    output logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] store_unit_ecc_addr_o
);

  logic [BANK_ADDR_W-1:0] sweep_addr_q;
  logic init_done_q;
  logic scrub_enable;
  logic [IntervalW-1:0] scrub_interval;
  logic [IntervalW-1:0] scrub_count_q;
  logic scrub_tick;

  // Sweep every word once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_addr_q <= '0;
      init_done_q  <= 1'b0;
    end else if (!init_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == BANK_ADDR_W'(BANK_WORDS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Tick the scrub reads of every bank
  assign scrub_enable = init_done_q && csr_store_scrub_en_i;
  assign scrub_interval = (csr_store_scrub_interval_i == '0) ? IntervalW'(1)
      : csr_store_scrub_interval_i;
  assign scrub_tick = scrub_enable && (scrub_count_q >= scrub_interval - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_count_q <= '0;
    end else if (!scrub_enable || scrub_tick) begin
      scrub_count_q <= '0;
    end else begin
      scrub_count_q <= scrub_count_q + 1'b1;
    end
  end

  for (genvar t = 0; t < NUM_BANKS; t++) begin : g_bank
    psc_store_bank u_bank (
        .clk_i                          (clk_i),
        .rst_ni                         (rst_ni),
        .init_done_i                    (init_done_q),
        .sweep_addr_i                   (sweep_addr_q),
        .scrub_en_i                     (csr_store_scrub_en_i),
        .scrub_tick_i                   (scrub_tick),
        .link_store_write_valid_i       (link_store_write_valid_i[t]),
        .store_link_write_ready_o       (store_link_write_ready_o[t]),
        .link_store_write_addr_i        (link_store_write_addr_i[t]),
        .link_store_write_data_i        (link_store_write_data_i[t]),
        .build_store_req_valid_i        (build_store_req_valid_i[t]),
        .store_build_req_ready_o        (store_build_req_ready_o[t]),
        .build_store_req_write_i        (build_store_req_write_i[t]),
        .build_store_req_addr_i         (build_store_req_addr_i[t]),
        .build_store_req_wdata_i        (build_store_req_wdata_i[t]),
        .store_build_rsp_valid_o        (store_build_rsp_valid_o[t]),
        .store_build_rsp_data_o         (store_build_rsp_data_o[t]),
        .store_build_rsp_corrected_o    (store_build_rsp_corrected_o[t]),
        .store_build_rsp_uncorrectable_o(store_build_rsp_uncorrectable_o[t]),
        .dec_store_req_valid_i          (dec_store_req_valid_i[t]),
        .store_dec_req_ready_o          (store_dec_req_ready_o[t]),
        .dec_store_req_i                (dec_store_req_i[t]),
        .store_dec_rsp_valid_o          (store_dec_rsp_valid_o[t]),
        .store_dec_rsp_o                (store_dec_rsp_o[t]),
        .store_unit_ecc_corrected_o     (store_unit_ecc_corrected_o[t]),
        .store_unit_ecc_uncorrectable_o (store_unit_ecc_uncorrectable_o[t]),
        .store_unit_ecc_requester_o     (store_unit_ecc_requester_o[t]),
        .store_unit_ecc_addr_o          (store_unit_ecc_addr_o[t])
    );
  end

endmodule
