// Frame update checks

module psc_formal_frame_inv
  import psc_pkg::*;
  import psc_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [NUM_TILES-1:0] dec_frame_commit_valid_i,
    input logic        [NUM_TILES-1:0] frame_dec_commit_ready_o,
    input commit_rec_t [NUM_TILES-1:0] dec_frame_commit_i,
    input logic        [NUM_TILES-1:0] commit_take,
    input logic        [NUM_TILES-1:0] hold_take,
    input frame_hold_t [NUM_TILES-1:0] hold,
    input logic        [NUM_TILES-1:0] commit_valid_q,
    input commit_rec_t [NUM_TILES-1:0] commit_q,
    input logic        [NUM_TILES-1:0] commit_apply,
    input logic        [NUM_TILES-1:0] alloc_hit,
    input logic        [NUM_TILES-1:0] frame_x_q,
    input logic        [NUM_TILES-1:0] frame_z_q
);

  // Keep each taken record's cut parity until it is applied, and a frame built from them. A
  // record of the next patch taken before its ALLOC is added when the ALLOC takes effect
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    logic pending_q;
    logic [NUM_GRAPHS-1:0] pending_cut_q;
    logic [NUM_GRAPHS-1:0] held_cut_q;
    logic [NUM_GRAPHS-1:0] expected_q;
    logic [NUM_GRAPHS-1:0] take_cut;
    logic [NUM_GRAPHS-1:0] expected_base;

    assign take_cut = dec_frame_commit_i[t].cut_parity ^ dec_frame_commit_i[t].cut_parity_late;
    assign expected_base = alloc_hit[t] ? held_cut_q : expected_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        pending_cut_q <= '0;
        held_cut_q <= '0;
        expected_q <= '0;
      end else begin
        if (commit_take[t]) begin
          pending_q <= 1'b1;
          pending_cut_q <= take_cut;
        end else if (commit_apply[t]) begin
          pending_q <= 1'b0;
        end
        if (alloc_hit[t]) begin
          held_cut_q <= '0;
        end else if (hold_take[t]) begin
          held_cut_q <= held_cut_q ^ take_cut;
        end
        expected_q <= expected_base ^ (commit_apply[t] ? pending_cut_q : '0);
      end
    end

    // Every taken record goes one way, and a held one never in the cycle of the ALLOC
    assert property (@(posedge clk_i) !rst_ni || !(dec_frame_commit_valid_i[t] &&
        frame_dec_commit_ready_o[t]) || (commit_take[t] ^ hold_take[t]));

    assert property (@(posedge clk_i) !rst_ni || !hold_take[t] || !alloc_hit[t]);

    assert property (@(posedge clk_i) !rst_ni || (hold[t].cut == held_cut_q));

    // Each taken record is applied once, and no record is taken over one not yet applied
    assert property (@(posedge clk_i) !rst_ni || !commit_apply[t] || pending_q);

    assert property (@(posedge clk_i) !rst_ni || !commit_take[t] || !pending_q || commit_apply[t]);

    // Frame bits are the parities of the records held before the ALLOC and applied since
    assert property (@(posedge clk_i) !rst_ni || (frame_x_q[t] == expected_q[GRAPH_Z]));

    assert property (@(posedge clk_i) !rst_ni || (frame_z_q[t] == expected_q[GRAPH_X]));

    // Held record is the taken one
    assert property (@(posedge clk_i) !rst_ni || (commit_valid_q[t] == pending_q));

    assert property (@(posedge clk_i) !rst_ni || !pending_q
        || ((commit_q[t].cut_parity ^ commit_q[t].cut_parity_late) == pending_cut_q));
  end

endmodule

bind psc_frame_out psc_formal_frame_inv u_formal_frame (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dec_frame_commit_valid_i(dec_frame_commit_valid_i),
    .frame_dec_commit_ready_o(frame_dec_commit_ready_o),
    .dec_frame_commit_i(dec_frame_commit_i),
    .commit_take(u_intake.commit_take),
    .hold_take(u_intake.hold_take),
    .hold(hold),
    .commit_valid_q(u_intake.commit_valid_q),
    .commit_q(commit),
    .commit_apply(commit_apply),
    .alloc_hit(alloc_hit),
    .frame_x_q(frame_x),
    .frame_z_q(frame_z)
);
