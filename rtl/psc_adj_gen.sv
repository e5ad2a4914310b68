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
    // Slot, owner and readout fields of the tags belong to the seam store and the frame unit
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
  logic [NODE_EDGES-1:0] committed;
  logic [NODE_EDGES-1:0] cut;
  logic [NODE_EDGES-1:0] carry;
  logic [NODE_EDGES-1:0] seam;
  logic [NODE_EDGES-1:0] outcome_cut;
  logic [NODE_EDGES-1:0] low_boundary;

  // Merge state of the layer and of its neighbours
  logic merge_here;
  logic measured_here;
  logic facing_here;
  logic seam_space;
  logic cut_space;
  logic [ROW_W-1:0] facing_row;
  logic seam_role;
  logic facing_below;
  logic facing_above;

  // Measured graph of a merged side: Z for a west or east edge, X for a north or south edge
  function automatic logic side_measures(input side_e side, input graph_e graph);
    return (graph == GRAPH_X) == ((side == SIDE_NORTH) || (side == SIDE_SOUTH));
  endfunction

  // Facing plaquette row of the other graph: row d on an east or south edge, else row 0
  function automatic logic [ROW_W-1:0] side_facing_row(input side_e side, input distance_t d);
    return ((side == SIDE_EAST) || (side == SIDE_SOUTH)) ? ROW_W'(d) : '0;
  endfunction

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
      && ({1'b0, node_i.layer} < num_layers_i) && !tag_i.absent[graph_i] && !facing_here;

  // Seam region of the layer: facing-row nodes of rounds S to E belong to the seam window
  assign merge_here = (tag_i.seam_phase != SEAM_NONE);
  assign measured_here = side_measures(tag_i.merged_side, graph_i);
  assign facing_row = side_facing_row(tag_i.merged_side, distance_i);
  assign facing_here = merge_here && !measured_here && (node_i.row == facing_row);
  assign seam_space = (tag_i.seam_phase == SEAM_MERGED) && measured_here;
  assign cut_space = (tag_i.seam_phase == SEAM_FIRST) && measured_here;

  // Role t of seam node k = p + ((p + t) mod 2): 1 on the east tile of ZZ and the north tile of XX
  assign seam_role = (tag_i.merged_side == SIDE_WEST) || (tag_i.merged_side == SIDE_SOUTH);

  // Timelike edges into the facing row of round E below and round S above
  assign facing_below = (tag_below_i.seam_phase == SEAM_SPLIT) && !side_measures(
      tag_below_i.merged_side, graph_i
  ) && (node_i.row == side_facing_row(
      tag_below_i.merged_side, distance_i
  ));
  assign facing_above = (tag_above_i.seam_phase == SEAM_FIRST) && !side_measures(
      tag_above_i.merged_side, graph_i
  ) && (node_i.row == side_facing_row(
      tag_above_i.merged_side, distance_i
  ));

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
    end else if (facing_below) begin
      far_kind[EDGE_TD] = FAR_SEAM;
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
    end else if (facing_above) begin
      far_kind[EDGE_TU] = FAR_SEAM;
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
    logic merged_edge;
    logic [ROW_W-1:0] far_row;
    logic [ROW_W-1:0] seam_node;

    assign row_exists = Up ? !row_first : !row_last;
    assign hcol_low   = Left && hcol_first && !parity;
    assign hcol_high  = !Left && hcol_end && parity;
    assign far_row    = Up ? node_i.row - 1'b1 : node_i.row + 1'b1;

    // Boundary edge on the merged edge of the measured graph
    assign merged_edge = (facing_row != '0) ? hcol_high : hcol_low;
    assign seam_node = lattice_row + ROW_W'(lattice_row[0] ^ seam_role);

    always_comb begin
      far_node[k].layer = node_i.layer;
      far_node[k].row = far_row;
      far_node[k].hcol = Left ? node_i.hcol - HCOL_W'(!parity) : node_i.hcol + HCOL_W'(parity);
      seam[k] = 1'b0;
      outcome_cut[k] = 1'b0;
      if (!node_present || !row_exists) begin
        far_kind[k] = FAR_NONE;
      end else if (seam_space && merged_edge) begin
        far_kind[k] = FAR_SEAM;
        far_node[k].row = seam_node;
        far_node[k].hcol = '0;
        seam[k] = 1'b1;
      end else if (hcol_low) begin
        far_kind[k] = FAR_BOUNDARY_LOW;
        outcome_cut[k] = cut_space && merged_edge;
      end else if (hcol_high) begin
        far_kind[k] = FAR_BOUNDARY_HIGH;
        outcome_cut[k] = cut_space && merged_edge;
      end else if (merge_here && !measured_here && (far_row == facing_row)) begin
        far_kind[k] = FAR_SEAM;
        seam[k] = 1'b1;
      end else begin
        far_kind[k] = FAR_NODE;
      end
    end
    assign low_boundary[k] = node_present && row_exists && hcol_low;

    // Data qubit in lattice position, transposed for the X graph
    assign lattice_row = Up ? node_i.row - 1'b1 : node_i.row;
    assign lattice_col = Left ? position - 1'b1 : position;
    assign qubit_row[k] = graph_x ? lattice_col : lattice_row;
    assign qubit_col[k] = graph_x ? lattice_row : lattice_col;
    assign zero_weight[k] = erasure_grid[qubit_row[k]][qubit_col[k]];

    // The upper node owns a spacelike edge between two nodes
    assign owner[k] = !Up || (far_kind[k] != FAR_NODE);
  end

  // Timelike edges: the lower layer owns, an erased round on either end zeroes the weight
  assign qubit_row[EDGE_TD] = '0;
  assign qubit_col[EDGE_TD] = '0;
  assign owner[EDGE_TD] = (far_kind[EDGE_TD] != FAR_NODE);
  assign zero_weight[EDGE_TD] = tag_i.erased || (((far_kind[EDGE_TD] == FAR_NODE)
      || (far_kind[EDGE_TD] == FAR_SEAM)) && tag_below_i.erased);

  assign qubit_row[EDGE_TU] = '0;
  assign qubit_col[EDGE_TU] = '0;
  assign owner[EDGE_TU] = 1'b1;
  assign zero_weight[EDGE_TU] = tag_i.erased || (((far_kind[EDGE_TU] == FAR_NODE)
      || (far_kind[EDGE_TU] == FAR_SEAM)) && tag_above_i.erased);

  assign seam[EDGE_TD] = (far_kind[EDGE_TD] == FAR_SEAM);
  assign seam[EDGE_TU] = (far_kind[EDGE_TU] == FAR_SEAM);
  assign outcome_cut[EDGE_TD] = 1'b0;
  assign outcome_cut[EDGE_TU] = 1'b0;
  assign low_boundary[EDGE_TD] = 1'b0;
  assign low_boundary[EDGE_TU] = 1'b0;

  // Commit region, logical cut and carry row. The carry edge is flagged from both ends: as TU of
  // its layer c - 1 node and as TD of its layer c node. The timelike flags are written out from
  // the rules of the far kind, so that the tag bits, which come late from the layer lookups, meet
  // them in a few gates.
  logic layer_below_commit;
  logic layer_at_commit;
  logic layer_under_commit;
  logic down_exists;
  logic down_open;
  logic up_exists;
  logic up_node;

  assign layer_below_commit = ({1'b0, node_i.layer} < commit_layers_i);
  assign layer_at_commit = ({1'b0, node_i.layer} == commit_layers_i);
  assign layer_under_commit = ({1'b0, node_i.layer} == commit_layers_i - 1'b1);

  // Time down ends on a node or the seam when no time boundary and no first layer stops it. A
  // node end counts as the layer below, and a seam end of layer c, whose layer c - 1 is the split
  // round E, is committed too; both carry at layer c.
  assign down_exists = node_present && (tag_i.bottom[graph_i] || !layer_first);
  assign down_open = node_present && !tag_i.bottom[graph_i] && !layer_first
      && !tag_below_i.absent[graph_i];

  // Time up ends on a node unless a boundary, the last layer or the facing row of round S above
  // stops it
  assign up_exists = node_present && (tag_i.top[graph_i] || !layer_last || !final_window_i);
  assign up_node = node_present && !tag_i.top[graph_i] && !layer_last
      && !tag_above_i.absent[graph_i] && !facing_above;

  for (genvar k = 0; k < NODE_EDGES; k++) begin : g_commit
    assign exists[k] = (far_kind[k] != FAR_NONE);
    assign cut[k] = committed[k] && low_boundary[k];

    if (k == int'(EDGE_TD)) begin : g_down
      assign committed[k] = down_exists && (layer_below_commit || (layer_at_commit
          && !tag_i.bottom[graph_i] && !tag_below_i.absent[graph_i]));
      assign carry[k] = down_open && layer_at_commit;
    end else if (k == int'(EDGE_TU)) begin : g_up
      assign committed[k] = up_exists && layer_below_commit;
      assign carry[k] = up_node && layer_under_commit;
    end else begin : g_spacelike
      assign committed[k] = exists[k] && layer_below_commit;
      assign carry[k] = 1'b0;
    end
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
      seam_o <= seam;
      outcome_cut_o <= outcome_cut;
    end
  end

endmodule
