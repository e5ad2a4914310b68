// Rebuild port arbiter

module psc_sched_rebuild_arb
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tile window requests, held until granted
    input  logic         tile_arb_request_valid_i,
    input  rebuild_req_t tile_arb_request_i,
    output logic         arb_tile_grant_o,
    output logic         arb_tile_rebuilt_valid_o,

    // Seam window requests, held until granted
    input  logic         seam_arb_request_valid_i,
    input  rebuild_req_t seam_arb_request_i,
    output logic         arb_seam_grant_o,
    output logic         arb_seam_rebuilt_valid_o,

    // Builder's rebuild port, one request at a time
    output logic         sched_build_rebuild_valid_o,
    output rebuild_req_t sched_build_rebuild_o,
    input  logic         build_sched_rebuilt_valid_i,

    // Rebuild in flight for a seam window
    output logic arb_seam_busy_o
);

  logic busy_q;
  logic owner_seam_q;
  logic last_seam_q;
  logic request_q;
  rebuild_req_t request_word_q;
  logic pick_seam;
  logic grant;

  // Grant a free port, alternating when both sides wait
  assign pick_seam = seam_arb_request_valid_i && (!tile_arb_request_valid_i || !last_seam_q);
  assign grant = !busy_q && (tile_arb_request_valid_i || seam_arb_request_valid_i);

  assign arb_tile_grant_o = grant && !pick_seam;
  assign arb_seam_grant_o = grant && pick_seam;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      owner_seam_q <= 1'b0;
      last_seam_q <= 1'b0;
      request_q <= 1'b0;
    end else begin
      request_q <= grant;
      if (grant) begin
        busy_q <= 1'b1;
        owner_seam_q <= pick_seam;
        last_seam_q <= pick_seam;
      end else if (build_sched_rebuilt_valid_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      request_word_q <= pick_seam ? seam_arb_request_i : tile_arb_request_i;
    end
  end

  // Send the granted request in the next cycle and route the answer back to its side
  assign sched_build_rebuild_valid_o = request_q;
  assign sched_build_rebuild_o = request_word_q;
  assign arb_tile_rebuilt_valid_o = build_sched_rebuilt_valid_i && !owner_seam_q;
  assign arb_seam_rebuilt_valid_o = build_sched_rebuilt_valid_i && owner_seam_q;
  assign arb_seam_busy_o = busy_q && owner_seam_q;

endmodule
