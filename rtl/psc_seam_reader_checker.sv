// Seam row reader checker

module psc_seam_reader_checker
  import psc_pkg::*;
#(
    parameter  int unsigned OUTSTANDING = 8,
    parameter  int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned OutW        = $clog2(OUTSTANDING + 1),
    localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      job_start_i,
    input logic      idle_o,
    input logic      dec_reader_req_valid_i,
    input logic      reader_dec_req_ready_o,
    input row_req_t  dec_reader_req_i,
    input logic      reader_dec_rsp_valid_o,
    input logic      seam_store_req_valid_o,
    input logic      store_seam_req_ready_i,
    input seam_req_t seam_store_req_o,
    input logic      store_seam_rsp_valid_i,

    input logic [OutW-1:0] outstanding_q,
    input logic [QueueCountW-1:0] queue_count_q,
    input logic queue_pop,
    input logic head_built,
    input logic active_q,
    input logic word_response,
    input logic word_response_here
);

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

  // A new job starts only after every read of the last one came back
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off) job_start_i |-> idle_o);

  // The decoder has no read of the last job waiting for an answer either
  a_start_answered :
  assert property (@(posedge clk_i) disable iff (checks_off)
    job_start_i |-> (queue_count_q == '0) && !dec_reader_req_valid_i && !reader_dec_rsp_valid_o);

  // Store reads: held until taken, answered in order, at most eight in flight
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
    seam_store_req_valid_o && !store_seam_req_ready_i && !job_start_i |=> seam_store_req_valid_o
        && $stable(
      seam_store_req_o
  ));

  a_request_in_job :
  assert property (@(posedge clk_i) disable iff (checks_off)
    seam_store_req_valid_o |-> active_q);

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) outstanding_q <= OutW'(OUTSTANDING));

  a_no_stray_response :
  assert property (@(posedge clk_i) disable iff (checks_off)
    store_seam_rsp_valid_i |-> outstanding_q != '0);

  // A word read answers the layer being built
  a_word_response_layer :
  assert property (@(posedge clk_i) disable iff (checks_off)
    word_response |-> word_response_here);

  // Inner reads: every one is taken and answered once its layer is built
  m_inner_stable :
  assume property (@(posedge clk_i) disable iff (checks_off)
    dec_reader_req_valid_i && !reader_dec_req_ready_o |=> dec_reader_req_valid_i && $stable(
      dec_reader_req_i
  ));

  a_inner_room :
  assert property (@(posedge clk_i) disable iff (checks_off)
    queue_count_q <= QueueCountW'(QUEUE_DEPTH));

  a_answer_built :
  assert property (@(posedge clk_i) disable iff (checks_off) queue_pop |-> head_built);

  a_answer_follows :
  assert property (@(posedge clk_i) disable iff (checks_off) queue_pop |=> reader_dec_rsp_valid_o);

endmodule

bind psc_seam_reader psc_seam_reader_checker #(
    .OUTSTANDING(Outstanding),
    .QUEUE_DEPTH(QueueDepth)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .job_start_i(job_start_i),
    .idle_o(idle_o),
    .dec_reader_req_valid_i(dec_reader_req_valid_i),
    .reader_dec_req_ready_o(reader_dec_req_ready_o),
    .dec_reader_req_i(dec_reader_req_i),
    .reader_dec_rsp_valid_o(reader_dec_rsp_valid_o),
    .seam_store_req_valid_o(seam_store_req_valid_o),
    .store_seam_req_ready_i(store_seam_req_ready_i),
    .seam_store_req_o(seam_store_req_o),
    .store_seam_rsp_valid_i(store_seam_rsp_valid_i),
    .outstanding_q(outstanding_q),
    .queue_count_q(queue_count_q),
    .queue_pop(queue_pop),
    .head_built(built_q[head.layer]),
    .active_q(active_q),
    .word_response(word_arriving != '0),
    .word_response_here(response_tag.layer == build_layer_q[LAYER_W-1:0])
);
