// Seam adjacency generator

module psc_seam_adj
  import psc_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       en_i,
    input  logic                                       valid_i,
    input  graph_e                                     graph_i,
    input  distance_t                                  distance_i,
    input  node_t                                      node_i,
    input  logic       [LAYER_COUNT_W-1:0]             num_layers_i,
    input  logic       [LAYER_COUNT_W-1:0]             commit_layers_i,
    input  logic                                       final_window_i,
    input  layer_tag_t                                 tag_below_i,
    input  layer_tag_t                                 tag_i,
    input  layer_tag_t                                 tag_above_i,
    input  logic       [  DATA_QUBITS-1:0]             erasure_i,
    output logic                                       valid_o,
    output logic                                       node_present_o,
    output logic       [   NODE_EDGES-1:0]             exists_o,
    output far_kind_e  [   NODE_EDGES-1:0]             far_kind_o,
    output node_t      [   NODE_EDGES-1:0]             far_node_o,
    output logic       [   NODE_EDGES-1:0]             owner_o,
    output logic       [   NODE_EDGES-1:0]             zero_weight_o,
    output logic       [   NODE_EDGES-1:0][DIST_W-1:0] qubit_row_o,
    output logic       [   NODE_EDGES-1:0][DIST_W-1:0] qubit_col_o,
    output logic       [   NODE_EDGES-1:0]             committed_o,
    output logic       [   NODE_EDGES-1:0]             cut_o,
    output logic       [   NODE_EDGES-1:0]             carry_o,
    output logic       [   NODE_EDGES-1:0]             seam_o,
    output logic       [   NODE_EDGES-1:0]             outcome_cut_o
);

  // Erasure flags of the virtual row: seam qubit q at bit q, then the two tile-qubit edges, padded
  // so that any 4-bit index selects
  localparam int unsigned ErasureBits = 1 << ROW_W;

  logic measured;
  logic [ROW_W-1:0] node_last;
  logic node_first;
  logic node_end;
  logic layer_first;
  logic layer_last;
  logic node_present;

  logic [NODE_EDGES-1:0] exists;
  far_kind_e [NODE_EDGES-1:0] far_kind;
  node_t [NODE_EDGES-1:0] far_node;
  logic [NODE_EDGES-1:0] owner;
  logic [NODE_EDGES-1:0] zero_weight;
  logic [NODE_EDGES-1:0][DIST_W-1:0] qubit_row;
  logic [NODE_EDGES-1:0][DIST_W-1:0] qubit_col;
  logic [NODE_EDGES-1:0][LAYER_COUNT_W-1:0] edge_layer;
  logic [NODE_EDGES-1:0] committed;
  logic [NODE_EDGES-1:0] cut;
  logic [NODE_EDGES-1:0] carry;

  // Measured graph from the merged side of the virtual tag: east for ZZ, south for XX
  assign measured = (graph_i == GRAPH_X) == (tag_i.merged_side == SIDE_SOUTH);

  // Seam nodes k = 0 to d, chain nodes k' = 0 to d - 2
  assign node_last = measured ? ROW_W'(distance_i) : ROW_W'(distance_i) - ROW_W'(2);
  assign node_first = (node_i.row == '0);
  assign node_end = (node_i.row == node_last);
  assign layer_first = (node_i.layer == '0);
  assign layer_last = ({1'b0, node_i.layer} == num_layers_i - 1'b1);
  assign node_present = (node_i.row <= node_last) && (node_i.hcol == '0)
      && ({1'b0, node_i.layer} < num_layers_i) && !tag_i.absent[graph_i];

  // Time down
  always_comb begin
    far_node[EDGE_TD] = '{layer: node_i.layer - 1'b1, row: node_i.row, hcol: '0};
    if (!node_present) begin
      far_kind[EDGE_TD] = FAR_NONE;
    end else if (tag_i.bottom[graph_i]) begin
      far_kind[EDGE_TD] = FAR_TIME_BOUNDARY;
    end else if (layer_first) begin
      far_kind[EDGE_TD] = FAR_NONE;
    end else if (tag_below_i.absent[graph_i]) begin
      far_kind[EDGE_TD] = FAR_TIME_BOUNDARY;
    end else begin
      far_kind[EDGE_TD] = FAR_NODE;
    end
  end

  // Time up
  always_comb begin
    far_node[EDGE_TU] = '{layer: node_i.layer + 1'b1, row: node_i.row, hcol: '0};
    if (!node_present) begin
      far_kind[EDGE_TU] = FAR_NONE;
    end else if (tag_i.top[graph_i]) begin
      far_kind[EDGE_TU] = FAR_TIME_BOUNDARY;
    end else if (layer_last) begin
      far_kind[EDGE_TU] = final_window_i ? FAR_NONE : FAR_OPEN_TOP;
    end else if (tag_above_i.absent[graph_i]) begin
      far_kind[EDGE_TU] = FAR_TIME_BOUNDARY;
    end else begin
      far_kind[EDGE_TU] = FAR_NODE;
    end
  end

  // Seam-qubit edge to k - 1 in the UR position, whose far index is DL as the engine mirrors
  // indices; the chain's first node ends on the low boundary instead
  always_comb begin
    far_node[EDGE_UR] = '{layer: node_i.layer, row: node_i.row - 1'b1, hcol: '0};
    if (!node_present || (node_first && measured)) begin
      far_kind[EDGE_UR] = FAR_NONE;
    end else if (node_first) begin
      far_kind[EDGE_UR] = FAR_BOUNDARY_LOW;
    end else begin
      far_kind[EDGE_UR] = FAR_NODE;
    end
  end

  // Seam-qubit edge to k + 1; the chain's last node ends on the high boundary instead
  always_comb begin
    far_node[EDGE_DL] = '{layer: node_i.layer, row: node_i.row + 1'b1, hcol: '0};
    if (!node_present || (node_end && measured)) begin
      far_kind[EDGE_DL] = FAR_NONE;
    end else if (node_end) begin
      far_kind[EDGE_DL] = FAR_BOUNDARY_HIGH;
    end else begin
      far_kind[EDGE_DL] = FAR_NODE;
    end
  end

  // Tile-qubit boundary edges of the chain's end nodes
  assign far_node[EDGE_UL] = '{layer: node_i.layer, row: node_i.row, hcol: '0};
  assign far_node[EDGE_DR] = '{layer: node_i.layer, row: node_i.row, hcol: '0};
  assign far_kind[EDGE_UL] = (node_present && !measured && node_first) ? FAR_BOUNDARY_LOW
      : FAR_NONE;
  assign far_kind[EDGE_DR] = (node_present && !measured && node_end) ? FAR_BOUNDARY_HIGH : FAR_NONE;

  for (genvar k = int'(EDGE_UL); k <= int'(EDGE_DR); k++) begin : g_space
    localparam bit Up = (k == int'(EDGE_UL)) || (k == int'(EDGE_UR));

    logic [ErasureBits-1:0] erasure_flags;
    logic [ROW_W-1:0] erasure_bit;

    // Select the erasure bit: seam qubit k - 1 and k of a seam node, k' and k' + 1 of a chain node
    always_comb begin
      case (k)
        int'(EDGE_UR): erasure_bit = measured ? node_i.row - 1'b1 : node_i.row;
        int'(EDGE_DL): erasure_bit = measured ? node_i.row : node_i.row + 1'b1;
        int'(EDGE_UL): erasure_bit = ROW_W'(SEAM_QUBITS);
        default: erasure_bit = ROW_W'(SEAM_QUBITS + 1);
      endcase
    end

    // Report the virtual qubit: row 0 for seam qubits, row 1 for the tile-qubit edges
    assign erasure_flags = erasure_i[ErasureBits-1:0];
    assign qubit_row[k] = DIST_W'(erasure_bit >= ROW_W'(SEAM_QUBITS));
    assign qubit_col[k] = (erasure_bit >= ROW_W'(SEAM_QUBITS)) ? erasure_bit - ROW_W'(SEAM_QUBITS)
        : erasure_bit;
    assign zero_weight[k] = erasure_flags[erasure_bit];

    // The node with the lower address owns an edge between two nodes
    assign owner[k] = !Up || (far_kind[k] != FAR_NODE);
    assign edge_layer[k] = {1'b0, node_i.layer};
  end

  // Timelike edges: the lower layer owns, an erased round on either end zeroes the weight
  assign qubit_row[EDGE_TD] = '0;
  assign qubit_col[EDGE_TD] = '0;
  assign owner[EDGE_TD] = (far_kind[EDGE_TD] != FAR_NODE);
  assign zero_weight[EDGE_TD] = tag_i.erased
      || ((far_kind[EDGE_TD] == FAR_NODE) && tag_below_i.erased);
  assign edge_layer[EDGE_TD] = {1'b0, far_node[EDGE_TD].layer};

  assign qubit_row[EDGE_TU] = '0;
  assign qubit_col[EDGE_TU] = '0;
  assign owner[EDGE_TU] = 1'b1;
  assign zero_weight[EDGE_TU] = tag_i.erased
      || ((far_kind[EDGE_TU] == FAR_NODE) && tag_above_i.erased);
  assign edge_layer[EDGE_TU] = {1'b0, node_i.layer};

  // Commit region, byproduct cut and carry row, as for tile windows
  for (genvar k = 0; k < NODE_EDGES; k++) begin : g_commit
    localparam bit Space = (k != int'(EDGE_TD)) && (k != int'(EDGE_TU));

    // A timelike edge down counts as the layer below only when it ends on a node
    logic [LAYER_COUNT_W-1:0] commit_layer;

    assign exists[k] = (far_kind[k] != FAR_NONE);
    assign commit_layer = ((k == int'(EDGE_TD)) && (far_kind[k] != FAR_NODE)) ? {1'b0, node_i.layer}
        : edge_layer[k];
    assign committed[k] = exists[k] && (commit_layer < commit_layers_i);
    assign cut[k] = Space && committed[k] && (far_kind[k] == FAR_BOUNDARY_LOW);
    assign carry[k] = committed[k] && (far_kind[k] == FAR_NODE)
        && (((k == int'(EDGE_TU)) && ({1'b0, node_i.layer} == commit_layers_i - 1'b1))
        || ((k == int'(EDGE_TD)) && ({1'b0, node_i.layer} == commit_layers_i)));
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else if (en_i) begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      node_present_o <= node_present;
      exists_o <= exists;
      far_kind_o <= far_kind;
      far_node_o <= far_node;
      owner_o <= owner;
      zero_weight_o <= zero_weight & exists;
      qubit_row_o <= qubit_row;
      qubit_col_o <= qubit_col;
      committed_o <= committed;
      cut_o <= cut;
      carry_o <= carry;
    end
  end

  // Seam windows have no seam edges of their own; the outcome cut is the time boundary of the
  // measured graph's bottom layer and is counted in the offset parity
  assign seam_o = '0;
  assign outcome_cut_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{erasure_i[DATA_QUBITS-1:ErasureBits], tag_below_i, tag_i, tag_above_i};

endmodule
