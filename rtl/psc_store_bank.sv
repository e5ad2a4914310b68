// Window store bank

module psc_store_bank
  import psc_pkg::*;
#(
    localparam int unsigned RequesterW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Sweep and scrub timing, shared by the banks
    input logic                   init_done_i,
    input logic [BANK_ADDR_W-1:0] sweep_addr_i,
    input logic                   scrub_en_i,
    input logic                   scrub_tick_i,

    // Raw log writes
    input  logic                   link_store_write_valid_i,
    output logic                   store_link_write_ready_o,
    input  logic [BANK_ADDR_W-1:0] link_store_write_addr_i,
    input  logic [     WORD_W-1:0] link_store_write_data_i,

    // Builder accesses
    input  logic                   build_store_req_valid_i,
    output logic                   store_build_req_ready_o,
    input  logic                   build_store_req_write_i,
    input  logic [BANK_ADDR_W-1:0] build_store_req_addr_i,
    input  logic [     WORD_W-1:0] build_store_req_wdata_i,
    output logic                   store_build_rsp_valid_o,
    output logic [     WORD_W-1:0] store_build_rsp_data_o,
    output logic                   store_build_rsp_corrected_o,
    output logic                   store_build_rsp_uncorrectable_o,

    // Detector row reads
    input  logic     dec_store_req_valid_i,
    output logic     store_dec_req_ready_o,
    input  row_req_t dec_store_req_i,
    output logic     store_dec_rsp_valid_o,
    output row_rsp_t store_dec_rsp_o,

    // Detector row reads of the seam decoders, tagged with the engine
    input  logic     seam_store_req_valid_i,
    output logic     store_seam_req_ready_o,
    input  logic     seam_store_req_engine_i,
    input  row_req_t seam_store_req_i,
    output logic     store_seam_rsp_valid_o,
    output logic     store_seam_rsp_engine_o,
    output row_rsp_t store_seam_rsp_o,

    // ECC events
    output logic store_unit_ecc_corrected_o,
    output logic store_unit_ecc_uncorrectable_o
);

  // Hold every scrub read of the three stages in flight, at a power of two for the pointer wrap
  localparam int unsigned WriteBackDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(WriteBackDepth);
  localparam int unsigned QueueCountW = $clog2(WriteBackDepth + 1);

  typedef enum logic [RequesterW-1:0] {
    REQUESTER_BUILD  = 2'd0,
    REQUESTER_DECODE = 2'd1,
    REQUESTER_SCRUB  = 2'd2,
    REQUESTER_SEAM   = 2'd3
  } requester_e;

  // Access in the RAM cycle
  typedef struct packed {
    logic valid;
    logic write;
    requester_e requester;
    logic engine;
    logic [BANK_ADDR_W-1:0] addr;
  } access_t;

  // Read on its way to the response
  typedef struct packed {
    logic valid;
    requester_e requester;
    logic engine;
    logic cancel;
    logic [BANK_ADDR_W-1:0] addr;
  } read_t;

  logic sweep_grant_s0;
  logic link_grant_s0;
  logic build_grant_s0;
  logic dec_grant_s0;
  logic seam_grant_s0;
  logic write_back_grant_s0;
  logic scrub_grant_s0;
  logic any_grant_s0;
  logic functional_busy_s0;
  logic functional_write_s0;
  logic [BANK_ADDR_W-1:0] functional_addr_s0;
  logic write_load_s0;
  access_t access_s0;
  logic [WORD_W-1:0] write_data_s0;

  access_t access_s1_q;
  logic [WORD_W-1:0] access_data_s1_q;
  code_word_t access_code_s1;
  code_word_t ram_rdata_s2;
  read_t read_s2_q;
  read_t read_s3_q;
  code_word_t code_s3_q;

  logic [WORD_W-1:0] decoded_data_s3;
  logic decoded_corrected_s3;
  logic decoded_uncorrectable_s3;
  logic clean_correction_s3;
  logic match_s1;
  logic match_s2;
  logic match_s3;

  logic build_rsp_valid_s4_q;
  logic dec_rsp_valid_s4_q;
  logic seam_rsp_valid_s4_q;
  logic seam_rsp_engine_s4_q;
  logic [WORD_W-1:0] rsp_data_s4_q;
  logic ecc_corrected_s4_q;
  logic ecc_uncorrectable_s4_q;

  logic [WriteBackDepth-1:0] queue_cancel_q;
  logic [WriteBackDepth-1:0][BANK_ADDR_W-1:0] queue_addr_q;
  logic [WriteBackDepth-1:0][WORD_W-1:0] queue_data_q;
  logic [WriteBackDepth-1:0] queue_occupied;
  logic [WriteBackDepth-1:0] queue_match;
  logic [QueuePtrW-1:0] queue_head_q;
  logic [QueuePtrW-1:0] queue_tail_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic [QueueCountW-1:0] queue_count_up;
  logic [QueueCountW-1:0] queue_count_down;
  logic [QueueCountW-1:0] queue_count_next;
  logic queue_push;
  logic queue_pop;
  logic queue_drop;
  logic write_back_waiting;

  logic scrub_due_q;
  logic [BANK_ADDR_W-1:0] scrub_addr_q;
  logic scrub_read_s1;
  logic scrub_read_s2;
  logic scrub_read_s3;

  // Grant one access in fixed priority
  assign functional_busy_s0 = link_store_write_valid_i || build_store_req_valid_i
      || dec_store_req_valid_i || seam_store_req_valid_i;
  assign write_back_waiting = (queue_count_q != '0) && !queue_cancel_q[queue_head_q];
  assign scrub_read_s1 = access_s1_q.valid && !access_s1_q.write
      && (access_s1_q.requester == REQUESTER_SCRUB);
  assign scrub_read_s2 = read_s2_q.valid && (read_s2_q.requester == REQUESTER_SCRUB);
  assign scrub_read_s3 = read_s3_q.valid && (read_s3_q.requester == REQUESTER_SCRUB);


  assign sweep_grant_s0 = !init_done_i;
  assign link_grant_s0 = init_done_i && link_store_write_valid_i;
  assign build_grant_s0 = init_done_i && !link_store_write_valid_i && build_store_req_valid_i;
  assign dec_grant_s0 = init_done_i && !link_store_write_valid_i && !build_store_req_valid_i
      && dec_store_req_valid_i;
  assign seam_grant_s0 = init_done_i && !link_store_write_valid_i && !build_store_req_valid_i
      && !dec_store_req_valid_i && seam_store_req_valid_i;
  assign write_back_grant_s0 = init_done_i && !functional_busy_s0 && write_back_waiting;

  // Start a scrub read only on an empty queue, which then has room for every read in flight
  assign scrub_grant_s0 = init_done_i && !functional_busy_s0 && (queue_count_q == '0)
      && scrub_en_i && scrub_due_q;
  assign any_grant_s0 = sweep_grant_s0 || link_grant_s0 || build_grant_s0 || dec_grant_s0
      || seam_grant_s0 || write_back_grant_s0 || scrub_grant_s0;

  assign store_link_write_ready_o = init_done_i;
  assign store_build_req_ready_o = init_done_i && !link_store_write_valid_i;
  assign store_dec_req_ready_o = init_done_i && !link_store_write_valid_i
      && !build_store_req_valid_i;
  assign store_seam_req_ready_o = init_done_i && !link_store_write_valid_i
      && !build_store_req_valid_i && !dec_store_req_valid_i;

  // Select the granted address and kind
  always_comb begin
    access_s0 = '{
        valid: any_grant_s0,
        write: 1'b1,
        requester: REQUESTER_SCRUB,
        engine: 1'b0,
        addr: sweep_addr_i
    };
    if (link_grant_s0) begin
      access_s0.addr = link_store_write_addr_i;
    end else if (build_grant_s0) begin
      access_s0.write = build_store_req_write_i;
      access_s0.requester = REQUESTER_BUILD;
      access_s0.addr = build_store_req_addr_i;
    end else if (dec_grant_s0) begin
      access_s0.write = 1'b0;
      access_s0.requester = REQUESTER_DECODE;
      access_s0.addr = bank_addr(RING_DET, dec_store_req_i.slot, dec_store_req_i.word);
    end else if (seam_grant_s0) begin
      access_s0.write = 1'b0;
      access_s0.requester = REQUESTER_SEAM;
      access_s0.engine = seam_store_req_engine_i;
      access_s0.addr = bank_addr(RING_DET, seam_store_req_i.slot, seam_store_req_i.word);
    end else if (write_back_grant_s0) begin
      access_s0.addr = queue_addr_q[queue_head_q];
    end else if (scrub_grant_s0) begin
      access_s0.write = 1'b0;
      access_s0.addr  = scrub_addr_q;
    end
  end

  // Select the write data by the requests rather than the grants
  // A builder request settles late in stage 0, so it selects and loads the data ahead of the
  // arbitration. Data loaded for a read or by a request that is not granted is never written.
  always_comb begin
    if (!init_done_i) begin
      write_data_s0 = '0;
    end else if (link_store_write_valid_i) begin
      write_data_s0 = link_store_write_data_i;
    end else if (build_store_req_valid_i) begin
      write_data_s0 = build_store_req_wdata_i;
    end else begin
      write_data_s0 = queue_data_q[queue_head_q];
    end
  end

  assign write_load_s0 = !init_done_i || link_store_write_valid_i || build_store_req_valid_i
      || write_back_waiting;

  // Find scrub reads that a functional write overtakes
  // Such a write reaches the RAM after the scrub read, so the corrected old word is stale.
  assign functional_write_s0 = link_grant_s0 || (build_grant_s0 && build_store_req_write_i);
  assign functional_addr_s0 = link_grant_s0 ? link_store_write_addr_i : build_store_req_addr_i;

  assign match_s1 = functional_write_s0 && scrub_read_s1
      && (access_s1_q.addr == functional_addr_s0);
  assign match_s2 = functional_write_s0 && scrub_read_s2 && (read_s2_q.addr == functional_addr_s0);
  assign match_s3 = functional_write_s0 && scrub_read_s3 && (read_s3_q.addr == functional_addr_s0);

  for (genvar e = 0; e < WriteBackDepth; e++) begin : g_queue_match
    localparam logic [QueuePtrW-1:0] Entry = QueuePtrW'(e);
    logic [QueuePtrW-1:0] offset;

    // Count from the head, which works because the depth is a power of two
    assign offset = Entry - queue_head_q;
    assign queue_occupied[e] = QueueCountW'(offset) < queue_count_q;
    assign queue_match[e] = functional_write_s0 && queue_occupied[e]
        && (queue_addr_q[e] == functional_addr_s0);
  end

  // Register the access for the RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_s1_q <= '0;
    end else begin
      access_s1_q <= access_s0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load_s0) begin
      access_data_s1_q <= write_data_s0;
    end
  end

  // Encode the write data in the RAM cycle, behind the access register
  psc_secded_enc u_encoder (
      .data_i(access_data_s1_q),
      .code_o(access_code_s1)
  );

  psc_ram_sp #(
      .DEPTH(BANK_WORDS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (access_s1_q.valid),
      .we_i   (access_s1_q.write),
      .addr_i (access_s1_q.addr),
      .wdata_i(access_code_s1),
      .rdata_o(ram_rdata_s2)
  );

  // Follow reads through the RAM and the output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_s2_q <= '0;
      read_s3_q <= '0;
    end else begin
      read_s2_q <= '{
          valid: access_s1_q.valid && !access_s1_q.write,
          requester: access_s1_q.requester,
          engine: access_s1_q.engine,
          cancel: match_s1,
          addr: access_s1_q.addr
      };
      read_s3_q <= '{
          valid: read_s2_q.valid,
          requester: read_s2_q.requester,
          engine: read_s2_q.engine,
          cancel: read_s2_q.cancel || match_s2,
          addr: read_s2_q.addr
      };
    end
  end

  // Register the code word before correction, for the macro's output delay
  always_ff @(posedge clk_i) begin
    if (read_s2_q.valid) begin
      code_s3_q <= ram_rdata_s2;
    end
  end

  psc_secded_dec u_decoder (
      .code_i         (code_s3_q),
      .data_o         (decoded_data_s3),
      .corrected_o    (decoded_corrected_s3),
      .uncorrectable_o(decoded_uncorrectable_s3)
  );

  assign clean_correction_s3 = decoded_corrected_s3 && !decoded_uncorrectable_s3;

  // Register responses and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_rsp_valid_s4_q <= 1'b0;
      dec_rsp_valid_s4_q <= 1'b0;
      seam_rsp_valid_s4_q <= 1'b0;
      seam_rsp_engine_s4_q <= 1'b0;
      ecc_corrected_s4_q <= 1'b0;
      ecc_uncorrectable_s4_q <= 1'b0;
    end else begin
      build_rsp_valid_s4_q <= read_s3_q.valid && (read_s3_q.requester == REQUESTER_BUILD);
      dec_rsp_valid_s4_q <= read_s3_q.valid && (read_s3_q.requester == REQUESTER_DECODE);
      seam_rsp_valid_s4_q <= read_s3_q.valid && (read_s3_q.requester == REQUESTER_SEAM);
      seam_rsp_engine_s4_q <= read_s3_q.engine;
      ecc_corrected_s4_q <= read_s3_q.valid && clean_correction_s3;
      ecc_uncorrectable_s4_q <= read_s3_q.valid && decoded_uncorrectable_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_s3_q.valid) begin
      rsp_data_s4_q <= decoded_data_s3;
    end
  end

  assign store_build_rsp_valid_o = build_rsp_valid_s4_q;
  assign store_build_rsp_data_o = rsp_data_s4_q;
  assign store_build_rsp_corrected_o = ecc_corrected_s4_q;
  assign store_build_rsp_uncorrectable_o = ecc_uncorrectable_s4_q;
  assign store_dec_rsp_valid_o = dec_rsp_valid_s4_q;
  assign store_dec_rsp_o = '{uncorrectable: ecc_uncorrectable_s4_q, data: rsp_data_s4_q};
  assign store_seam_rsp_valid_o = seam_rsp_valid_s4_q;
  assign store_seam_rsp_engine_o = seam_rsp_engine_s4_q;
  assign store_seam_rsp_o = '{uncorrectable: ecc_uncorrectable_s4_q, data: rsp_data_s4_q};
  assign store_unit_ecc_corrected_o = ecc_corrected_s4_q;
  assign store_unit_ecc_uncorrectable_o = ecc_uncorrectable_s4_q;

  // Queue a corrected scrub word unless a write overtook its read
  assign queue_push = scrub_read_s3 && clean_correction_s3 && !read_s3_q.cancel && !match_s3;
  assign queue_drop = (queue_count_q != '0) && queue_cancel_q[queue_head_q];
  assign queue_pop = write_back_grant_s0 || queue_drop;

  // Step the count by selecting among its neighbours, which the push and pop settle late in the
  // cycle, rather than adding them
  assign queue_count_up = queue_count_q + QueueCountW'(1);
  assign queue_count_down = queue_count_q - QueueCountW'(1);

  always_comb begin
    if (queue_push && !queue_pop) begin
      queue_count_next = queue_count_up;
    end else if (queue_pop && !queue_push) begin
      queue_count_next = queue_count_down;
    end else begin
      queue_count_next = queue_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= (queue_tail_q == QueuePtrW'(WriteBackDepth - 1)) ? '0 : queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= (queue_head_q == QueuePtrW'(WriteBackDepth - 1)) ? '0 : queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_next;
    end
  end

  // Store pushed entries and mark overtaken ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_cancel_q <= '0;
    end else begin
      for (int e = 0; e < WriteBackDepth; e++) begin
        if (queue_push && (queue_tail_q == QueuePtrW'(e))) begin
          queue_cancel_q[e] <= 1'b0;
        end else if (queue_match[e]) begin
          queue_cancel_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_addr_q[queue_tail_q] <= read_s3_q.addr;
      queue_data_q[queue_tail_q] <= decoded_data_s3;
    end
  end

  // Make a scrub read due at each tick and walk the bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_due_q  <= 1'b0;
      scrub_addr_q <= '0;
    end else begin
      scrub_due_q <= init_done_i && scrub_en_i && ((scrub_due_q && !scrub_grant_s0)
                                                   || scrub_tick_i);
      if (scrub_grant_s0) begin
        scrub_addr_q <= scrub_addr_q + 1'b1;
      end
    end
  end

endmodule
