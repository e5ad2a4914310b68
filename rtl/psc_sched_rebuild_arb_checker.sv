// Rebuild port arbiter checker

module psc_sched_rebuild_arb_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         tile_arb_request_valid_i,
    input rebuild_req_t tile_arb_request_i,
    input logic         arb_tile_grant_o,
    input logic         arb_tile_rebuilt_valid_o,
    input logic         seam_arb_request_valid_i,
    input logic         arb_seam_grant_o,
    input logic         arb_seam_rebuilt_valid_o,
    input logic         sched_build_rebuild_valid_o,
    input logic         build_sched_rebuilt_valid_i
);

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

  // Count the requests granted and the answers routed back
  logic [1:0] open_q;
  logic [1:0] tile_open_q;
  logic [1:0] seam_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      tile_open_q <= '0;
      seam_open_q <= '0;
    end else begin
      open_q <= open_q + 2'(sched_build_rebuild_valid_o) - 2'(build_sched_rebuilt_valid_i);
      tile_open_q <= tile_open_q + 2'(arb_tile_grant_o) - 2'(arb_tile_rebuilt_valid_o);
      seam_open_q <= seam_open_q + 2'(arb_seam_grant_o) - 2'(arb_seam_rebuilt_valid_o);
    end
  end

  // No request is lost: the tile side holds its request until granted, and every grant reaches
  // the builder once and gets its own answer back. A seam request may move to another entry or
  // drop when its window ends; the seam scheduler checker keeps track of those.
  a_tile_request_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
    tile_arb_request_valid_i && !arb_tile_grant_o |=> tile_arb_request_valid_i &&
        $stable(
      tile_arb_request_i
  ));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (!arb_tile_grant_o || tile_arb_request_valid_i) &&
        (!arb_seam_grant_o || seam_arb_request_valid_i) && !(arb_tile_grant_o && arb_seam_grant_o));

  a_grant_sent :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (arb_tile_grant_o || arb_seam_grant_o) |=> sched_build_rebuild_valid_o);

  a_one_open :
  assert property (@(posedge clk_i) disable iff (checks_off)
    (open_q <= 2'd1) && ((tile_open_q + seam_open_q) <= 2'd1));

  a_send_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
    sched_build_rebuild_valid_o |-> (open_q == 2'd0));

  a_answer_routed :
  assert property (@(posedge clk_i) disable iff (checks_off)
    build_sched_rebuilt_valid_i |-> (arb_tile_rebuilt_valid_o != arb_seam_rebuilt_valid_o) &&
        ((arb_tile_rebuilt_valid_o && (tile_open_q == 2'd1)) ||
            (arb_seam_rebuilt_valid_o && (seam_open_q == 2'd1))));

  // A side that waits is served after at most one rebuild of the other side
  logic tile_passed_q;
  logic seam_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_passed_q <= 1'b0;
      seam_passed_q <= 1'b0;
    end else begin
      if (!tile_arb_request_valid_i || arb_tile_grant_o) begin
        tile_passed_q <= 1'b0;
      end else if (arb_seam_grant_o) begin
        tile_passed_q <= 1'b1;
      end
      if (!seam_arb_request_valid_i || arb_seam_grant_o) begin
        seam_passed_q <= 1'b0;
      end else if (arb_tile_grant_o) begin
        seam_passed_q <= 1'b1;
      end
    end
  end

  a_fair :
  assert property (@(posedge clk_i) disable iff (checks_off)
    !(tile_passed_q && arb_seam_grant_o) && !(seam_passed_q && arb_tile_grant_o));

endmodule

// Binding into every rebuild port arbiter
bind psc_sched_rebuild_arb psc_sched_rebuild_arb_checker u_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .tile_arb_request_valid_i   (tile_arb_request_valid_i),
    .tile_arb_request_i         (tile_arb_request_i),
    .arb_tile_grant_o           (arb_tile_grant_o),
    .arb_tile_rebuilt_valid_o   (arb_tile_rebuilt_valid_o),
    .seam_arb_request_valid_i   (seam_arb_request_valid_i),
    .arb_seam_grant_o           (arb_seam_grant_o),
    .arb_seam_rebuilt_valid_o   (arb_seam_rebuilt_valid_o),
    .sched_build_rebuild_valid_o(sched_build_rebuild_valid_o),
    .build_sched_rebuilt_valid_i(build_sched_rebuilt_valid_i)
);
