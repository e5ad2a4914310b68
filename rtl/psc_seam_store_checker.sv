// Seam store checker

module psc_seam_store_checker
  import psc_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned PENDING     = 7,
    localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned AddrW       = SEAM_STORE_ADDR_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Ports
    input logic         [       NUM_TILES-1:0]            build_store_built_valid_i,
    input built_round_t [       NUM_TILES-1:0]            build_store_built_i,
    input logic         [       NUM_TILES-1:0]            dec_store_xor_valid_i,
    input logic         [       NUM_TILES-1:0]            store_dec_xor_ready_o,
    input seam_xor_t    [       NUM_TILES-1:0]            dec_store_xor_i,
    input logic         [NUM_SEAM_ENGINES-1:0]            seam_store_req_valid_i,
    input logic         [NUM_SEAM_ENGINES-1:0]            store_seam_req_ready_o,
    input logic         [NUM_SEAM_ENGINES-1:0][AddrW-1:0] seam_store_req_addr_i,
    input logic         [NUM_SEAM_ENGINES-1:0]            store_seam_rsp_valid_o,
    input logic                                           store_unit_ecc_corrected_o,
    input logic                                           store_unit_ecc_uncorrectable_o,

    // Grants
    input logic sweep_grant_s0,
    input logic [NUM_SEAM_ENGINES-1:0] read_grant_s0,
    input logic write_back_grant_s0,
    input logic cross_any_s0,
    input logic [AddrW-1:0] cross_addr_s0,
    input logic scrub_write_grant_s0,
    input logic scrub_read_grant_s0,

    // Crossings in flight and waiting claims
    input logic [PENDING-1:0] pending_valid,
    input logic [PENDING-1:0][AddrW-1:0] pending_addr,
    input logic [QueueCountW-1:0] queue_count_q,
    input logic [QueueCountW-1:0] cross_in_flight,
    input logic queue_push,
    input logic cross_s3,
    input logic cross_uncorrectable_s3,
    input logic [NUM_TILES-1:0] claim_pending_q,
    input logic claim_any,
    input logic claim_clear,
    input logic [AddrW-1:0] claim_word,
    input logic claim_write_q,
    input logic claim_write_clear_q,
    input logic [AddrW-1:0] claim_write_word_q,
    input logic claim_write_side_q,
    input logic [SEAM_STORE_WORDS-1:0] word_clear,
    input logic [SEAM_STORE_WORDS-1:0][1:0] word_set,
    input logic lookup_s1,
    input logic scrub_write_valid_q,
    input logic [AddrW-1:0] scrub_write_addr_q,
    input logic [AddrW-1:0] write_back_addr
);

  localparam int unsigned ReadLatency = 4;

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

  function automatic logic in_flight(input logic [AddrW-1:0] addr, input logic [PENDING-1:0] valid,
                                     input logic [PENDING-1:0][AddrW-1:0] pending);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < PENDING; p++) begin
      hit = hit || (valid[p] && (pending[p] == addr));
    end
    return hit;
  endfunction

  // Senders hold a request until it is taken
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    m_xor_stable :
    assume property (@(posedge clk_i) disable iff (checks_off)
      dec_store_xor_valid_i[t] && !store_dec_xor_ready_o[t] |=> dec_store_xor_valid_i[t]
          && $stable(
        dec_store_xor_i[t]
    ));

    // A tile builds one round per round period, so its claim is taken before the next one
    a_claim_taken :
    assert property (@(posedge clk_i) disable iff (checks_off)
      build_store_built_valid_i[t] && (build_store_built_i[t].tag.seam_phase != SEAM_NONE)
          |-> !claim_pending_q[t]);
  end

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
    m_read_stable :
    assume property (@(posedge clk_i) disable iff (checks_off)
      seam_store_req_valid_i[e] && !store_seam_req_ready_o[e] |=> seam_store_req_valid_i[e]
          && $stable(
        seam_store_req_addr_i[e]
    ));

    // A read sees every crossing taken before it
    a_read_after_crossings :
    assert property (@(posedge clk_i) disable iff (checks_off) read_grant_s0[e] |-> !in_flight(
        seam_store_req_addr_i[e], pending_valid, pending_addr
    ) && !claim_any);

    a_read_answered :
    assert property (@(posedge clk_i) disable iff (checks_off)
      read_grant_s0[e] |-> ##ReadLatency store_seam_rsp_valid_o[e]);
  end

  // One access per cycle
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {
        sweep_grant_s0,
        read_grant_s0,
        write_back_grant_s0,
        cross_any_s0,
        scrub_write_grant_s0,
        scrub_read_grant_s0
      }
  ));

  a_sweep_before_init :
  assert property (@(posedge clk_i) disable iff (checks_off) sweep_grant_s0 == !init_done_i);

  a_one_crossing :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(store_dec_xor_ready_o));

  a_ready_is_grant :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (store_dec_xor_ready_o != '0) == cross_any_s0);

  // Read-modify-write: one crossing per word at a time, never while a claim waits
  a_crossing_alone :
  assert property (@(posedge clk_i) disable iff (checks_off) cross_any_s0 |-> !in_flight(
      cross_addr_s0, pending_valid, pending_addr
  ) && !claim_any);

  // A merged round is built long before any window crosses into it, so a claim that starts a
  // new round never meets a crossing of the old one
  m_claim_quiet :
  assume property (@(posedge clk_i) disable iff (checks_off) claim_clear |-> !in_flight(
      claim_word, pending_valid, pending_addr
  ));

  // A claim is written one cycle late, in a cycle in which no access looks a word up
  a_claim_write_alone :
  assert property (@(posedge clk_i) disable iff (checks_off) claim_write_q |-> !lookup_s1);

  // The decoded claim write names exactly the registered word and side
  logic [SEAM_STORE_WORDS-1:0] expected_clear;
  logic [SEAM_STORE_WORDS-1:0][1:0] expected_set;

  always_comb begin
    expected_clear = '0;
    expected_set   = '0;
    if (claim_write_q) begin
      expected_clear[claim_write_word_q] = claim_write_clear_q;
      expected_set[claim_write_word_q]   = 2'(1 << claim_write_side_q);
    end
  end

  a_claim_write_decoded :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (word_clear == expected_clear) && (word_set == expected_set));

  // Every crossing reaches the write-back queue unless its word is uncorrectable
  a_crossing_queued :
  assert property (@(posedge clk_i) disable iff (checks_off)
    cross_s3 |-> queue_push || cross_uncorrectable_s3);

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    32'(queue_count_q) + 32'(cross_in_flight) <= QUEUE_DEPTH);

  // A crossing write-back cancels the scrub write-back of its word
  a_scrub_cancelled :
  assert property (@(posedge clk_i) disable iff (checks_off)
    write_back_grant_s0 && scrub_write_valid_q && (scrub_write_addr_q == write_back_addr)
        |=> !scrub_write_valid_q || $changed(
      scrub_write_addr_q
  ));

  a_event_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !(store_unit_ecc_corrected_o && store_unit_ecc_uncorrectable_o));

endmodule

bind psc_seam_store psc_seam_store_checker #(
    .QUEUE_DEPTH(QueueDepth),
    .PENDING(Pending)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .init_done_i(init_done_i),
    .build_store_built_valid_i(build_store_built_valid_i),
    .build_store_built_i(build_store_built_i),
    .dec_store_xor_valid_i(dec_store_xor_valid_i),
    .store_dec_xor_ready_o(store_dec_xor_ready_o),
    .dec_store_xor_i(dec_store_xor_i),
    .seam_store_req_valid_i(seam_store_req_valid_i),
    .store_seam_req_ready_o(store_seam_req_ready_o),
    .seam_store_req_addr_i(seam_store_req_addr_i),
    .store_seam_rsp_valid_o(store_seam_rsp_valid_o),
    .store_unit_ecc_corrected_o(store_unit_ecc_corrected_o),
    .store_unit_ecc_uncorrectable_o(store_unit_ecc_uncorrectable_o),
    .sweep_grant_s0(sweep_grant_s0),
    .read_grant_s0(read_grant_s0),
    .write_back_grant_s0(write_back_grant_s0),
    .cross_any_s0(cross_any_s0),
    .cross_addr_s0(cross_addr_s0),
    .scrub_write_grant_s0(scrub_write_grant_s0),
    .scrub_read_grant_s0(scrub_read_grant_s0),
    .pending_valid(pending_valid),
    .pending_addr(pending_addr),
    .queue_count_q(queue_count_q),
    .cross_in_flight(cross_in_flight),
    .queue_push(queue_push),
    .cross_s3(read_s3_q.valid && (read_s3_q.kind == KIND_CROSS)),
    .cross_uncorrectable_s3(read_s3_q.word_valid && decoded_uncorrectable_s3),
    .claim_pending_q(claim_pending_q),
    .claim_any(claim_any),
    .claim_clear(claim_clear),
    .claim_word(claim_word),
    .claim_write_q(claim_write_q),
    .claim_write_clear_q(claim_write_clear_q),
    .claim_write_word_q(claim_write_word_q),
    .claim_write_side_q(claim_write_side_q),
    .word_clear(word_clear),
    .word_set(word_set),
    .lookup_s1(access_s1_q.valid && (access_s1_q.kind inside {KIND_READ, KIND_CROSS})),
    .scrub_write_valid_q(scrub_write_valid_q),
    .scrub_write_addr_q(scrub_write_addr_q),
    .write_back_addr(queue_addr_q[queue_head_q])
);
