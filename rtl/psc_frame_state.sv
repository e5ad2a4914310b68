// Frame unit frames and offsets

module psc_frame_state
  import psc_pkg::*;
  import psc_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocations, commit records and window ends of the intake stage
    input logic         [NUM_TILES-1:0] intake_state_alloc_i,
    input frame_alloc_t [NUM_TILES-1:0] intake_state_alloc_info_i,
    input logic         [NUM_TILES-1:0] intake_state_realloc_i,
    input frame_alloc_t                 intake_state_realloc_info_i,
    input commit_rec_t  [NUM_TILES-1:0] intake_state_commit_i,
    input logic         [NUM_TILES-1:0] intake_state_commit_apply_i,
    input logic         [NUM_TILES-1:0] intake_state_commit_untrusted_i,
    input logic         [NUM_TILES-1:0] intake_state_end_hit_i,

    // Folds and lost merges of the merge unit
    input frame_fold_t                 merge_state_fold_i,
    input logic        [NUM_TILES-1:0] merge_state_lost_i,

    // Frame terms of a record that holds a merge start, by measured graph
    output logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] state_merge_seg_term_o,
    output logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] state_merge_seg_high_o,
    output logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] state_merge_seg_offset_o,

    // Frames
    output logic [NUM_TILES-1:0]                 state_frame_x_o,
    output logic [NUM_TILES-1:0]                 state_frame_z_o,
    output logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] state_frame_high_o,
    output logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] state_frame_offset_o,
    output logic [NUM_TILES-1:0]                 state_frame_untrusted_o,

    // Health
    output logic [NUM_TILES-1:0] frame_health_untrusted_set_o,
    output logic [NUM_TILES-1:0] frame_health_alloc_o
);

  logic [NUM_TILES-1:0] alloc_hit;
  logic [NUM_TILES-1:0] commit_apply;
  logic [NUM_TILES-1:0] commit_lost;
  logic [NUM_TILES-1:0] end_hit;
  logic [NUM_TILES-1:0] seam_lost;
  commit_rec_t [NUM_TILES-1:0] commit_q;
  frame_fold_t fold;

  assign alloc_hit = intake_state_alloc_i;
  assign commit_apply = intake_state_commit_apply_i;

  // A held record that took in an aborted window marks the frame when it is applied
  assign commit_lost = commit_apply & intake_state_commit_untrusted_i;
  assign end_hit = intake_state_end_hit_i;
  assign seam_lost = merge_state_lost_i;
  assign commit_q = intake_state_commit_i;
  assign fold = merge_state_fold_i;

  // Tile state
  logic [NUM_TILES-1:0] frame_x_q;
  logic [NUM_TILES-1:0] frame_z_q;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] frame_high_q;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] offset_q;
  graph_e [NUM_TILES-1:0] offset_graph_q;
  logic [NUM_TILES-1:0][NUM_GRAPHS-1:0] start_offset_q;
  logic [NUM_TILES-1:0] untrusted_q;
  logic [NUM_TILES-1:0] realloc;
  logic realloc_erased;

  assign realloc = intake_state_realloc_i;
  assign realloc_erased = intake_state_realloc_info_i.erased;

  // Update the frames; a window end in the same cycle as a commit is the later window
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    basis_e alloc_basis;
    logic alloc_erased;
    logic [NUM_GRAPHS-1:0] alloc_parity;
    graph_e alloc_graph;
    logic [NUM_GRAPHS-1:0] start_offset;
    logic [NUM_GRAPHS-1:0] restart_offset;
    logic [NUM_GRAPHS-1:0] restart_change;
    logic [NUM_GRAPHS-1:0] offset_base;
    logic [NUM_GRAPHS-1:0] offset_next;
    logic [NUM_GRAPHS-1:0] frame_base;
    logic [NUM_GRAPHS-1:0] high_base;
    logic [NUM_GRAPHS-1:0] cut_full;
    logic [NUM_GRAPHS-1:0] cut_high_full;
    logic fold_x;
    logic fold_z;
    logic fold_closure;
    logic [NUM_GRAPHS-1:0] fold_offset;

    assign alloc_basis  = intake_state_alloc_info_i[t].basis;
    assign alloc_erased = intake_state_alloc_info_i[t].erased;
    assign alloc_parity = intake_state_alloc_info_i[t].parity;

    // Offset of the graph other than the allocation basis, from its raw product at A, or at the
    // first later round that arrived when A is erased; an erased event carries no product
    assign alloc_graph  = (alloc_basis == BASIS_Z) ? GRAPH_X : GRAPH_Z;

    always_comb begin
      start_offset = '0;
      start_offset[alloc_graph] = alloc_parity[alloc_graph] && !alloc_erased;
    end

    // Swap the products of a replaced allocation into the offset; the offset is linear in them
    always_comb begin
      restart_offset = '0;
      restart_offset[offset_graph_q[t]] = intake_state_realloc_info_i.parity[offset_graph_q[t]] &&
          !realloc_erased;
    end

    assign restart_change = realloc[t] ? (start_offset_q[t] ^ restart_offset) : '0;

    // Correct the offset with the record's bottom time-boundary flips
    assign offset_base = alloc_hit[t] ? start_offset : (offset_q[t] ^ restart_change);

    always_comb begin
      offset_next = offset_base;
      if (commit_apply[t]) begin
        offset_next[offset_graph_q[t]] = offset_base[offset_graph_q[t]] ^
            commit_q[t].offset_parity[offset_graph_q[t]];
      end
    end

    // Frame bits by the graph whose cut parity updates them, X frame for the Z graph; an ALLOC
    // clears them
    assign frame_base = alloc_hit[t] ? '0 : {frame_z_q[t], frame_x_q[t]};
    assign cut_full = commit_q[t].cut_parity ^ commit_q[t].cut_parity_late;

    // East X and south Z frame bits, from the high cut parities
    assign high_base = alloc_hit[t] ? '0 : frame_high_q[t];
    assign cut_high_full = commit_q[t].cut_high ^ commit_q[t].cut_high_late;

    // Sample both frames through S - 1 with the tile's facing parity at S
    assign state_merge_seg_term_o[t] = frame_base ^ commit_q[t].cut_parity ^
        {NUM_GRAPHS{commit_q[t].facing_parity}};
    assign state_merge_seg_high_o[t] = high_base ^ commit_q[t].cut_high ^
        {NUM_GRAPHS{commit_q[t].facing_parity}};
    assign state_merge_seg_offset_o[t] = offset_next;

    // Fold a byproduct into the owner's Z and south Z frame bits after a ZZ merge, X and east X
    // frame bits after an XX merge
    assign fold_x = fold.valid && (fold.owner == tile_t'(t)) && fold.vertical && fold.value;
    assign fold_z = fold.valid && (fold.owner == tile_t'(t)) && !fold.vertical && fold.value;

    // Add the tile's closure parity to its offset of the merge's other graph, X after a ZZ merge
    assign fold_closure = fold.valid && (((fold.owner == tile_t'(t)) && fold.owner_closure) ||
        ((fold.partner == tile_t'(t)) && fold.partner_closure));
    assign fold_offset[GRAPH_X] = fold_closure && !fold.vertical;
    assign fold_offset[GRAPH_Z] = fold_closure && fold.vertical;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frame_x_q[t] <= 1'b0;
        frame_z_q[t] <= 1'b0;
        frame_high_q[t] <= '0;
        offset_q[t] <= '0;
        offset_graph_q[t] <= GRAPH_X;
        start_offset_q[t] <= '0;
        untrusted_q[t] <= 1'b0;
      end else begin
        frame_x_q[t] <= frame_base[GRAPH_Z] ^ (commit_apply[t] && cut_full[GRAPH_Z]) ^ fold_x;
        frame_z_q[t] <= frame_base[GRAPH_X] ^ (commit_apply[t] && cut_full[GRAPH_X]) ^ fold_z;
        frame_high_q[t] <= high_base ^ (commit_apply[t] ? cut_high_full : '0) ^ {fold_z, fold_x};
        offset_q[t] <= offset_next ^ fold_offset;

        // Start a patch, untrusted when no product of the other graph arrived
        if (alloc_hit[t]) begin
          offset_graph_q[t] <= alloc_graph;
          start_offset_q[t] <= start_offset;
          untrusted_q[t] <= alloc_erased;
        end

        // Replace the products of the patch's allocation, untrusted when they are erased
        if (realloc[t]) begin
          start_offset_q[t] <= restart_offset;
          if (realloc_erased) begin
            untrusted_q[t] <= 1'b1;
          end
        end

        // Mark an aborted window, also one that a held record took in, and both tiles of a merge
        // that lost an erased split round, a seam window or a tile window
        if (end_hit[t] || commit_lost[t] || seam_lost[t]) begin
          untrusted_q[t] <= 1'b1;
        end
      end
    end
  end

  assign state_frame_x_o = frame_x_q;
  assign state_frame_z_o = frame_z_q;
  assign state_frame_high_o = frame_high_q;
  assign state_frame_offset_o = offset_q;
  assign state_frame_untrusted_o = untrusted_q;

  // Flag untrusted frames and applied allocations to the health unit
  logic [NUM_TILES-1:0] alloc_untrusted;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_alloc_untrusted
    assign alloc_untrusted[t] = (alloc_hit[t] && intake_state_alloc_info_i[t].erased) ||
        (realloc[t] && realloc_erased);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_health_untrusted_set_o <= '0;
      frame_health_alloc_o <= '0;
    end else begin
      frame_health_untrusted_set_o <= end_hit | commit_lost | seam_lost | alloc_untrusted;
      frame_health_alloc_o <= alloc_hit;
    end
  end

  // Each decoder commits its own tile, which the checker holds to the port; the round of an
  // allocation is kept by the intake stage
  logic unused_inputs;
  logic [NUM_TILES-1:0] unused_tiles;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_unused
    assign unused_tiles[t] = ^{commit_q[t].tile, intake_state_alloc_info_i[t].round};
  end

  assign unused_inputs = ^{
    unused_tiles,
    intake_state_realloc_info_i.round,
    intake_state_realloc_info_i.basis
  };

endmodule
