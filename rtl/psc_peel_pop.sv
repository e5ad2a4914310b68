// Peeling search pipeline

module psc_peel_pop
  import psc_pkg::*;
  import psc_peel_pkg::*;
#(
    parameter graph_e GRAPH = GRAPH_Z,
    parameter bit SEAM_MODE = 1'b0,
    parameter int unsigned RANK_CLASS_W = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Search state of the peeling unit
    input logic peel_pop_active_i,
    input logic peel_pop_clear_i,
    input logic peel_pop_rebuild_i,
    input logic [MAX_LAYERS-1:0][MAX_HCOLS-1:0] peel_pop_facing_i,
    input layer_tag_t [MAX_LAYERS-1:0] peel_pop_tags_i,

    // Queue head
    input  logic                     peel_pop_queue_ready_i,
    input  logic  [QUEUE_ADDR_W-1:0] peel_pop_head_i,
    output logic                     pop_queue_issue_o,
    output logic                     pop_peel_inflight_o,
    input  node_t                    queue_pop_node_i,
    input  logic  [  EDGE_IDX_W-1:0] queue_pop_parent_edge_i,
    input  logic  [  NODE_EDGES-1:0] queue_pop_full_i,

    // Popped node into the adjacency generator, and its edges out of it
    output logic                       pop_adj_valid_o,
    output node_t                      pop_adj_node_o,
    output logic                       pop_adj_done_o,
    input  logic                       adj_pop_valid_i,
    input  logic      [NODE_EDGES-1:0] adj_pop_exists_i,
    input  far_kind_e [NODE_EDGES-1:0] adj_pop_far_kind_i,
    input  node_t     [NODE_EDGES-1:0] adj_pop_far_node_i,
    input  logic      [NODE_EDGES-1:0] adj_pop_owner_i,

    // One read per candidate edge
    output logic                          pop_peel_edge_want_o,
    output logic       [  EDGE_IDX_W-1:0] pop_peel_edge_o,
    output node_addr_t                    pop_peel_node_o,
    output logic       [QUEUE_ADDR_W-1:0] pop_peel_index_o,
    input  logic                          peel_pop_edge_accept_i,

    // Grown boundary edge of the lowest rank so far, and a better one of this node
    input  logic                          peel_pop_boundary_found_i,
    input  logic       [RANK_CLASS_W-1:0] peel_pop_boundary_class_i,
    input  node_addr_t                    peel_pop_boundary_node_i,
    input  logic       [  EDGE_IDX_W-1:0] peel_pop_boundary_edge_i,
    output logic                          pop_peel_boundary_better_o,
    output logic       [RANK_CLASS_W-1:0] pop_peel_boundary_class_o,
    output logic       [  EDGE_IDX_W-1:0] pop_peel_boundary_edge_o
);

  // Root rank classes of a boundary edge
  localparam logic [RANK_CLASS_W-1:0] RankFacingSet = RANK_CLASS_W'(0);
  localparam logic [RANK_CLASS_W-1:0] RankOther = RANK_CLASS_W'(1);
  localparam logic [RANK_CLASS_W-1:0] RankFacingClear = RANK_CLASS_W'(2);
  localparam int unsigned HcolSlots = 1 << HCOL_W;

  logic pop_issue;
  logic pop_inflight_q;
  logic [QUEUE_ADDR_W-1:0] pop_index_q;
  logic node_valid_f1_q;
  node_t node_f1_q;
  logic [EDGE_IDX_W-1:0] node_parent_edge_f1_q;
  logic [NODE_EDGES-1:0] node_full_f1_q;
  logic [QUEUE_ADDR_W-1:0] node_index_f1_q;
  logic node_advance_f1;
  seam_phase_e node_phase_f1;
  side_e node_side_f1;
  logic node_load_f2;
  node_addr_t node_f2_q;
  logic [EDGE_IDX_W-1:0] node_parent_edge_f2_q;
  logic [NODE_EDGES-1:0] node_full_f2_q;
  logic [QUEUE_ADDR_W-1:0] node_index_f2_q;
  logic node_facing_layer_f2_q;
  logic [MAX_HCOLS-1:0] node_facing_f2_q;
  logic [HcolSlots-1:0] node_facing_pad_f2;
  logic [NODE_EDGES-1:0] node_sent_f2_q;
  logic [NODE_EDGES-1:0] node_read_mask_f2;
  logic [NODE_EDGES-1:0] node_remaining_f2;
  logic [NODE_EDGES-1:0] node_boundary_mask_f2;
  logic [EDGE_IDX_W-1:0] node_next_edge_f2;
  logic [EDGE_IDX_W-1:0] node_boundary_edge_f2;
  logic [RANK_CLASS_W-1:0] node_boundary_class_f2;
  logic [NODE_EDGES-1:0] node_facing_edge_f2;
  logic [NODE_EDGES-1:0] node_facing_set_f2;
  logic [NODE_EDGES-1:0] node_class_mask_f2;
  logic node_done_f2;

  // Pop the next node when the queue RAM is free and the stage after it will be
  assign pop_issue = peel_pop_active_i && peel_pop_queue_ready_i
      && !pop_inflight_q && (!node_valid_f1_q || node_advance_f1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_inflight_q  <= 1'b0;
      node_valid_f1_q <= 1'b0;
    end else if (peel_pop_clear_i) begin
      pop_inflight_q  <= 1'b0;
      node_valid_f1_q <= 1'b0;
    end else begin
      pop_inflight_q <= pop_issue;
      if (pop_inflight_q) begin
        node_valid_f1_q <= 1'b1;
      end else if (node_advance_f1) begin
        node_valid_f1_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_issue) begin
      pop_index_q <= peel_pop_head_i;
    end
    if (pop_inflight_q) begin
      node_f1_q <= queue_pop_node_i;
      node_parent_edge_f1_q <= queue_pop_parent_edge_i;
      node_full_f1_q <= queue_pop_full_i;
      node_index_f1_q <= pop_index_q;
    end
  end

  // Merge state of the popped node's layer
  assign node_phase_f1 = peel_pop_tags_i[node_f1_q.layer].seam_phase;
  assign node_side_f1  = peel_pop_tags_i[node_f1_q.layer].merged_side;

  // Select the candidate edges of the node in stage 2
  always_comb begin
    for (int unsigned i = 0; i < NODE_EDGES; i++) begin
      node_read_mask_f2[i] = adj_pop_exists_i[i] && (adj_pop_far_kind_i[i] == FAR_NODE)
          && (node_parent_edge_f2_q != EDGE_IDX_W'(i))
          && (!adj_pop_owner_i[i] || node_full_f2_q[i]);
      node_boundary_mask_f2[i] = adj_pop_exists_i[i] && (adj_pop_far_kind_i[i] != FAR_NODE)
          && node_full_f2_q[i];
    end
  end

  assign node_remaining_f2 = node_read_mask_f2 & ~node_sent_f2_q;

  always_comb begin
    node_next_edge_f2 = '0;
    for (int i = NODE_EDGES - 1; i >= 0; i--) begin
      if (node_remaining_f2[i]) begin
        node_next_edge_f2 = EDGE_IDX_W'(i);
      end
    end
  end

  // Rank the boundary edges: facing seam edges with the detector set, other edges, the rest. The
  // far half-column of an edge that is no seam edge may lie past the row, so the facing flags are
  // read through a view padded with zeros.
  assign node_facing_pad_f2 = HcolSlots'(node_facing_f2_q);

  always_comb begin
    for (int unsigned i = 0; i < NODE_EDGES; i++) begin
      node_facing_edge_f2[i] = !SEAM_MODE && node_facing_layer_f2_q && (i != int'(EDGE_TD))
          && (i != int'(EDGE_TU)) && (adj_pop_far_kind_i[i] == FAR_SEAM);
      node_facing_set_f2[i] = node_facing_pad_f2[adj_pop_far_node_i[i].hcol];
    end
    if ((node_boundary_mask_f2 & node_facing_edge_f2 & node_facing_set_f2) != '0) begin
      node_boundary_class_f2 = RankFacingSet;
      node_class_mask_f2 = node_boundary_mask_f2 & node_facing_edge_f2 & node_facing_set_f2;
    end else if ((node_boundary_mask_f2 & ~node_facing_edge_f2) != '0) begin
      node_boundary_class_f2 = RankOther;
      node_class_mask_f2 = node_boundary_mask_f2 & ~node_facing_edge_f2;
    end else begin
      node_boundary_class_f2 = RankFacingClear;
      node_class_mask_f2 = node_boundary_mask_f2;
    end
    node_boundary_edge_f2 = '0;
    for (int i = NODE_EDGES - 1; i >= 0; i--) begin
      if (node_class_mask_f2[i]) begin
        node_boundary_edge_f2 = EDGE_IDX_W'(i);
      end
    end
  end

  assign pop_peel_boundary_better_o = node_done_f2 && !peel_pop_rebuild_i
      && (node_boundary_mask_f2 != '0) && (!peel_pop_boundary_found_i
      || ({node_boundary_class_f2, node_f2_q, node_boundary_edge_f2}
      < {peel_pop_boundary_class_i, peel_pop_boundary_node_i, peel_pop_boundary_edge_i}));

  assign pop_peel_edge_want_o = peel_pop_active_i && adj_pop_valid_i && (node_remaining_f2 != '0);
  assign node_done_f2 = peel_pop_active_i && adj_pop_valid_i
      && ((node_remaining_f2 == '0) || (peel_pop_edge_accept_i
      && ((node_remaining_f2 & ~(NODE_EDGES'(1) << node_next_edge_f2)) == '0)));
  assign node_advance_f1 = node_valid_f1_q && (!adj_pop_valid_i || node_done_f2);
  assign node_load_f2 = peel_pop_active_i && (!adj_pop_valid_i || node_done_f2);

  always_ff @(posedge clk_i) begin
    if (node_load_f2) begin
      node_f2_q <= node_f1_q;
      node_parent_edge_f2_q <= node_parent_edge_f1_q;
      node_full_f2_q <= node_full_f1_q;
      node_index_f2_q <= node_index_f1_q;
      node_facing_layer_f2_q <= (node_phase_f1 != SEAM_NONE)
          && (((node_side_f1 == SIDE_NORTH) || (node_side_f1 == SIDE_SOUTH)) != (GRAPH == GRAPH_X));
      node_facing_f2_q <= peel_pop_facing_i[node_f1_q.layer];
      node_sent_f2_q <= '0;
    end else if (peel_pop_edge_accept_i) begin
      node_sent_f2_q[node_next_edge_f2] <= 1'b1;
    end
  end

  assign pop_queue_issue_o = pop_issue;
  assign pop_peel_inflight_o = pop_inflight_q;
  assign pop_adj_valid_o = node_valid_f1_q;
  assign pop_adj_node_o = node_f1_q;
  assign pop_adj_done_o = node_done_f2;
  assign pop_peel_edge_o = node_next_edge_f2;
  assign pop_peel_node_o = node_f2_q;
  assign pop_peel_index_o = node_index_f2_q;
  assign pop_peel_boundary_class_o = node_boundary_class_f2;
  assign pop_peel_boundary_edge_o = node_boundary_edge_f2;

endmodule
