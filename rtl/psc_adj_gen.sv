// Adjacency generator

module psc_adj_gen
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
    // Seam fields of the tags take effect once seam regions are built
    /* verilator lint_off UNUSEDSIGNAL */
    input  layer_tag_t                                 tag_below_i,
    input  layer_tag_t                                 tag_i,
    input  layer_tag_t                                 tag_above_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned PosW = DIST_W;

  // Erasure flags as a square of 16 x 16, zero past the patch, so any 4-bit coordinate selects
  localparam int unsigned GridSide = 1 << DIST_W;

  logic [GridSide-1:0][GridSide-1:0] erasure_grid;

  logic [HCOL_W-1:0] hcol_last;
  logic parity;
  logic [PosW-1:0] position;
  logic row_first;
  logic row_last;
  logic hcol_first;
  logic hcol_end;
  logic layer_first;
  logic layer_last;
  logic node_present;
  logic graph_x;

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

  // Unpack erasure flags of data qubit (i, j) at bit 13 * i + j
  always_comb begin
    erasure_grid = '0;
    for (int unsigned i = 0; i < MAX_DISTANCE; i++) begin
      erasure_grid[i][MAX_DISTANCE-1:0] = erasure_i[i*MAX_DISTANCE+:MAX_DISTANCE];
    end
  end

  // Compare the node against the distance
  assign graph_x = (graph_i == GRAPH_X);
  assign hcol_last = distance_i[DIST_W-1:1] - 1'b1;
  assign parity = node_i.row[0] ^ graph_x;
  assign position = {node_i.hcol, 1'b1} + PosW'(parity);
  assign row_first = (node_i.row == '0);
  assign row_last = (node_i.row == ROW_W'(distance_i));
  assign hcol_first = (node_i.hcol == '0);
  assign hcol_end = (node_i.hcol == hcol_last);
  assign layer_first = (node_i.layer == '0);
  assign layer_last = ({1'b0, node_i.layer} == num_layers_i - 1'b1);
  assign node_present = (node_i.row <= ROW_W'(distance_i)) && (node_i.hcol <= hcol_last)
      && ({1'b0, node_i.layer} < num_layers_i) && !tag_i.absent[graph_i];

  // Time down
  always_comb begin
    far_node[EDGE_TD] = '{layer: node_i.layer - 1'b1, row: node_i.row, hcol: node_i.hcol};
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
    far_node[EDGE_TU] = '{layer: node_i.layer + 1'b1, row: node_i.row, hcol: node_i.hcol};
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

  // Spacelike edges: left ones step h down unless the parity term is set
  for (genvar k = int'(EDGE_UL); k <= int'(EDGE_DR); k++) begin : g_space
    localparam bit Up = (k == int'(EDGE_UL)) || (k == int'(EDGE_UR));
    localparam bit Left = (k == int'(EDGE_UL)) || (k == int'(EDGE_DL));

    logic [DIST_W-1:0] lattice_row;
    logic [DIST_W-1:0] lattice_col;
    logic row_exists;
    logic hcol_low;
    logic hcol_high;

    assign row_exists = Up ? !row_first : !row_last;
    assign hcol_low   = Left && hcol_first && !parity;
    assign hcol_high  = !Left && hcol_end && parity;

    always_comb begin
      far_node[k].layer = node_i.layer;
      far_node[k].row   = Up ? node_i.row - 1'b1 : node_i.row + 1'b1;
      far_node[k].hcol  = Left ? node_i.hcol - HCOL_W'(!parity) : node_i.hcol + HCOL_W'(parity);
      if (!node_present || !row_exists) begin
        far_kind[k] = FAR_NONE;
      end else if (hcol_low) begin
        far_kind[k] = FAR_BOUNDARY_LOW;
      end else if (hcol_high) begin
        far_kind[k] = FAR_BOUNDARY_HIGH;
      end else begin
        far_kind[k] = FAR_NODE;
      end
    end

    // Data qubit in lattice position, transposed for the X graph
    assign lattice_row = Up ? node_i.row - 1'b1 : node_i.row;
    assign lattice_col = Left ? position - 1'b1 : position;
    assign qubit_row[k] = graph_x ? lattice_col : lattice_row;
    assign qubit_col[k] = graph_x ? lattice_row : lattice_col;
    assign zero_weight[k] = erasure_grid[qubit_row[k]][qubit_col[k]];

    // The upper node owns a spacelike edge between two nodes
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

  // Commit region, logical cut and carry row. The carry edge is flagged from both ends: as TU of
  // its layer c - 1 node and as TD of its layer c node.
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

  // Seam-region edges are not generated for tile windows, so no edge crosses a seam or the
  // outcome cut.
  assign seam_o = '0;
  assign outcome_cut_o = '0;

endmodule
