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
    input logic        [NUM_TILES-1:0] commit_load,
    input commit_rec_t [NUM_TILES-1:0] commit_in,
    input logic        [NUM_TILES-1:0] hold_push,
    input frame_held_t [NUM_TILES-1:0] hold_push_word,
    input logic        [NUM_TILES-1:0] hold_full,
    input logic        [NUM_TILES-1:0] drain_pop,
    input frame_held_t [NUM_TILES-1:0] hold_head,
    input frame_hold_t [NUM_TILES-1:0] open_q,
    input logic        [NUM_TILES-1:0] commit_valid_q,
    input commit_rec_t [NUM_TILES-1:0] commit_q,
    input logic        [NUM_TILES-1:0] commit_apply,
    input logic        [NUM_TILES-1:0] alloc_hit,
    input logic        [NUM_TILES-1:0] frame_x_q,
    input logic        [NUM_TILES-1:0] frame_z_q
);

  // Follow each record's cut parity from the port to the frame: held by a tile's hold, in the
  // commit register, then applied. A record of a later patch is applied after its ALLOC
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    logic pending_q;
    logic [NUM_GRAPHS-1:0] pending_cut_q;
    logic [NUM_GRAPHS-1:0] held_cut_q;
    logic [NUM_GRAPHS-1:0] queue_cut_q;
    logic [NUM_GRAPHS-1:0] expected_q;
    logic [NUM_GRAPHS-1:0] take_cut;
    logic [NUM_GRAPHS-1:0] load_cut;
    logic [NUM_GRAPHS-1:0] push_cut;
    logic [NUM_GRAPHS-1:0] head_cut;
    logic [NUM_GRAPHS-1:0] expected_base;

    assign take_cut = dec_frame_commit_i[t].cut_parity ^ dec_frame_commit_i[t].cut_parity_late;
    assign load_cut = commit_in[t].cut_parity ^ commit_in[t].cut_parity_late;
    assign push_cut = hold_push_word[t].record.cut_parity ^
        hold_push_word[t].record.cut_parity_late;
    assign head_cut = hold_head[t].record.cut_parity ^ hold_head[t].record.cut_parity_late;
    assign expected_base = alloc_hit[t] ? '0 : expected_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        pending_cut_q <= '0;
        held_cut_q <= '0;
        queue_cut_q <= '0;
        expected_q <= '0;
      end else begin
        if (commit_load[t]) begin
          pending_q <= 1'b1;
          pending_cut_q <= load_cut;
        end else if (commit_apply[t]) begin
          pending_q <= 1'b0;
        end
        held_cut_q <= held_cut_q ^ (hold_take[t] ? take_cut : '0) ^
            ((commit_load[t] && !commit_take[t]) ? load_cut : '0);
        queue_cut_q <= queue_cut_q ^ (hold_push[t] ? push_cut : '0) ^
            (drain_pop[t] ? head_cut : '0);
        expected_q <= expected_base ^ (commit_apply[t] ? pending_cut_q : '0);
      end
    end

    // Every taken record goes one way
    assert property (@(posedge clk_i) !rst_ni || !(dec_frame_commit_valid_i[t] &&
        frame_dec_commit_ready_o[t]) || (commit_take[t] ^ hold_take[t]));

    // The hold keeps the parities that went in and have not come out, in its queue and its open
    // fold, and never pushes into a full queue
    assert property (@(posedge clk_i) !rst_ni || (held_cut_q == (queue_cut_q ^ open_q[t].cut)));

    assert property (@(posedge clk_i) !rst_ni || !hold_push[t] || !hold_full[t]);

    // Each loaded record is applied once, and no record is loaded over one not yet applied
    assert property (@(posedge clk_i) !rst_ni || !commit_apply[t] || pending_q);

    assert property (@(posedge clk_i) !rst_ni || !commit_load[t] || !pending_q || commit_apply[t]);

    // Frame bits are the parities of the records applied since the ALLOC
    assert property (@(posedge clk_i) !rst_ni || (frame_x_q[t] == expected_q[GRAPH_Z]));

    assert property (@(posedge clk_i) !rst_ni || (frame_z_q[t] == expected_q[GRAPH_X]));

    // Held record is the loaded one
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
    .commit_load(u_intake.commit_load),
    .commit_in(u_intake.commit_in),
    .hold_push(u_intake.hold_push),
    .hold_push_word(u_intake.hold_push_word),
    .hold_full(u_intake.hold_full),
    .drain_pop(u_intake.drain_pop),
    .hold_head(u_intake.hold_head),
    .open_q(u_intake.open_q),
    .commit_valid_q(u_intake.commit_valid_q),
    .commit_q(commit),
    .commit_apply(commit_apply),
    .alloc_hit(alloc_hit),
    .frame_x_q(frame_x),
    .frame_z_q(frame_z)
);
