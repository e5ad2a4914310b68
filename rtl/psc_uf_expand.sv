// Node expansion into table operations

module psc_uf_expand
  import psc_pkg::*;
  import psc_uf_pkg::*;
#(
    parameter graph_e GRAPH = GRAPH_Z,
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Window and phase
    input phase_e                       phase_i,
    input dec_job_t                     job_i,
    input layer_tag_t [ MAX_LAYERS-1:0] tags_i,
    input logic       [DATA_QUBITS-1:0] erasure_i,

    // Zero-weight scan of the offered layer
    input  logic               scan_valid_i,
    input  logic [LAYER_W-1:0] scan_layer_i,
    output logic               scan_ack_o,
    output logic               scan_active_o,

    // List nodes of pass B
    input  logic         node_valid_i,
    input  queue_entry_t node_i,
    output logic         node_take_o,

    // Table operations, one a cycle
    output logic   op_valid_o,
    output uf_op_t op_o,
    input  logic   op_grant_i,

    output logic idle_o
);

  localparam int unsigned ExpandW = NODE_EDGES + 2;
  localparam int unsigned ExpandOwn = NODE_EDGES;
  localparam int unsigned ExpandNop = NODE_EDGES + 1;

  logic scan_phase;
  logic expand_phase;

  assign scan_phase   = (phase_i == PH_SCAN);
  assign expand_phase = scan_phase || (phase_i == PH_PASS_B);

  // Stages: pre (node and tags), adjacency, expansion
  logic pre_valid_q;
  node_t pre_node_q;
  logic pre_expand_q;
  layer_tag_t pre_tag_below_q;
  layer_tag_t pre_tag_q;
  layer_tag_t pre_tag_above_q;
  logic adj_en;
  logic adj_valid;
  node_t adj_node_q;
  logic adj_expand_q;
  logic adj_present;
  logic [NODE_EDGES-1:0] adj_exists;
  far_kind_e [NODE_EDGES-1:0] adj_far_kind;
  node_t [NODE_EDGES-1:0] adj_far_node;
  logic [NODE_EDGES-1:0] adj_owner;
  logic [NODE_EDGES-1:0] adj_zero_weight;
  logic [NODE_EDGES-1:0][DIST_W-1:0] adj_qubit_row;
  logic [NODE_EDGES-1:0][DIST_W-1:0] adj_qubit_col;
  logic [NODE_EDGES-1:0] adj_committed;
  logic [NODE_EDGES-1:0] adj_cut;
  logic [NODE_EDGES-1:0] adj_carry;
  logic [NODE_EDGES-1:0] adj_seam;
  logic [NODE_EDGES-1:0] adj_outcome_cut;

  logic exp_empty;
  logic [ExpandW-1:0] exp_pending_q;
  logic exp_first_q;
  logic exp_scan_q;
  node_addr_t exp_node_q;
  logic [NODE_EDGES-1:0] exp_mask_q;
  logic [NODE_EDGES-1:0] exp_boundary_q;
  node_addr_t [NODE_EDGES-1:0] exp_far_q;

  logic source_valid;
  node_t source_node;
  logic source_expand;
  logic pre_load;

  assign exp_empty = (exp_pending_q == '0);
  assign adj_en = !adj_valid || exp_empty || flush_i;
  assign pre_load = source_valid && (!pre_valid_q || adj_en);

  // Scan iterator over the rows and half-columns of the offered layer
  logic scan_active_q;
  logic scan_iterated_q;
  logic scan_acked_q;
  logic [ROW_W-1:0] scan_row_q;
  logic [HCOL_W-1:0] scan_hcol_q;
  logic [HCOL_W-1:0] hcol_last;
  logic scan_last;

  assign hcol_last = job_i.distance[DIST_W-1:1] - 1'b1;
  assign scan_last = (scan_row_q == ROW_W'(job_i.distance)) && (scan_hcol_q == hcol_last);

  always_comb begin
    source_valid  = 1'b0;
    source_node   = '{layer: scan_layer_i, row: scan_row_q, hcol: scan_hcol_q};
    source_expand = 1'b1;
    if (scan_phase) begin
      source_valid = scan_active_q;
    end else if (phase_i == PH_PASS_B) begin
      source_valid  = node_valid_i;
      source_node   = node_t'(node_i.node);
      source_expand = node_i.odd;
    end
  end

  assign node_take_o = (phase_i == PH_PASS_B) && pre_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_node_q <= '0;
      pre_expand_q <= 1'b0;
      pre_tag_below_q <= '0;
      pre_tag_q <= '0;
      pre_tag_above_q <= '0;
    end else if (flush_i) begin
      pre_valid_q <= 1'b0;
    end else if (!pre_valid_q || adj_en) begin
      pre_valid_q <= source_valid;
      if (source_valid) begin
        pre_node_q <= source_node;
        pre_expand_q <= source_expand;
        pre_tag_below_q <= tags_i[source_node.layer-1'b1];
        pre_tag_q <= tags_i[source_node.layer];
        pre_tag_above_q <= tags_i[source_node.layer+1'b1];
      end
    end
  end

  // Tile graphs, or the seam graphs in a seam decoder
  psc_adj_select #(
      .SEAM_MODE(SEAM_MODE)
  ) u_adj (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .en_i           (adj_en),
      .valid_i        (pre_valid_q && !flush_i),
      .graph_i        (GRAPH),
      .distance_i     (job_i.distance),
      .node_i         (pre_node_q),
      .num_layers_i   (job_i.num_layers),
      .commit_layers_i(job_i.commit_layers),
      .final_window_i (job_i.final_window),
      .tag_below_i    (pre_tag_below_q),
      .tag_i          (pre_tag_q),
      .tag_above_i    (pre_tag_above_q),
      .erasure_i      (scan_phase ? erasure_i : '0),
      .valid_o        (adj_valid),
      .node_present_o (adj_present),
      .exists_o       (adj_exists),
      .far_kind_o     (adj_far_kind),
      .far_node_o     (adj_far_node),
      .owner_o        (adj_owner),
      .zero_weight_o  (adj_zero_weight),
      .qubit_row_o    (adj_qubit_row),
      .qubit_col_o    (adj_qubit_col),
      .committed_o    (adj_committed),
      .cut_o          (adj_cut),
      .carry_o        (adj_carry),
      .seam_o         (adj_seam),
      .outcome_cut_o  (adj_outcome_cut)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_node_q   <= '0;
      adj_expand_q <= 1'b0;
    end else if (adj_en) begin
      adj_node_q   <= pre_node_q;
      adj_expand_q <= pre_expand_q;
    end
  end

  // Expand one node: grow owned edges in its own word, the others in the far words
  logic [ExpandW-1:0] load_pending;
  logic [NODE_EDGES-1:0] load_own;
  logic [NODE_EDGES-1:0] load_zero;
  logic [NODE_EDGES-1:0] load_boundary;
  logic exp_load;

  always_comb begin
    load_own  = adj_exists & adj_owner;
    load_zero = adj_zero_weight & adj_exists & adj_owner;
    for (int e = 0; e < NODE_EDGES; e++) begin
      load_boundary[e] = (adj_far_kind[e] != FAR_NODE);
    end
    load_pending = '0;
    if (scan_phase) begin
      load_pending[ExpandOwn] = adj_present && (load_zero != '0);
    end else if (!adj_expand_q) begin
      load_pending[ExpandNop] = 1'b1;
    end else begin
      load_pending[ExpandOwn] = (load_own != '0);
      load_pending[NODE_EDGES-1:0] = adj_exists & ~adj_owner;
    end
  end

  // A stop empties every stage, so no node of a stopped decode reaches the next one
  assign exp_load = adj_valid && exp_empty && !flush_i && expand_phase;

  logic [ExpandW-1:0] exp_pick;
  logic [EDGE_IDX_W-1:0] exp_edge;

  always_comb begin
    exp_pick = '0;
    exp_edge = '0;
    if (exp_pending_q[ExpandNop]) begin
      exp_pick[ExpandNop] = 1'b1;
    end else if (exp_pending_q[ExpandOwn]) begin
      exp_pick[ExpandOwn] = 1'b1;
    end else begin
      for (int e = NODE_EDGES - 1; e >= 0; e--) begin
        if (exp_pending_q[e]) begin
          exp_pick = '0;
          exp_pick[e] = 1'b1;
          exp_edge = EDGE_IDX_W'(e);
        end
      end
    end
  end

  // Next operation of the node being expanded
  always_comb begin
    logic last;
    last = (exp_pending_q & ~exp_pick) == '0;
    op_o = '0;
    op_o.node = exp_node_q;
    op_o.first = exp_first_q;
    op_o.last = last;
    if (exp_pick[ExpandNop]) begin
      op_o.kind = UOP_NOP;
      op_o.push = 1'b1;
    end else if (exp_pick[ExpandOwn]) begin
      op_o.kind = exp_scan_q ? UOP_SET_FULL : UOP_GROW_OWN;
      op_o.addr = exp_node_q;
      op_o.mask = exp_mask_q;
      op_o.boundary = exp_boundary_q;
      op_o.far_nodes = exp_far_q;
      op_o.push = !exp_scan_q && last;
    end else begin
      op_o.kind = UOP_GROW_FAR;
      for (int e = 0; e < NODE_EDGES; e++) begin
        if (exp_pick[e]) begin
          op_o.addr = exp_far_q[e];
        end
      end
      op_o.edge_idx = EDGE_IDX_W'(EDGE_TU) - exp_edge;
      op_o.push = last;
    end
  end

  assign op_valid_o = !exp_empty && expand_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_pending_q <= '0;
      exp_first_q <= 1'b0;
      exp_scan_q <= 1'b0;
      exp_node_q <= '0;
      exp_mask_q <= '0;
      exp_boundary_q <= '0;
      exp_far_q <= '0;
    end else if (flush_i) begin
      exp_pending_q <= '0;
    end else if (exp_load) begin
      exp_pending_q <= load_pending;
      exp_first_q <= 1'b1;
      exp_scan_q <= scan_phase;
      exp_node_q <= adj_node_q;
      exp_mask_q <= scan_phase ? load_zero : load_own;
      exp_boundary_q <= load_boundary;
      for (int e = 0; e < NODE_EDGES; e++) begin
        exp_far_q[e] <= adj_far_node[e];
      end
    end else if (op_grant_i) begin
      exp_pending_q <= exp_pending_q & ~exp_pick;
      exp_first_q   <= 1'b0;
    end
  end

  // Step through the offered layer once, then acknowledge it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_iterated_q <= 1'b0;
      scan_acked_q <= 1'b0;
      scan_row_q <= '0;
      scan_hcol_q <= '0;
    end else if (!scan_phase) begin
      scan_active_q <= 1'b0;
      scan_iterated_q <= 1'b0;
      scan_acked_q <= 1'b0;
    end else begin
      if (!scan_valid_i) begin
        scan_acked_q <= 1'b0;
        scan_iterated_q <= 1'b0;
      end else if (!scan_active_q && !scan_iterated_q && !scan_acked_q) begin
        scan_active_q <= 1'b1;
        scan_row_q <= '0;
        scan_hcol_q <= '0;
      end else if (scan_active_q && pre_load) begin
        if (scan_last) begin
          scan_active_q   <= 1'b0;
          scan_iterated_q <= 1'b1;
        end else if (scan_hcol_q == hcol_last) begin
          scan_hcol_q <= '0;
          scan_row_q  <= scan_row_q + 1'b1;
        end else begin
          scan_hcol_q <= scan_hcol_q + 1'b1;
        end
      end else if (scan_ack_o) begin
        scan_acked_q <= 1'b1;
        scan_iterated_q <= 1'b0;
      end
    end
  end

  // The erasure flags are free once the last node of the layer has entered the adjacency stage
  assign scan_ack_o = scan_phase && scan_valid_i && scan_iterated_q && !pre_valid_q;
  assign scan_active_o = scan_active_q;
  assign idle_o = !pre_valid_q && !adj_valid && exp_empty;

  // Report-only outputs of the adjacency generator
  logic unused_adj;
  assign unused_adj = ^{adj_qubit_row, adj_qubit_col, adj_committed, adj_cut, adj_carry, adj_seam,
                        adj_outcome_cut, job_i.tile, job_i.first_round, job_i.clear_carry};

endmodule
