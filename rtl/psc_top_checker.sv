// Top level checker

module psc_top_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_n,
    input logic init_done_q,

    // Streams
    input logic                syn_tready_o,
    input logic                cmd_tready_o,
    input logic                replay_tvalid_o,
    input logic                replay_tready_i,
    input logic [REPLAY_W-1:0] replay_tdata_o,
    input logic                res_tvalid_o,
    input logic                res_tready_i,
    input logic [RESULT_W-1:0] res_tdata_o,

    // Unit handshakes
    input logic         [NUM_TILES-1:0] job_valid,
    input logic         [NUM_TILES-1:0] dec_job_ready,
    input dec_job_t     [NUM_TILES-1:0] job,
    input logic         [NUM_TILES-1:0] commit_valid,
    input logic         [NUM_TILES-1:0] commit_ready,
    input commit_rec_t  [NUM_TILES-1:0] commit,
    input logic         [NUM_TILES-1:0] built_valid,
    input built_round_t [NUM_TILES-1:0] built,
    input logic                         raw_event_valid,
    input logic                         raw_event_ready,
    input raw_event_t                   raw_event,
    input logic                         window_end_valid,
    input logic                         window_end_ready,
    input window_end_t                  window_end,
    input logic         [NUM_TILES-1:0] peer_req_valid,
    input logic         [NUM_TILES-1:0] peer_req_ready,
    input peer_req_t    [NUM_TILES-1:0] peer_req,
    input logic         [NUM_TILES-1:0] peer_rsp_valid
);

  localparam int unsigned BankReadLatency = 4;

  // Owner word reads: held until taken, answered by the owner's bank a fixed time after the grant
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_peer
    assert property (@(posedge clk_i) disable iff (!rst_n)
      peer_req_valid[t] && !peer_req_ready[t] |=> peer_req_valid[t] && $stable(peer_req[t]));
    assert property (@(posedge clk_i) disable iff (!rst_n)
      peer_req_valid[t] |-> peer_req[t].tile != tile_t'(t));
    assert property (@(posedge clk_i) disable iff (!rst_n)
      peer_req_valid[t] && peer_req_ready[t] |-> ##BankReadLatency peer_rsp_valid[t]);
    assert property (@(posedge clk_i) disable iff (!rst_n)
      peer_rsp_valid[t] |-> $past(peer_req_valid[t] && peer_req_ready[t], BankReadLatency));
  end

  // Ports stay closed until the sweep ends
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !init_done_q |-> !syn_tready_o && !cmd_tready_o);
  assert property (@(posedge clk_i) disable iff (!rst_n)
    !init_done_q |-> !replay_tvalid_o && !res_tvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_n) $rose(init_done_q) |=> init_done_q);

  // Output streams hold their words until taken
  assert property (@(posedge clk_i) disable iff (!rst_n)
    replay_tvalid_o && !replay_tready_i |=> replay_tvalid_o && $stable(
      replay_tdata_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_n)
    res_tvalid_o && !res_tready_i |=> res_tvalid_o && $stable(
      res_tdata_o
  ));

  // Internal valid and ready pairs hold their payloads
  assert property (@(posedge clk_i) disable iff (!rst_n)
    raw_event_valid && !raw_event_ready |=> raw_event_valid && $stable(
      raw_event
  ));
  assert property (@(posedge clk_i) disable iff (!rst_n)
    window_end_valid && !window_end_ready |=> window_end_valid
                   && $stable(
      window_end
  ));

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    assert property (@(posedge clk_i) disable iff (!rst_n)
    job_valid[t] && !dec_job_ready[t] |=> job_valid[t] && $stable(
        job[t]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_n)
    commit_valid[t] && !commit_ready[t] |=> commit_valid[t]
                     && $stable(
        commit[t]
    ));

    // Jobs, commits and built rounds belong to their own tile
    assert property (@(posedge clk_i) disable iff (!rst_n)
    job_valid[t] |-> job[t].tile == tile_t'(t));
    assert property (@(posedge clk_i) disable iff (!rst_n)
    commit_valid[t] |-> commit[t].tile == tile_t'(t));
    assert property (@(posedge clk_i) disable iff (!rst_n)
    job_valid[t] |-> job[t].num_layers != '0
                     && job[t].num_layers <= LAYER_COUNT_W'(MAX_LAYERS)
                     && job[t].commit_layers != '0
                     && job[t].commit_layers <= job[t].num_layers);

    // Rounds of one tile are built in order
    round_t last_built_q;
    logic   built_seen_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        last_built_q <= '0;
        built_seen_q <= 1'b0;
      end else if (built_valid[t]) begin
        last_built_q <= built[t].round;
        built_seen_q <= 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_n)
    built_valid[t] && built_seen_q && !built[t].patch_start
                     |-> built[t].round == last_built_q + 1'b1);
  end

endmodule

// Binding into the top level
bind psc_top psc_top_checker u_checker (
    .clk_i(clk_i),
    .rst_n(rst_n),
    .init_done_q(init_done_q),
    .syn_tready_o(syn_tready_o),
    .cmd_tready_o(cmd_tready_o),
    .replay_tvalid_o(replay_tvalid_o),
    .replay_tready_i(replay_tready_i),
    .replay_tdata_o(replay_tdata_o),
    .res_tvalid_o(res_tvalid_o),
    .res_tready_i(res_tready_i),
    .res_tdata_o(res_tdata_o),
    .job_valid(job_valid),
    .dec_job_ready(dec_job_ready),
    .job(job),
    .commit_valid(commit_valid),
    .commit_ready(commit_ready),
    .commit(commit),
    .built_valid(built_valid),
    .built(built),
    .raw_event_valid(raw_event_valid),
    .raw_event_ready(raw_event_ready),
    .raw_event(raw_event),
    .window_end_valid(window_end_valid),
    .window_end_ready(window_end_ready),
    .window_end(window_end),
    .peer_req_valid(peer_req_valid),
    .peer_req_ready(peer_req_ready),
    .peer_req(peer_req),
    .peer_rsp_valid(peer_rsp_valid)
);
