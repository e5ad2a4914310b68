// Window store bank checker

module psc_win_store_checker
  import psc_pkg::*;
#(
    parameter int unsigned WRITE_BACK_DEPTH = 4,
    localparam int unsigned QueueCountW = $clog2(WRITE_BACK_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   init_done_i,
    input logic [BANK_ADDR_W-1:0] sweep_addr_i,
    input logic                   scrub_en_i,

    // Ports
    input logic                       link_store_write_valid_i,
    input logic                       store_link_write_ready_o,
    input logic     [BANK_ADDR_W-1:0] link_store_write_addr_i,
    input logic     [     WORD_W-1:0] link_store_write_data_i,
    input logic                       build_store_req_valid_i,
    input logic                       store_build_req_ready_o,
    input logic                       build_store_req_write_i,
    input logic     [BANK_ADDR_W-1:0] build_store_req_addr_i,
    input logic     [     WORD_W-1:0] build_store_req_wdata_i,
    input logic                       store_build_rsp_valid_o,
    input logic     [     WORD_W-1:0] store_build_rsp_data_o,
    input logic                       store_build_rsp_corrected_o,
    input logic                       store_build_rsp_uncorrectable_o,
    input logic                       dec_store_req_valid_i,
    input logic                       store_dec_req_ready_o,
    input row_req_t                   dec_store_req_i,
    input logic                       store_dec_rsp_valid_o,
    input row_rsp_t                   store_dec_rsp_o,
    input logic                       seam_store_req_valid_i,
    input logic                       store_seam_req_ready_o,
    input logic                       seam_store_req_engine_i,
    input row_req_t                   seam_store_req_i,
    input logic                       store_seam_rsp_valid_o,
    input logic                       store_seam_rsp_engine_o,
    input row_rsp_t                   store_seam_rsp_o,
    input logic                       store_unit_ecc_corrected_o,
    input logic                       store_unit_ecc_uncorrectable_o,

    // Grants
    input logic sweep_grant_s0,
    input logic link_grant_s0,
    input logic build_grant_s0,
    input logic dec_grant_s0,
    input logic seam_grant_s0,
    input logic write_back_grant_s0,
    input logic scrub_grant_s0,
    input logic [BANK_ADDR_W-1:0] scrub_addr_q,
    input logic write_back_waiting,

    // RAM access
    input logic                         access_valid_s1,
    input logic                         access_write_s1,
    input logic       [BANK_ADDR_W-1:0] access_addr_s1,
    input code_word_t                   access_code_s1,

    // Write-back queue
    input logic [QueueCountW-1:0] queue_count_q,
    input logic                   queue_push,
    input logic                   queue_pop
);

  localparam int unsigned ReadLatency = 4;

  // Expected read in flight
  typedef struct packed {
    logic build;
    logic decode;
    logic seam;
    logic engine;
    logic scrub;
    logic [BANK_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] data;
  } expect_t;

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

  logic link_write;
  logic build_access;
  logic build_read;
  logic build_write;
  logic dec_read;
  logic seam_read;
  logic functional_write;
  logic [BANK_ADDR_W-1:0] functional_addr;
  logic [BANK_ADDR_W-1:0] dec_addr;
  logic [BANK_ADDR_W-1:0] seam_addr;
  logic any_grant;
  logic any_grant_q;
  logic write_back_s1_q;

  assign link_write = link_store_write_valid_i && store_link_write_ready_o;
  assign build_access = build_store_req_valid_i && store_build_req_ready_o;
  assign build_read = build_access && !build_store_req_write_i;
  assign build_write = build_access && build_store_req_write_i;
  assign dec_read = dec_store_req_valid_i && store_dec_req_ready_o;
  assign seam_read = seam_store_req_valid_i && store_seam_req_ready_o;
  assign functional_write = link_write || build_write;
  assign functional_addr = link_write ? link_store_write_addr_i : build_store_req_addr_i;
  assign dec_addr = bank_addr(RING_DET, dec_store_req_i.slot, dec_store_req_i.word);
  assign seam_addr = bank_addr(RING_DET, seam_store_req_i.slot, seam_store_req_i.word);
  assign any_grant = sweep_grant_s0 || link_grant_s0 || build_grant_s0 || dec_grant_s0
      || seam_grant_s0 || write_back_grant_s0 || scrub_grant_s0;

  // Senders hold a request until it is taken
  m_link_stable :
  assume property (@(posedge clk_i) disable iff (checks_off)
    link_store_write_valid_i && !store_link_write_ready_o |=> link_store_write_valid_i
        && $stable(
      link_store_write_addr_i
  ) && $stable(
      link_store_write_data_i
  ));

  m_build_stable :
  assume property (@(posedge clk_i) disable iff (checks_off)
    build_store_req_valid_i && !store_build_req_ready_o |=> build_store_req_valid_i
        && $stable(
      build_store_req_write_i
  ) && $stable(
      build_store_req_addr_i
  ) && $stable(
      build_store_req_wdata_i
  ));

  m_dec_stable :
  assume property (@(posedge clk_i) disable iff (checks_off)
    dec_store_req_valid_i && !store_dec_req_ready_o |=> dec_store_req_valid_i
        && $stable(
      dec_store_req_i
  ));

  m_seam_stable :
  assume property (@(posedge clk_i) disable iff (checks_off)
    seam_store_req_valid_i && !store_seam_req_ready_o |=> seam_store_req_valid_i
        && $stable(
      seam_store_req_i
  ) && $stable(
      seam_store_req_engine_i
  ));

  // Ports open only after the sweep
  a_idle_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !init_done_i |-> !store_link_write_ready_o && !store_build_req_ready_o
        && !store_dec_req_ready_o && !store_seam_req_ready_o && !scrub_grant_s0
        && !write_back_grant_s0);

  a_init_done_stays :
  assert property (@(posedge clk_i) disable iff (checks_off) init_done_i |=> init_done_i);

  a_sweep_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off) sweep_grant_s0 == !init_done_i);

  // One grant per cycle in fixed priority
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {
        sweep_grant_s0,
        link_grant_s0,
        build_grant_s0,
        dec_grant_s0,
        seam_grant_s0,
        write_back_grant_s0,
        scrub_grant_s0
      }
  ));

  a_link_taken :
  assert property (@(posedge clk_i) disable iff (checks_off)
    link_store_write_valid_i && init_done_i |-> link_grant_s0 && store_link_write_ready_o);

  a_link_grant_is_handshake :
  assert property (@(posedge clk_i) disable iff (checks_off) link_grant_s0 == link_write);

  a_build_grant_is_handshake :
  assert property (@(posedge clk_i) disable iff (checks_off) build_grant_s0 == build_access);

  a_dec_grant_is_handshake :
  assert property (@(posedge clk_i) disable iff (checks_off) dec_grant_s0 == dec_read);

  a_build_after_link :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_build_req_ready_o |-> !link_store_write_valid_i);

  a_build_taken :
  assert property (@(posedge clk_i) disable iff (checks_off)
    init_done_i && !link_store_write_valid_i |-> store_build_req_ready_o);

  a_dec_after_build :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_dec_req_ready_o |-> !link_store_write_valid_i && !build_store_req_valid_i);

  a_dec_taken :
  assert property (@(posedge clk_i) disable iff (checks_off)
    init_done_i && !link_store_write_valid_i && !build_store_req_valid_i
        |-> store_dec_req_ready_o);

  a_seam_grant_is_handshake :
  assert property (@(posedge clk_i) disable iff (checks_off) seam_grant_s0 == seam_read);

  a_seam_after_dec :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_seam_req_ready_o |-> !link_store_write_valid_i && !build_store_req_valid_i
        && !dec_store_req_valid_i);

  a_seam_taken :
  assert property (@(posedge clk_i) disable iff (checks_off)
    init_done_i && !link_store_write_valid_i && !build_store_req_valid_i
        && !dec_store_req_valid_i |-> store_seam_req_ready_o);

  a_write_back_after_ports :
  assert property (@(posedge clk_i) disable iff (checks_off)
    write_back_grant_s0 |-> !link_store_write_valid_i && !build_store_req_valid_i
        && !dec_store_req_valid_i && !seam_store_req_valid_i);

  a_scrub_last :
  assert property (@(posedge clk_i) disable iff (checks_off)
    scrub_grant_s0 |-> !link_store_write_valid_i && !build_store_req_valid_i
        && !dec_store_req_valid_i && !seam_store_req_valid_i && queue_count_q == '0
        && scrub_en_i);

  // Every grant reaches the RAM in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_grant_q <= 1'b0;
      write_back_s1_q <= 1'b0;
    end else begin
      any_grant_q <= any_grant;
      write_back_s1_q <= write_back_grant_s0;
    end
  end

  a_access_follows_grant :
  assert property (@(posedge clk_i) disable iff (checks_off) access_valid_s1 == any_grant_q);

  // Keep a shadow copy of the bank
  logic [WORD_W-1:0] shadow_q[BANK_WORDS];
  logic [WORD_W-1:0] shadow_read;
  logic [BANK_ADDR_W-1:0] read_addr;

  always_ff @(posedge clk_i) begin
    if (sweep_grant_s0) begin
      shadow_q[sweep_addr_i] <= '0;
    end else if (link_write) begin
      shadow_q[link_store_write_addr_i] <= link_store_write_data_i;
    end else if (build_write) begin
      shadow_q[build_store_req_addr_i] <= build_store_req_wdata_i;
    end
  end

  always_comb begin
    read_addr = scrub_addr_q;
    if (build_read) begin
      read_addr = build_store_req_addr_i;
    end else if (dec_read) begin
      read_addr = dec_addr;
    end else if (seam_read) begin
      read_addr = seam_addr;
    end
  end

  assign shadow_read = shadow_q[read_addr];

  // Expect each read exactly four cycles after its grant
  expect_t [ReadLatency:1] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[1] <= '{
          build: build_read,
          decode: dec_read,
          seam: seam_read,
          engine: seam_store_req_engine_i,
          scrub: scrub_grant_s0,
          addr: read_addr,
          data: shadow_read
      };
      for (int k = 2; k <= ReadLatency; k++) begin
        expect_q[k] <= expect_q[k-1];
      end
    end
  end

  a_build_rsp_exact :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_build_rsp_valid_o == expect_q[ReadLatency].build);

  a_dec_rsp_exact :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_dec_rsp_valid_o == expect_q[ReadLatency].decode);

  a_seam_rsp_exact :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_seam_rsp_valid_o == expect_q[ReadLatency].seam);

  a_seam_rsp_engine :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_seam_rsp_valid_o |-> store_seam_rsp_engine_o == expect_q[ReadLatency].engine);

  a_seam_rsp_data :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_seam_rsp_valid_o && !store_seam_rsp_o.uncorrectable
        |-> store_seam_rsp_o.data == expect_q[ReadLatency].data);

  a_build_rsp_data :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_build_rsp_valid_o && !store_build_rsp_uncorrectable_o
        |-> store_build_rsp_data_o == expect_q[ReadLatency].data);

  a_dec_rsp_data :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_dec_rsp_valid_o && !store_dec_rsp_o.uncorrectable
        |-> store_dec_rsp_o.data == expect_q[ReadLatency].data);

  a_build_rsp_flags :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_build_rsp_valid_o |-> !(store_build_rsp_corrected_o
        && store_build_rsp_uncorrectable_o));

  // Report events with the read that found them
  logic event_valid;

  assign event_valid = store_unit_ecc_corrected_o || store_unit_ecc_uncorrectable_o;

  a_event_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !(store_unit_ecc_corrected_o && store_unit_ecc_uncorrectable_o));

  a_event_with_read :
  assert property (@(posedge clk_i) disable iff (checks_off)
    event_valid |-> expect_q[ReadLatency].build || expect_q[ReadLatency].decode
        || expect_q[ReadLatency].seam || expect_q[ReadLatency].scrub);

  a_event_flags_match :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_build_rsp_valid_o |-> store_build_rsp_corrected_o == store_unit_ecc_corrected_o
        && store_build_rsp_uncorrectable_o == store_unit_ecc_uncorrectable_o);

  // Track functional writes that overtake a scrub read
  logic [BANK_WORDS-1:0] overtaken_q;
  logic [BANK_WORDS-1:0] write_back_due_q;
  logic scrub_corrected;

  assign scrub_corrected = store_unit_ecc_corrected_o && expect_q[ReadLatency].scrub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overtaken_q <= '0;
      write_back_due_q <= '0;
    end else begin
      if (scrub_grant_s0) begin
        overtaken_q[scrub_addr_q] <= 1'b0;
      end
      if (scrub_corrected && !overtaken_q[expect_q[ReadLatency].addr]) begin
        write_back_due_q[expect_q[ReadLatency].addr] <= 1'b1;
      end
      if (access_valid_s1 && write_back_s1_q) begin
        write_back_due_q[access_addr_s1] <= 1'b0;
      end
      if (functional_write) begin
        overtaken_q[functional_addr] <= 1'b1;
        write_back_due_q[functional_addr] <= 1'b0;
      end
    end
  end

  a_write_back_not_overtaken :
  assert property (@(posedge clk_i) disable iff (checks_off)
    access_valid_s1 && write_back_s1_q |-> !overtaken_q[access_addr_s1]);

  a_write_back_due :
  assert property (@(posedge clk_i) disable iff (checks_off)
    access_valid_s1 && write_back_s1_q |-> write_back_due_q[access_addr_s1]);

  a_write_back_current :
  assert property (@(posedge clk_i) disable iff (checks_off)
    access_valid_s1 && write_back_s1_q
        |-> access_write_s1 && access_code_s1[WORD_W-1:0] == shadow_q[access_addr_s1]);

  // Write only code words
  logic [WORD_W-1:0] access_data_s1;
  logic access_corrected_s1;
  logic access_uncorrectable_s1;

  psc_secded_dec u_write_check (
      .code_i         (access_code_s1),
      .data_o         (access_data_s1),
      .corrected_o    (access_corrected_s1),
      .uncorrectable_o(access_uncorrectable_s1)
  );

  a_write_code_word :
  assert property (@(posedge clk_i) disable iff (checks_off)
    access_valid_s1 && access_write_s1 |-> !access_corrected_s1 && !access_uncorrectable_s1
        && access_data_s1 == access_code_s1[WORD_W-1:0]);

  // Write-back queue accounting
  logic [QueueCountW-1:0] scrub_in_flight;

  assign scrub_in_flight = QueueCountW'(expect_q[1].scrub) + QueueCountW'(expect_q[2].scrub)
      + QueueCountW'(expect_q[3].scrub);

  a_write_back_first :
  assert property (@(posedge clk_i) disable iff (checks_off)
    write_back_waiting && init_done_i && !link_store_write_valid_i
        && !build_store_req_valid_i && !dec_store_req_valid_i && !seam_store_req_valid_i
        |-> write_back_grant_s0);

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (checks_off)
    32'(queue_count_q) + 32'(scrub_in_flight) <= WRITE_BACK_DEPTH);

  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (checks_off)
    queue_push && !queue_pop |-> queue_count_q < QueueCountW'(WRITE_BACK_DEPTH));

  a_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (checks_off) queue_pop |-> queue_count_q != '0);

  a_write_back_only_queued :
  assert property (@(posedge clk_i) disable iff (checks_off)
    write_back_grant_s0 |-> queue_count_q != '0);

endmodule

bind psc_store_bank psc_win_store_checker #(
    .WRITE_BACK_DEPTH(WriteBackDepth)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_done_i(init_done_i),
    .sweep_addr_i(sweep_addr_i),
    .scrub_en_i(scrub_en_i),
    .link_store_write_valid_i(link_store_write_valid_i),
    .store_link_write_ready_o(store_link_write_ready_o),
    .link_store_write_addr_i(link_store_write_addr_i),
    .link_store_write_data_i(link_store_write_data_i),
    .build_store_req_valid_i(build_store_req_valid_i),
    .store_build_req_ready_o(store_build_req_ready_o),
    .build_store_req_write_i(build_store_req_write_i),
    .build_store_req_addr_i(build_store_req_addr_i),
    .build_store_req_wdata_i(build_store_req_wdata_i),
    .store_build_rsp_valid_o(store_build_rsp_valid_o),
    .store_build_rsp_data_o(store_build_rsp_data_o),
    .store_build_rsp_corrected_o(store_build_rsp_corrected_o),
    .store_build_rsp_uncorrectable_o(store_build_rsp_uncorrectable_o),
    .dec_store_req_valid_i(dec_store_req_valid_i),
    .store_dec_req_ready_o(store_dec_req_ready_o),
    .dec_store_req_i(dec_store_req_i),
    .store_dec_rsp_valid_o(store_dec_rsp_valid_o),
    .store_dec_rsp_o(store_dec_rsp_o),
    .seam_store_req_valid_i(seam_store_req_valid_i),
    .store_seam_req_ready_o(store_seam_req_ready_o),
    .seam_store_req_engine_i(seam_store_req_engine_i),
    .seam_store_req_i(seam_store_req_i),
    .store_seam_rsp_valid_o(store_seam_rsp_valid_o),
    .store_seam_rsp_engine_o(store_seam_rsp_engine_o),
    .store_seam_rsp_o(store_seam_rsp_o),
    .store_unit_ecc_corrected_o(store_unit_ecc_corrected_o),
    .store_unit_ecc_uncorrectable_o(store_unit_ecc_uncorrectable_o),
    .sweep_grant_s0(sweep_grant_s0),
    .link_grant_s0(link_grant_s0),
    .build_grant_s0(build_grant_s0),
    .dec_grant_s0(dec_grant_s0),
    .seam_grant_s0(seam_grant_s0),
    .write_back_grant_s0(write_back_grant_s0),
    .scrub_grant_s0(scrub_grant_s0),
    .scrub_addr_q(scrub_addr_q),
    .write_back_waiting(write_back_waiting),
    .access_valid_s1(access_s1_q.valid),
    .access_write_s1(access_s1_q.write),
    .access_addr_s1(access_s1_q.addr),
    .access_code_s1(access_code_s1),
    .queue_count_q(queue_count_q),
    .queue_push(queue_push),
    .queue_pop(queue_pop)
);
