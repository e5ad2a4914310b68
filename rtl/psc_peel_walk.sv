// Peeling reverse walk

module psc_peel_walk
  import psc_pkg::*;
  import psc_peel_pkg::*;
#(
    parameter graph_e GRAPH = GRAPH_Z,
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic                        peel_walk_active_i,
    input logic                        peel_walk_start_i,
    input logic                        peel_walk_abort_i,
    input logic                        peel_walk_fail_i,
    input logic                        peel_walk_search_end_i,
    input logic [    QUEUE_ADDR_W-1:0] peel_walk_tail_i,
    input logic                        peel_walk_root_boundary_i,
    input logic [      EDGE_IDX_W-1:0] peel_walk_root_edge_i,
    input distance_t                   peel_walk_distance_i,
    input layer_tag_t [MAX_LAYERS-1:0] peel_walk_tags_i,
    output logic                       walk_peel_fail_o,
    output logic                       walk_peel_end_o,

    // Queue reads and toggles
    output logic                    walk_queue_read_o,
    output logic [QUEUE_ADDR_W-1:0] walk_queue_read_index_o,
    output logic                    walk_queue_toggle_read_o,
    output logic                    walk_queue_toggle_write_o,
    output logic [QUEUE_ADDR_W-1:0] walk_queue_toggle_index_o,
    // The walk needs no growth bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  peel_entry_t             queue_walk_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    queue_walk_uncorrectable_i,

    // Adjacency of the flipped edge's node
    output logic                                   walk_adj_valid_o,
    output node_t                                  walk_adj_node_o,
    output logic                                   walk_adj_advance_o,
    input  logic                                   adj_walk_en_i,
    input  logic                                   adj_walk_valid_i,
    input  far_kind_e [NODE_EDGES-1:0]             adj_walk_far_kind_i,
    input  node_t     [NODE_EDGES-1:0]             adj_walk_far_node_i,
    input  logic      [NODE_EDGES-1:0]             adj_walk_committed_i,
    input  logic      [NODE_EDGES-1:0]             adj_walk_cut_i,
    input  logic      [NODE_EDGES-1:0]             adj_walk_carry_i,
    input  logic      [NODE_EDGES-1:0]             adj_walk_seam_i,
    input  logic      [NODE_EDGES-1:0]             adj_walk_outcome_cut_i,
    input  logic      [NODE_EDGES-1:0][DIST_W-1:0] adj_walk_lattice_col_i,

    // Committed flips
    output logic        peel_trace_valid_o,
    input  logic        trace_peel_ready_i,
    output correction_t peel_trace_o,

    // Staged results
    output logic                                      walk_cut_parity_o,
    output logic                                      walk_cut_parity_late_o,
    output logic                                      walk_facing_parity_o,
    output logic                                      walk_offset_parity_o,
    output logic                                      walk_cut_high_o,
    output logic                                      walk_cut_high_late_o,
    output logic [  MAX_ROWS-1:0][    DET_STRIDE-1:0] walk_carry_o,
    output logic [MAX_LAYERS-1:0][SEAM_STAB_BITS-1:0] walk_seam_o
);

  localparam int unsigned EdgeSlots = 1 << EDGE_IDX_W;

  // Fields of an entry that the walk reads
  typedef struct packed {
    logic parity;
    node_t node;
    logic [EDGE_IDX_W-1:0] parent_edge;
    logic [QUEUE_ADDR_W-1:0] parent_index;
  } walk_entry_t;

  typedef enum logic [1:0] {
    TOGGLE_IDLE,
    TOGGLE_READ,
    TOGGLE_WRITE
  } toggle_state_e;

  // Walk state
  toggle_state_e toggle_state_q;
  logic [QUEUE_ADDR_W-1:0] toggle_index_q;
  logic walk_issue;
  logic walk_issue_done_q;
  logic [QUEUE_ADDR_W-1:0] walk_next_q;
  logic walk_inflight_q;
  logic [QUEUE_ADDR_W-1:0] walk_inflight_index_q;
  logic walk_hold_valid_q;
  walk_entry_t queue_entry;
  walk_entry_t walk_hold_entry_q;
  logic walk_hold_bad_q;
  logic [QUEUE_ADDR_W-1:0] walk_hold_index_q;
  logic walk_present_w1;
  walk_entry_t walk_entry_w1;
  logic [QUEUE_ADDR_W-1:0] walk_index_w1;
  logic walk_bad_w1;
  logic walk_advance_w1;
  logic walk_block_valid_q;
  logic [QUEUE_ADDR_W-1:0] walk_block_parent_q;
  logic walk_block_parity_q;
  logic walk_near_valid_q;
  logic [QUEUE_ADDR_W-1:0] walk_near_index_q;
  logic walk_parity_w1;
  logic walk_flip_w1;
  logic walk_same_block_w1;
  logic walk_close_w1;
  logic walk_close_near_w1;
  logic walk_close_far_w1;
  logic walk_root_w1;
  logic walk_valid_w2_q;
  node_t walk_node_w2_q;
  logic [EDGE_IDX_W-1:0] walk_edge_w2_q;
  logic walk_advance_w2;
  node_t walk_node_w3_q;
  logic [EDGE_IDX_W-1:0] walk_edge_w3_q;
  logic walk_advance_w3;
  logic walk_committed_w3;
  node_t walk_key_node_w3;
  logic [EDGE_IDX_W-1:0] walk_key_edge_w3;
  logic walk_idle;

  // Adjacency views padded to eight edges
  far_kind_e [EdgeSlots-1:0] adj_far_kind_pad;
  node_t [EdgeSlots-1:0] adj_far_node_pad;
  logic [EdgeSlots-1:0] adj_committed_pad;
  logic [EdgeSlots-1:0] adj_cut_pad;
  logic [EdgeSlots-1:0] adj_carry_pad;
  logic [EdgeSlots-1:0] adj_seam_pad;
  logic [EdgeSlots-1:0] adj_outcome_cut_pad;
  logic [EdgeSlots-1:0][DIST_W-1:0] adj_lattice_col_pad;

  // Merge segments, offsets and crossings of the walked edge
  logic [MAX_LAYERS-1:0] late_layers;
  logic walk_late_w3;
  logic walk_offset_w3;
  logic walk_space_w3;
  logic walk_high_w3;
  logic walk_chain_even_w3;
  logic walk_chain_odd_w3;
  node_t walk_far_w3;
  logic walk_far_measured_w3;
  logic [ROW_W-1:0] walk_seam_index_w3;
  logic walk_commit_w3;

  // Staged results
  logic cut_parity_q;
  logic cut_parity_late_q;
  logic facing_parity_q;
  logic offset_parity_q;
  logic cut_high_q;
  logic cut_high_late_q;
  logic [MAX_ROWS-1:0][DET_STRIDE-1:0] carry_q;
  logic [MAX_LAYERS-1:0][SEAM_STAB_BITS-1:0] seam_q;

  //--------------------------------------------------------------------------------------------
  // Queue reads
  //--------------------------------------------------------------------------------------------

  assign queue_entry = '{
          parity: queue_walk_entry_i.parity,
          node: queue_walk_entry_i.node,
          parent_edge: queue_walk_entry_i.parent_edge,
          parent_index: queue_walk_entry_i.parent_index
      };

  // Read the queue backwards, one entry a cycle, keeping one entry in hand during a stall
  assign walk_present_w1 = walk_hold_valid_q || walk_inflight_q;
  assign walk_entry_w1 = walk_hold_valid_q ? walk_hold_entry_q : queue_entry;
  assign walk_index_w1 = walk_hold_valid_q ? walk_hold_index_q : walk_inflight_index_q;
  assign walk_bad_w1 = walk_present_w1
      && (walk_hold_valid_q ? walk_hold_bad_q : queue_walk_uncorrectable_i);
  assign walk_root_w1 = (walk_index_w1 == '0);
  assign walk_advance_w1 = walk_present_w1 && !walk_bad_w1 && (toggle_state_q == TOGGLE_IDLE)
      && (!walk_valid_w2_q || walk_advance_w2);
  assign walk_issue = peel_walk_active_i && !walk_issue_done_q
      && (toggle_state_q == TOGGLE_IDLE) && (!walk_present_w1 || walk_advance_w1);

  // Working parity: the defect with the toggles stored in the entry, the block that ends here
  // and a toggle passed on from the entry above
  assign walk_parity_w1 = walk_entry_w1.parity
      ^ (walk_block_valid_q && (walk_block_parent_q == walk_index_w1) && walk_block_parity_q)
      ^ (walk_near_valid_q && (walk_near_index_q == walk_index_w1));
  assign walk_flip_w1 = walk_parity_w1 && (!walk_root_w1 || peel_walk_root_boundary_i);

  // Children of one parent are consecutive in the queue, so their toggles gather in a register.
  // A finished block toggles its parent: directly when the parent is this entry, through the
  // near register when it is the next entry (its read is already out), else by a
  // read-modify-write of the parent's entry before the walk reaches it.
  assign walk_same_block_w1 = walk_block_valid_q && !walk_root_w1
      && (walk_block_parent_q == walk_entry_w1.parent_index);
  assign walk_close_w1 = walk_block_valid_q && !walk_same_block_w1
      && (walk_block_parent_q != walk_index_w1) && walk_block_parity_q;
  assign walk_close_near_w1 = walk_close_w1 && (walk_block_parent_q == walk_index_w1 - 1'b1);
  assign walk_close_far_w1 = walk_close_w1 && !walk_close_near_w1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_issue_done_q <= 1'b0;
      walk_inflight_q <= 1'b0;
      walk_hold_valid_q <= 1'b0;
      walk_block_valid_q <= 1'b0;
      walk_near_valid_q <= 1'b0;
      toggle_state_q <= TOGGLE_IDLE;
      walk_valid_w2_q <= 1'b0;
    end else if (peel_walk_abort_i || peel_walk_fail_i || !peel_walk_active_i) begin
      walk_issue_done_q <= 1'b0;
      walk_inflight_q <= 1'b0;
      walk_hold_valid_q <= 1'b0;
      walk_block_valid_q <= 1'b0;
      walk_near_valid_q <= 1'b0;
      toggle_state_q <= TOGGLE_IDLE;
      walk_valid_w2_q <= 1'b0;
    end else begin
      walk_inflight_q <= walk_issue;
      if (walk_issue && (walk_next_q == '0)) begin
        walk_issue_done_q <= 1'b1;
      end

      // Keep the entry that arrives during a stall
      if (walk_inflight_q && !walk_advance_w1) begin
        walk_hold_valid_q <= 1'b1;
      end else if (walk_advance_w1) begin
        walk_hold_valid_q <= 1'b0;
      end

      // Gather the block and pass a finished one on
      if (walk_advance_w1) begin
        walk_block_valid_q <= !walk_root_w1;
        if (!walk_same_block_w1) begin
          walk_block_parent_q <= walk_entry_w1.parent_index;
          walk_block_parity_q <= walk_parity_w1;
        end else begin
          walk_block_parity_q <= walk_block_parity_q ^ walk_parity_w1;
        end
        walk_near_valid_q <= walk_close_near_w1;
      end

      // Toggle a parent entry that the walk has not read yet
      case (toggle_state_q)
        TOGGLE_IDLE: begin
          if (walk_advance_w1 && walk_close_far_w1) begin
            toggle_state_q <= TOGGLE_READ;
          end
        end
        TOGGLE_READ: toggle_state_q <= TOGGLE_WRITE;
        TOGGLE_WRITE: toggle_state_q <= TOGGLE_IDLE;
        default: toggle_state_q <= TOGGLE_IDLE;
      endcase

      if (walk_advance_w1 && walk_flip_w1) begin
        walk_valid_w2_q <= 1'b1;
      end else if (walk_advance_w2) begin
        walk_valid_w2_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (peel_walk_search_end_i) begin
      walk_next_q <= peel_walk_tail_i - 1'b1;
    end else if (walk_issue) begin
      walk_next_q <= walk_next_q - 1'b1;
    end
    if (walk_issue) begin
      walk_inflight_index_q <= walk_next_q;
    end
    if (walk_inflight_q && !walk_advance_w1) begin
      walk_hold_entry_q <= queue_entry;
      walk_hold_bad_q   <= queue_walk_uncorrectable_i;
      walk_hold_index_q <= walk_inflight_index_q;
    end
    if (walk_advance_w1) begin
      walk_near_index_q <= walk_block_parent_q;
    end
    if (walk_advance_w1 && walk_close_far_w1) begin
      toggle_index_q <= walk_block_parent_q;
    end
    if (walk_advance_w1 && walk_flip_w1) begin
      walk_node_w2_q <= walk_entry_w1.node;
      walk_edge_w2_q <= walk_root_w1 ? peel_walk_root_edge_i : walk_entry_w1.parent_edge;
    end
    if (peel_walk_active_i && adj_walk_en_i) begin
      walk_node_w3_q <= walk_node_w2_q;
      walk_edge_w3_q <= walk_edge_w2_q;
    end
  end

  assign walk_queue_read_o = walk_issue;
  assign walk_queue_read_index_o = walk_next_q;
  assign walk_queue_toggle_read_o = (toggle_state_q == TOGGLE_READ);
  assign walk_queue_toggle_write_o = (toggle_state_q == TOGGLE_WRITE);
  assign walk_queue_toggle_index_o = toggle_index_q;
  assign walk_peel_fail_o = walk_bad_w1
      || ((toggle_state_q == TOGGLE_WRITE) && queue_walk_uncorrectable_i);

  //--------------------------------------------------------------------------------------------
  // Flips
  //--------------------------------------------------------------------------------------------

  assign adj_far_kind_pad = {{(EdgeSlots - NODE_EDGES) {FAR_NONE}}, adj_walk_far_kind_i};
  assign adj_far_node_pad = {{(EdgeSlots - NODE_EDGES) {node_t'('0)}}, adj_walk_far_node_i};
  assign adj_committed_pad = {{(EdgeSlots - NODE_EDGES) {1'b0}}, adj_walk_committed_i};
  assign adj_cut_pad = {{(EdgeSlots - NODE_EDGES) {1'b0}}, adj_walk_cut_i};
  assign adj_carry_pad = {{(EdgeSlots - NODE_EDGES) {1'b0}}, adj_walk_carry_i};
  assign adj_seam_pad = {{(EdgeSlots - NODE_EDGES) {1'b0}}, adj_walk_seam_i};
  assign adj_outcome_cut_pad = {{(EdgeSlots - NODE_EDGES) {1'b0}}, adj_walk_outcome_cut_i};
  assign adj_lattice_col_pad = {{(EdgeSlots - NODE_EDGES) {DIST_W'(0)}}, adj_walk_lattice_col_i};

  // Emit the flipped edge under its canonical key
  assign walk_committed_w3 = adj_committed_pad[walk_edge_w3_q];
  assign walk_advance_w3 = peel_walk_active_i && adj_walk_valid_i
      && (!walk_committed_w3 || trace_peel_ready_i);
  assign walk_advance_w2 = walk_valid_w2_q && adj_walk_en_i;

  always_comb begin
    walk_key_node_w3 = walk_node_w3_q;
    walk_key_edge_w3 = walk_edge_w3_q;
    if (((walk_edge_w3_q == EDGE_TD) || (walk_edge_w3_q == EDGE_UL)
        || (walk_edge_w3_q == EDGE_UR)) && (adj_far_kind_pad[walk_edge_w3_q] == FAR_NODE)) begin
      walk_key_node_w3 = adj_far_node_pad[walk_edge_w3_q];
      walk_key_edge_w3 = EDGE_TU - walk_edge_w3_q;
    end
  end

  assign peel_trace_valid_o = peel_walk_active_i && adj_walk_valid_i && walk_committed_w3;
  assign peel_trace_o = '{
          graph: GRAPH,
          node: walk_key_node_w3,
          edge_idx: edge_idx_e'(walk_key_edge_w3)
      };

  assign walk_idle = walk_issue_done_q && !walk_present_w1 && (toggle_state_q == TOGGLE_IDLE)
      && !walk_valid_w2_q && !adj_walk_valid_i;
  assign walk_peel_end_o = peel_walk_active_i && walk_idle;
  assign walk_adj_valid_o = walk_valid_w2_q;
  assign walk_adj_node_o = walk_node_w2_q;
  assign walk_adj_advance_o = walk_advance_w3;

  //--------------------------------------------------------------------------------------------
  // Merge segments, offsets and crossings
  //--------------------------------------------------------------------------------------------

  // Layers from the merge start S on
  always_comb begin
    logic late;
    late = 1'b0;
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      late = late || (peel_walk_tags_i[l].seam_phase == SEAM_FIRST);
      late_layers[l] = late;
    end
  end

  assign walk_late_w3 = late_layers[walk_node_w3_q.layer];
  assign walk_offset_w3 = (walk_edge_w3_q == EDGE_TD)
      && (adj_far_kind_pad[walk_edge_w3_q] == FAR_TIME_BOUNDARY)
      && peel_walk_tags_i[walk_node_w3_q.layer].bottom[GRAPH];

  // Find spacelike edges on the high cut: lattice column d - 1, the east column or south row. Seam
  // decoders have no tile cut.
  assign walk_space_w3 = (walk_edge_w3_q != EDGE_TD) && (walk_edge_w3_q != EDGE_TU);
  assign walk_high_w3 = !SEAM_MODE && walk_space_w3
      && (adj_lattice_col_pad[walk_edge_w3_q] == DIST_W'(peel_walk_distance_i - 1'b1));

  // Count a seam decoder's spacelike flip on the side of each chain node k' that it touches, even
  // or odd k', in place of the high cut parities. An edge between two chain nodes touches both
  // sides, a boundary edge only its own node's. Only the other graph's counts are used.
  assign walk_chain_even_w3 = SEAM_MODE && walk_space_w3
      && ((adj_far_kind_pad[walk_edge_w3_q] == FAR_NODE) || !walk_node_w3_q.row[0]);
  assign walk_chain_odd_w3 = SEAM_MODE && walk_space_w3
      && ((adj_far_kind_pad[walk_edge_w3_q] == FAR_NODE) || walk_node_w3_q.row[0]);

  // Index a crossing by seam node k in the measured graph and by facing h in the other
  assign walk_far_w3 = adj_far_node_pad[walk_edge_w3_q];
  assign walk_far_measured_w3 = (GRAPH == GRAPH_X)
      == ((peel_walk_tags_i[walk_far_w3.layer].merged_side == SIDE_NORTH)
      || (peel_walk_tags_i[walk_far_w3.layer].merged_side == SIDE_SOUTH));
  assign walk_seam_index_w3 = walk_far_measured_w3 ? walk_far_w3.row : ROW_W'(walk_far_w3.hcol);

  // A failed word in the same cycle keeps the flip out of the results
  assign walk_commit_w3 = walk_advance_w3 && walk_committed_w3 && !peel_walk_fail_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_parity_q <= 1'b0;
      cut_parity_late_q <= 1'b0;
      facing_parity_q <= 1'b0;
      offset_parity_q <= 1'b0;
      cut_high_q <= 1'b0;
      cut_high_late_q <= 1'b0;
      carry_q <= '0;
      seam_q <= '0;
    end else if (peel_walk_abort_i || peel_walk_start_i) begin
      cut_parity_q <= 1'b0;
      cut_parity_late_q <= 1'b0;
      facing_parity_q <= 1'b0;
      offset_parity_q <= 1'b0;
      cut_high_q <= 1'b0;
      cut_high_late_q <= 1'b0;
      carry_q <= '0;
      seam_q <= '0;
    end else if (walk_commit_w3) begin
      cut_parity_q <= cut_parity_q ^ (adj_cut_pad[walk_edge_w3_q] && !walk_late_w3);
      cut_parity_late_q <= cut_parity_late_q ^ (adj_cut_pad[walk_edge_w3_q] && walk_late_w3);
      facing_parity_q <= facing_parity_q ^ adj_outcome_cut_pad[walk_edge_w3_q];
      offset_parity_q <= offset_parity_q ^ walk_offset_w3;
      cut_high_q <= cut_high_q ^ (walk_high_w3 && !walk_late_w3) ^ walk_chain_even_w3;
      cut_high_late_q <= cut_high_late_q ^ (walk_high_w3 && walk_late_w3) ^ walk_chain_odd_w3;
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        for (int unsigned k = 0; k < SEAM_STAB_BITS; k++) begin
          if (!SEAM_MODE && adj_seam_pad[walk_edge_w3_q] && (walk_far_w3.layer == LAYER_W'(l))
              && (walk_seam_index_w3 == ROW_W'(k))) begin
            seam_q[l][k] <= !seam_q[l][k];
          end
        end
      end
      for (int unsigned row = 0; row < MAX_ROWS; row++) begin
        for (int unsigned h = 0; h < DET_STRIDE; h++) begin
          if (adj_carry_pad[walk_edge_w3_q] && (walk_node_w3_q.row == ROW_W'(row))
              && (walk_node_w3_q.hcol == HCOL_W'(h))) begin
            carry_q[row][h] <= !carry_q[row][h];
          end
        end
      end
    end
  end

  assign walk_cut_parity_o = cut_parity_q;
  assign walk_cut_parity_late_o = cut_parity_late_q;
  assign walk_facing_parity_o = facing_parity_q;
  assign walk_offset_parity_o = offset_parity_q;
  assign walk_cut_high_o = cut_high_q;
  assign walk_cut_high_late_o = cut_high_late_q;
  assign walk_carry_o = carry_q;
  assign walk_seam_o = seam_q;

endmodule
