// Window store

module psc_win_store
  import psc_pkg::*;
#(
    parameter  bit          SURGERY_EN = 1'b1,
    parameter  int unsigned NUM_BANKS  = NUM_TILES,
    localparam int unsigned IntervalW  = 16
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

    // Built rounds, which hand seam store words to new merges
    input logic         [NUM_BANKS-1:0] build_store_built_valid_i,
    input built_round_t [NUM_BANKS-1:0] build_store_built_i,

    // Seam crossings of the tile decoders
    input  logic      [NUM_BANKS-1:0] dec_store_xor_valid_i,
    output logic      [NUM_BANKS-1:0] store_dec_xor_ready_o,
    input  seam_xor_t [NUM_BANKS-1:0] dec_store_xor_i,

    // Reads of the seam decoders: tile rows and seam store words
    input  logic      [NUM_SEAM_ENGINES-1:0] seam_store_req_valid_i,
    output logic      [NUM_SEAM_ENGINES-1:0] store_seam_req_ready_o,
    input  seam_req_t [NUM_SEAM_ENGINES-1:0] seam_store_req_i,
    output logic      [NUM_SEAM_ENGINES-1:0] store_seam_rsp_valid_o,
    output row_rsp_t  [NUM_SEAM_ENGINES-1:0] store_seam_rsp_o,

    // ECC events of the banks and of the seam store
    output logic [NUM_BANKS-1:0] store_unit_ecc_corrected_o,
    output logic [NUM_BANKS-1:0] store_unit_ecc_uncorrectable_o,
    output logic                 store_unit_seam_ecc_corrected_o,
    output logic                 store_unit_seam_ecc_uncorrectable_o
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

  // Seam reads of tile rows and ECC events of the banks
  logic [NUM_BANKS-1:0] bank_seam_valid;
  logic [NUM_BANKS-1:0] bank_seam_ready;
  logic [NUM_BANKS-1:0] bank_seam_engine;
  row_req_t [NUM_BANKS-1:0] bank_seam_req;
  logic [NUM_BANKS-1:0] bank_seam_rsp_valid;
  logic [NUM_BANKS-1:0] bank_seam_rsp_engine;
  row_rsp_t [NUM_BANKS-1:0] bank_seam_rsp;
  logic [NUM_BANKS-1:0] bank_ecc_corrected;
  logic [NUM_BANKS-1:0] bank_ecc_uncorrectable;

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
        .seam_store_req_valid_i         (bank_seam_valid[t]),
        .store_seam_req_ready_o         (bank_seam_ready[t]),
        .seam_store_req_engine_i        (bank_seam_engine[t]),
        .seam_store_req_i               (bank_seam_req[t]),
        .store_seam_rsp_valid_o         (bank_seam_rsp_valid[t]),
        .store_seam_rsp_engine_o        (bank_seam_rsp_engine[t]),
        .store_seam_rsp_o               (bank_seam_rsp[t]),
        .store_unit_ecc_corrected_o     (bank_ecc_corrected[t]),
        .store_unit_ecc_uncorrectable_o (bank_ecc_uncorrectable[t])
    );
  end

  if (SURGERY_EN) begin : g_seam
    logic [NUM_SEAM_ENGINES-1:0][NUM_BANKS-1:0] engine_bank_want;
    logic [NUM_BANKS-1:0] last_engine_q;
    logic [NUM_BANKS-1:0] hold_q;
    logic [NUM_BANKS-1:0] held_engine_q;
    logic [NUM_SEAM_ENGINES-1:0] store_req_valid;
    logic [NUM_SEAM_ENGINES-1:0] store_req_ready;
    logic [NUM_SEAM_ENGINES-1:0][SEAM_STORE_ADDR_W-1:0] store_req_addr;
    logic [NUM_SEAM_ENGINES-1:0] store_rsp_valid;
    row_rsp_t [NUM_SEAM_ENGINES-1:0] store_rsp;

    // Route each read to its tile bank or to the seam store
    for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_route
      for (genvar t = 0; t < NUM_BANKS; t++) begin : g_want
        assign engine_bank_want[e][t] = seam_store_req_valid_i[e]
            && !seam_store_req_i[e].seam_store && (seam_store_req_i[e].tile == tile_t'(t));
      end
      assign store_req_valid[e] = seam_store_req_valid_i[e] && seam_store_req_i[e].seam_store;
      assign store_req_addr[e]  = {seam_store_req_i[e].merge_slot, seam_store_req_i[e].slot};
    end

    // Alternate the engines at a bank, keeping a request that waits until it is taken
    for (genvar t = 0; t < NUM_BANKS; t++) begin : g_bank_select
      logic engine;

      always_comb begin
        if (hold_q[t]) begin
          engine = held_engine_q[t];
        end else begin
          engine = engine_bank_want[1][t] && (!engine_bank_want[0][t] || !last_engine_q[t]);
        end
      end

      assign bank_seam_valid[t] = engine_bank_want[0][t] || engine_bank_want[1][t];
      assign bank_seam_engine[t] = engine;
      assign bank_seam_req[t] = '{
              slot: seam_store_req_i[engine].slot,
              word: seam_store_req_i[engine].word
          };

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          last_engine_q[t] <= 1'b0;
          hold_q[t] <= 1'b0;
          held_engine_q[t] <= 1'b0;
        end else begin
          hold_q[t] <= bank_seam_valid[t] && !bank_seam_ready[t];
          held_engine_q[t] <= engine;
          if (bank_seam_valid[t] && bank_seam_ready[t]) begin
            last_engine_q[t] <= engine;
          end
        end
      end
    end

    always_comb begin
      store_seam_req_ready_o = store_req_ready;
      for (int t = 0; t < NUM_BANKS; t++) begin
        if (bank_seam_valid[t] && bank_seam_ready[t]) begin
          store_seam_req_ready_o[bank_seam_engine[t]] = 1'b1;
        end
      end
    end

    psc_seam_store u_seam_store (
        .clk_i                         (clk_i),
        .rst_ni                        (rst_ni),
        .init_done_i                   (init_done_q),
        .sweep_addr_i                  (sweep_addr_q[SEAM_STORE_ADDR_W-1:0]),
        .scrub_en_i                    (csr_store_scrub_en_i),
        .scrub_tick_i                  (scrub_tick),
        .build_store_built_valid_i     (build_store_built_valid_i),
        .build_store_built_i           (build_store_built_i),
        .dec_store_xor_valid_i         (dec_store_xor_valid_i),
        .store_dec_xor_ready_o         (store_dec_xor_ready_o),
        .dec_store_xor_i               (dec_store_xor_i),
        .seam_store_req_valid_i        (store_req_valid),
        .store_seam_req_ready_o        (store_req_ready),
        .seam_store_req_addr_i         (store_req_addr),
        .store_seam_rsp_valid_o        (store_rsp_valid),
        .store_seam_rsp_o              (store_rsp),
        .store_unit_ecc_corrected_o    (store_unit_seam_ecc_corrected_o),
        .store_unit_ecc_uncorrectable_o(store_unit_seam_ecc_uncorrectable_o)
    );

    // Return each engine's responses in request order. Every source answers four cycles after
    // its grant and an engine sends one read per cycle, so at most one source answers it.
    always_comb begin
      store_seam_rsp_valid_o = store_rsp_valid;
      store_seam_rsp_o = store_rsp;
      for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
        for (int t = 0; t < NUM_BANKS; t++) begin
          if (bank_seam_rsp_valid[t] && (bank_seam_rsp_engine[t] == 1'(e))) begin
            store_seam_rsp_valid_o[e] = 1'b1;
            store_seam_rsp_o[e] = bank_seam_rsp[t];
          end
        end
      end
    end
  end else begin : g_no_seam
    // Variant B has no merges, so no crossing or seam read ever arrives
    assign bank_seam_valid = '0;
    assign bank_seam_engine = '0;
    assign bank_seam_req = '0;
    assign store_dec_xor_ready_o = '1;
    assign store_seam_req_ready_o = '0;
    assign store_seam_rsp_valid_o = '0;
    assign store_seam_rsp_o = '0;
    assign store_unit_seam_ecc_corrected_o = 1'b0;
    assign store_unit_seam_ecc_uncorrectable_o = 1'b0;

    logic unused_seam;
    assign unused_seam = ^{build_store_built_valid_i, build_store_built_i, dec_store_xor_valid_i,
                           dec_store_xor_i, seam_store_req_valid_i, seam_store_req_i,
                           bank_seam_ready, bank_seam_rsp_valid, bank_seam_rsp_engine,
                           bank_seam_rsp};
  end

  // Bank ECC events
  assign store_unit_ecc_corrected_o = bank_ecc_corrected;
  assign store_unit_ecc_uncorrectable_o = bank_ecc_uncorrectable;

endmodule
