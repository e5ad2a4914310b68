// Layout change proof harness

module psc_formal_layout
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command pushes
    input logic                      ctrl_table_push_i,
    input logic      [NUM_TILES-1:0] ctrl_table_push_tiles_i,
    input logic                      ctrl_table_two_tile_i,
    input tile_t                     ctrl_table_tile_a_i,
    input tile_t                     ctrl_table_tile_b_i,
    input opcode_e                   ctrl_table_op_i,
    input round_t                    ctrl_table_round_i,
    input basis_e                    ctrl_table_basis_i,
    input distance_t                 ctrl_table_distance_i,
    input round_t                    ctrl_table_end_i,
    input logic                      ctrl_table_vertical_i,
    input logic      [          1:0] ctrl_table_seam_slot_i,

    // Builder promote requests
    input logic   [NUM_TILES-1:0] build_cmd_promote_i,
    input round_t [NUM_TILES-1:0] build_cmd_promote_round_i
);

  localparam int unsigned RoundMsb = ROUND_W - 1;

  logic        [NUM_TILES-1:0]                    table_ctrl_full;
  logic        [NUM_TILES-1:0]                    cmd_build_promote_done;
  logic        [NUM_TILES-1:0]                    cmd_build_promoted;
  layout_rec_t [NUM_TILES-1:0]                    cmd_build_shadow;
  layout_rec_t [NUM_TILES-1:0]                    cmd_build_active;
  logic        [NUM_TILES-1:0]                    layout_link_live;
  round_t      [NUM_TILES-1:0]                    layout_link_alloc_round;
  logic        [NUM_TILES-1:0]                    layout_link_measure_valid;
  round_t      [NUM_TILES-1:0]                    layout_link_measure_round;
  link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_link_later;

  psc_layout_table #(
      .SURGERY_EN(1'b1)
  ) u_table (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .ctrl_table_push_i          (ctrl_table_push_i),
      .ctrl_table_push_tiles_i    (ctrl_table_push_tiles_i),
      .ctrl_table_two_tile_i      (ctrl_table_two_tile_i),
      .ctrl_table_tile_a_i        (ctrl_table_tile_a_i),
      .ctrl_table_tile_b_i        (ctrl_table_tile_b_i),
      .ctrl_table_op_i            (ctrl_table_op_i),
      .ctrl_table_round_i         (ctrl_table_round_i),
      .ctrl_table_basis_i         (ctrl_table_basis_i),
      .ctrl_table_distance_i      (ctrl_table_distance_i),
      .ctrl_table_end_i           (ctrl_table_end_i),
      .ctrl_table_vertical_i      (ctrl_table_vertical_i),
      .ctrl_table_seam_slot_i     (ctrl_table_seam_slot_i),
      .table_ctrl_full_o          (table_ctrl_full),
      .build_cmd_promote_i        (build_cmd_promote_i),
      .build_cmd_promote_round_i  (build_cmd_promote_round_i),
      .cmd_build_promote_done_o   (cmd_build_promote_done),
      .cmd_build_promoted_o       (cmd_build_promoted),
      .cmd_build_shadow_o         (cmd_build_shadow),
      .cmd_build_active_o         (cmd_build_active),
      .layout_link_live_o         (layout_link_live),
      .layout_link_alloc_round_o  (layout_link_alloc_round),
      .layout_link_measure_valid_o(layout_link_measure_valid),
      .layout_link_measure_round_o(layout_link_measure_round),
      .layout_link_later_o        (layout_link_later)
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

  // Round r has been reached by round x
  function automatic logic round_reached(input round_t r, input round_t x);
    round_t diff;
    diff = x - r;
    return !diff[RoundMsb];
  endfunction

  // Controller queues only timed commands
  always_comb begin
    if (ctrl_table_push_i) begin
      assume (ctrl_table_op_i inside {OP_ALLOC, OP_MERGE, OP_SPLIT, OP_MEASURE});
    end
  end

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    logic [1:0] request_q;
    round_t request_round_q;
    layout_rec_t active_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q <= '0;
        request_round_q <= '0;
        active_q <= '0;
      end else begin
        request_q <= {request_q[0], build_cmd_promote_i[t]};
        if (build_cmd_promote_i[t]) begin
          request_round_q <= build_cmd_promote_round_i[t];
        end
        active_q <= cmd_build_active[t];
      end
    end

    // Builder keeps one promote in flight, as its lane does
    always_comb begin
      if (request_q != '0) begin
        assume (!build_cmd_promote_i[t]);
      end
    end

    // Controller pushes only into a queue with room
    always_comb begin
      if (table_ctrl_full[t]) begin
        assume (!(ctrl_table_push_i && ctrl_table_push_tiles_i[t]));
      end
    end

    // Active record changes only when a promote completes
    assert property (@(posedge clk_i) !rst_ni || cmd_build_promoted[t]
        || (cmd_build_active[t] == active_q));

    // Promoted command was due at the round of the request
    assert property (@(posedge clk_i) !rst_ni || !cmd_build_promoted[t]
        || !cmd_build_active[t].valid || round_reached(
        cmd_build_active[t].round, request_round_q
    ));

    // Promote answered two cycles after its request
    assert property (@(posedge clk_i) !rst_ni || (cmd_build_promote_done[t] == request_q[1]));
  end

endmodule
