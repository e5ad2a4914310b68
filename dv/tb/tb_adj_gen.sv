// Adjacency generator testbench

module tb_adj_gen;
  import psc_pkg::*;

  localparam int unsigned Corners = MAX_DISTANCE + 1;
  localparam int unsigned RandomWindows = 6;
  localparam int unsigned NodeRows = 1 << ROW_W;
  localparam int unsigned NodeHcols = 1 << HCOL_W;

  // Expected spacelike edge of a node, built from the stabilizer supports
  typedef struct {
    bit exists;
    far_kind_e kind;
    int far_row;
    int far_hcol;
    int qubit_row;
    int qubit_col;
    bit owner;
  } space_edge_t;

  // Window under test
  typedef struct {
    int num_layers;
    int commit_layers;
    bit final_window;
  } window_t;

  // Merge in the window: first merged layer S, split layer E, merged side of the tile
  typedef struct {
    bit active;
    int first;
    int split;
    side_e side;
  } merge_t;

  logic clk;
  logic rst_n;
  logic en;
  logic valid_in;
  graph_e graph;
  distance_t distance;
  node_t node;
  logic [LAYER_COUNT_W-1:0] num_layers;
  logic [LAYER_COUNT_W-1:0] commit_layers;
  logic final_window;
  layer_tag_t tag_below;
  layer_tag_t tag;
  layer_tag_t tag_above;
  logic [DATA_QUBITS-1:0] erasure;

  logic valid_out;
  logic node_present;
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

  // Patch model of one distance and graph
  bit stabilizer[Corners][Corners];
  bit corner_is_node[Corners][Corners];
  int corner_row[Corners][Corners];
  int corner_hcol[Corners][Corners];
  bit node_valid[NodeRows][NodeHcols];
  int node_corner_r[NodeRows][NodeHcols];
  int node_corner_c[NodeRows][NodeHcols];
  space_edge_t space_edges[NodeRows][NodeHcols][NODE_EDGES];

  // Window state
  layer_tag_t tags[MAX_LAYERS];
  logic [DATA_QUBITS-1:0] erasures[MAX_LAYERS];

  // Merge of the window and its expected seam graph
  merge_t merge;
  int measured_graph;
  bit facing_node[NodeRows][NodeHcols];

  int passed;
  int failed;
  int seed;
  int seen_seam_space;
  int seen_seam_time;
  int seen_outcome_cut;
  int seen_split_carry;
  int seen_absent_facing;

  psc_adj_gen u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .en_i           (en),
      .valid_i        (valid_in),
      .graph_i        (graph),
      .distance_i     (distance),
      .node_i         (node),
      .num_layers_i   (num_layers),
      .commit_layers_i(commit_layers),
      .final_window_i (final_window),
      .tag_below_i    (tag_below),
      .tag_i          (tag),
      .tag_above_i    (tag_above),
      .erasure_i      (erasure),
      .valid_o        (valid_out),
      .node_present_o (node_present),
      .exists_o       (exists),
      .far_kind_o     (far_kind),
      .far_node_o     (far_node),
      .owner_o        (owner),
      .zero_weight_o  (zero_weight),
      .qubit_row_o    (qubit_row),
      .qubit_col_o    (qubit_col),
      .committed_o    (committed),
      .cut_o          (cut),
      .carry_o        (carry),
      .seam_o         (seam),
      .outcome_cut_o  (outcome_cut)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Mark the stabilizer corners of the patch
  function automatic void build_patch(int d);
    for (int r = 0; r < Corners; r++) begin
      for (int c = 0; c < Corners; c++) begin
        bit bulk;
        bit x_edge;
        bit z_edge;
        bulk = (r >= 1) && (r <= d - 1) && (c >= 1) && (c <= d - 1);
        x_edge = ((c == 0) && (r % 2 == 0) && (r >= 2) && (r <= d - 1))
            || ((c == d) && (r % 2 == 1) && (r >= 1) && (r <= d - 2));
        z_edge = ((r == 0) && (c % 2 == 1) && (c >= 1) && (c <= d - 2))
            || ((r == d) && (c % 2 == 0) && (c >= 2) && (c <= d - 1));
        stabilizer[r][c] = (r <= d) && (c <= d) && (bulk || x_edge || z_edge);
      end
    end
  endfunction

  // Place the corners of one type on graph coordinates, through the node table of the spec
  function automatic void build_nodes(int d, int g);
    int count;
    count = 0;
    for (int row = 0; row < NodeRows; row++) begin
      for (int h = 0; h < NodeHcols; h++) begin
        node_valid[row][h] = 1'b0;
      end
    end
    for (int r = 0; r < Corners; r++) begin
      for (int c = 0; c < Corners; c++) begin
        corner_is_node[r][c] = 1'b0;
        if (stabilizer[r][c] && ((r + c) % 2 == ((g == 0) ? 1 : 0))) begin
          int row;
          int along;
          int h;
          row = (g == 0) ? r : c;
          along = (g == 0) ? c : r;
          h = (along - 1 - ((row + g) % 2)) / 2;
          if ((along - 1 - ((row + g) % 2)) % 2 != 0 || h < 0 || row > d || h > (d - 3) / 2) begin
            $error("d=%0d g=%0d: corner P(%0d, %0d) has no node position", d, g, r, c);
            failed++;
          end else if (node_valid[row][h]) begin
            $error("d=%0d g=%0d: corner P(%0d, %0d) shares node (%0d, %0d)", d, g, r, c, row, h);
            failed++;
          end else begin
            corner_is_node[r][c] = 1'b1;
            corner_row[r][c] = row;
            corner_hcol[r][c] = h;
            node_valid[row][h] = 1'b1;
            node_corner_r[row][h] = r;
            node_corner_c[row][h] = c;
            count++;
          end
        end
      end
    end
    if (count != (d * d - 1) / 2) begin
      $error("d=%0d g=%0d: %0d stabilizers of the type, expected %0d", d, g, count,
             (d * d - 1) / 2);
      failed++;
    end
  endfunction

  // For each data qubit, find the corners of the graph's type that act on it
  function automatic void build_space_edges(int d, int g);
    for (int row = 0; row < NodeRows; row++) begin
      for (int h = 0; h < NodeHcols; h++) begin
        for (int k = 0; k < NODE_EDGES; k++) begin
          space_edges[row][h][k].exists = 1'b0;
        end
      end
    end
    for (int i = 0; i < d; i++) begin
      for (int j = 0; j < d; j++) begin
        int cr[2];
        int cc[2];
        int found;
        found = 0;
        for (int dr = 0; dr < 2; dr++) begin
          for (int dc = 0; dc < 2; dc++) begin
            if (corner_is_node[i+dr][j+dc]) begin
              if (found < 2) begin
                cr[found] = i + dr;
                cc[found] = j + dc;
              end
              found++;
            end
          end
        end
        if (found < 1 || found > 2) begin
          $error("d=%0d g=%0d: qubit (%0d, %0d) has %0d corners of the type", d, g, i, j, found);
          failed++;
        end else begin
          for (int e = 0; e < found; e++) begin
            int row;
            int h;
            int corner_lattice_row;
            int corner_lattice_col;
            int qubit_lattice_row;
            int qubit_lattice_col;
            int index;
            space_edge_t entry;
            row = corner_row[cr[e]][cc[e]];
            h = corner_hcol[cr[e]][cc[e]];
            corner_lattice_row = (g == 0) ? cr[e] : cc[e];
            corner_lattice_col = (g == 0) ? cc[e] : cr[e];
            qubit_lattice_row = (g == 0) ? i : j;
            qubit_lattice_col = (g == 0) ? j : i;

            // Name the edge by where the qubit sits against the corner
            index = (qubit_lattice_row < corner_lattice_row) ? 1 : 3;
            if (qubit_lattice_col >= corner_lattice_col) begin
              index++;
            end
            entry.exists = 1'b1;
            entry.qubit_row = i;
            entry.qubit_col = j;
            entry.far_row = 0;
            entry.far_hcol = 0;
            if (found == 2) begin
              int far_r;
              int far_c;
              far_r = cr[1-e];
              far_c = cc[1-e];
              entry.kind = FAR_NODE;
              entry.far_row = corner_row[far_r][far_c];
              entry.far_hcol = corner_hcol[far_r][far_c];
              entry.owner = (row < entry.far_row);
            end else begin
              int side;
              side = (g == 0) ? j : i;
              entry.owner = 1'b1;
              if (side == 0) begin
                entry.kind = FAR_BOUNDARY_LOW;
              end else if (side == d - 1) begin
                entry.kind = FAR_BOUNDARY_HIGH;
              end else begin
                entry.kind = FAR_NONE;
                $error("d=%0d g=%0d: boundary qubit (%0d, %0d) is on no low or high edge", d, g, i,
                       j);
                failed++;
              end
            end
            if (space_edges[row][h][index].exists) begin
              $error("d=%0d g=%0d: node (%0d, %0d) has two qubits at index %0d", d, g, row, h,
                     index);
              failed++;
            end
            space_edges[row][h][index] = entry;
          end
        end
      end
    end
  endfunction

  // Draw the tags and erasure flags of a window
  function automatic void draw_window(int percent_absent, int percent_flag, int percent_erasure);
    merge = '{active: 1'b0, first: 0, split: 0, side: SIDE_WEST};
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      layer_tag_t t;
      t = '0;
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        t.absent[g] = ($urandom_range(99) < percent_absent);
        t.bottom[g] = ($urandom_range(99) < percent_flag);
        t.top[g] = ($urandom_range(99) < percent_flag);
      end
      t.erased = ($urandom_range(99) < percent_flag);
      t.readout = ($urandom_range(99) < 10);
      tags[layer] = t;
      for (int q = 0; q < DATA_QUBITS; q++) begin
        erasures[layer][q] = ($urandom_range(99) < percent_erasure);
      end
    end
  endfunction

  // Set the seam fields of the tags from layer S to E
  function automatic void place_merge(merge_t m);
    merge = m;
    if (!m.active) begin
      return;
    end
    for (
        int layer = (m.first < 0) ? 0 : m.first; layer <= m.split && layer < MAX_LAYERS; layer++
    ) begin
      tags[layer].seam_phase = (layer == m.first) ? SEAM_FIRST
          : (layer == m.split) ? SEAM_SPLIT : SEAM_MERGED;
      tags[layer].merged_side = m.side;
      tags[layer].seam_slot = 2'($urandom_range(3));
      tags[layer].seam_owner = 1'($urandom_range(1));
    end
  endfunction

  // Facing nodes are the corners of the other graph on the merged edge of the patch
  function automatic void build_facing(int d, int g, side_e side);
    measured_graph = ((side == SIDE_WEST) || (side == SIDE_EAST)) ? 0 : 1;
    for (int row = 0; row < NodeRows; row++) begin
      for (int h = 0; h < NodeHcols; h++) begin
        int r;
        int c;
        r = node_corner_r[row][h];
        c = node_corner_c[row][h];
        facing_node[row][h] = node_valid[row][h] && (g != measured_graph)
            && (((side == SIDE_WEST) && (c == 0)) || ((side == SIDE_EAST) && (c == d))
            || ((side == SIDE_NORTH) && (r == 0)) || ((side == SIDE_SOUTH) && (r == d)));
      end
    end
  endfunction

  // Tile qubit (i, j) on the merged edge, and its position along the seam
  function automatic bit on_merged_edge(int d, side_e side, int i, int j);
    return ((side == SIDE_WEST) && (j == 0)) || ((side == SIDE_EAST) && (j == d - 1))
        || ((side == SIDE_NORTH) && (i == 0)) || ((side == SIDE_SOUTH) && (i == d - 1));
  endfunction

  // Seam stabilizer over a tile qubit: of the merged patch's corners at p and p + 1 on the line
  // between the tile and the seam, the one of the measured type. The west or north tile sits at
  // columns or rows 0 to d - 1, the seam at d, the other tile from d + 1.
  function automatic int seam_stabilizer(int d, side_e side, int i, int j);
    int p;
    int line;
    p = ((side == SIDE_WEST) || (side == SIDE_EAST)) ? i : j;
    line = ((side == SIDE_EAST) || (side == SIDE_SOUTH)) ? d : d + 1;
    for (int k = p; k <= p + 1; k++) begin
      // ZZ: Z corners P(k, line) with k + line odd; XX: X corners P(line, k) with line + k even
      if (((side == SIDE_WEST) || (side == SIDE_EAST)) ? ((k + line) % 2 == 1)
          : ((k + line) % 2 == 0)) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Apply one node, then compare every output with the model
  task automatic check_node(int d, int g, window_t w, int layer, int row, int h);
    bit present;
    bit ok;
    far_kind_e exp_kind[NODE_EDGES];
    int exp_far_layer[NODE_EDGES];
    int exp_far_row[NODE_EDGES];
    int exp_far_hcol[NODE_EDGES];
    bit exp_owner[NODE_EDGES];
    bit exp_zero[NODE_EDGES];
    bit exp_committed[NODE_EDGES];
    bit exp_cut[NODE_EDGES];
    bit exp_carry[NODE_EDGES];
    bit exp_seam[NODE_EDGES];
    bit exp_outcome_cut[NODE_EDGES];
    bit exp_west_cut[NODE_EDGES];
    bit merged_here;
    bit other_graph;
    int exp_qubit_row[NODE_EDGES];
    int exp_qubit_col[NODE_EDGES];
    layer_tag_t below;
    layer_tag_t here;
    layer_tag_t above;

    // Pass the neighbours' tags as the decoder does, wrapping at the ends of the tag array, so
    // that tags outside the window reach the generator
    below = tags[(layer+MAX_LAYERS-1)%MAX_LAYERS];
    here  = tags[layer];
    above = tags[(layer+1)%MAX_LAYERS];

    @(negedge clk);
    en = 1'b1;
    valid_in = 1'b1;
    graph = graph_e'(g);
    distance = distance_t'(d);
    node = '{layer: LAYER_W'(layer), row: ROW_W'(row), hcol: HCOL_W'(h)};
    num_layers = LAYER_COUNT_W'(w.num_layers);
    commit_layers = LAYER_COUNT_W'(w.commit_layers);
    final_window = w.final_window;
    tag_below = below;
    tag = here;
    tag_above = above;
    erasure = erasures[layer];

    // Model the edges of the node; facing nodes of rounds S to E belong to the seam window
    merged_here = merge.active && (layer >= merge.first) && (layer <= merge.split);
    other_graph = merge.active && (g != measured_graph);
    present = node_valid[row][h] && (layer < w.num_layers) && !here.absent[g]
        && !(merged_here && facing_node[row][h]);
    if (merged_here && facing_node[row][h] && (layer < w.num_layers) && !here.absent[g]) begin
      seen_absent_facing++;
    end
    for (int k = 0; k < NODE_EDGES; k++) begin
      exp_kind[k] = FAR_NONE;
      exp_far_layer[k] = layer;
      exp_far_row[k] = row;
      exp_far_hcol[k] = h;
      exp_owner[k] = 1'b1;
      exp_zero[k] = 1'b0;
      exp_seam[k] = 1'b0;
      exp_outcome_cut[k] = 1'b0;
      exp_west_cut[k] = 1'b0;
      exp_qubit_row[k] = 0;
      exp_qubit_col[k] = 0;
    end
    if (present) begin
      for (int k = 1; k <= 4; k++) begin
        space_edge_t e;
        e = space_edges[row][h][k];
        if (e.exists) begin
          exp_kind[k] = e.kind;
          exp_far_row[k] = e.far_row;
          exp_far_hcol[k] = e.far_hcol;
          exp_owner[k] = e.owner;
          exp_qubit_row[k] = e.qubit_row;
          exp_qubit_col[k] = e.qubit_col;
          exp_zero[k] = erasures[layer][MAX_DISTANCE*e.qubit_row+e.qubit_col];
          exp_west_cut[k] = (g == 0) ? (e.qubit_col == 0) : (e.qubit_row == 0);

          // Merged edge of the measured graph: outcome cut in S, seam node in S + 1 to E - 1
          if (merged_here && !other_graph && (e.kind != FAR_NODE) && on_merged_edge(
                  d, merge.side, e.qubit_row, e.qubit_col
              )) begin
            if (layer == merge.first) begin
              exp_outcome_cut[k] = 1'b1;
            end else if (layer < merge.split) begin
              exp_kind[k] = FAR_SEAM;
              exp_far_row[k] = seam_stabilizer(d, merge.side, e.qubit_row, e.qubit_col);
              exp_far_hcol[k] = 0;
              exp_seam[k] = 1'b1;
            end
          end

          // Other graph: an edge into a facing node of the same round
          if (merged_here && other_graph && (e.kind == FAR_NODE)
              && facing_node[e.far_row][e.far_hcol]) begin
            exp_kind[k]  = FAR_SEAM;
            exp_seam[k]  = 1'b1;
            exp_owner[k] = 1'b1;
          end
        end
      end

      // Time down
      if (here.bottom[g]) begin
        exp_kind[0] = FAR_TIME_BOUNDARY;
      end else if (layer == 0) begin
        exp_kind[0] = FAR_NONE;
      end else if (below.absent[g]) begin
        exp_kind[0] = FAR_TIME_BOUNDARY;
      end else if (merge.active && other_graph && (layer == merge.split + 1)
          && facing_node[row][h]) begin
        exp_kind[0] = FAR_SEAM;
        exp_far_layer[0] = layer - 1;
        exp_seam[0] = 1'b1;
      end else begin
        exp_kind[0] = FAR_NODE;
        exp_far_layer[0] = layer - 1;
        exp_owner[0] = 1'b0;
      end
      exp_zero[0] = (exp_kind[0] != FAR_NONE) && (here.erased
          || (((exp_kind[0] == FAR_NODE) || (exp_kind[0] == FAR_SEAM)) && below.erased));

      // Time up
      if (here.top[g]) begin
        exp_kind[5] = FAR_TIME_BOUNDARY;
      end else if (layer == w.num_layers - 1) begin
        exp_kind[5] = w.final_window ? FAR_NONE : FAR_OPEN_TOP;
      end else if (above.absent[g]) begin
        exp_kind[5] = FAR_TIME_BOUNDARY;
      end else if (merge.active && other_graph && (layer == merge.first - 1)
          && facing_node[row][h]) begin
        exp_kind[5] = FAR_SEAM;
        exp_far_layer[5] = layer + 1;
        exp_seam[5] = 1'b1;
      end else begin
        exp_kind[5] = FAR_NODE;
        exp_far_layer[5] = layer + 1;
      end
      exp_zero[5] = (exp_kind[5] != FAR_NONE) && (here.erased
          || (((exp_kind[5] == FAR_NODE) || (exp_kind[5] == FAR_SEAM)) && above.erased));
    end

    // Commit region: a timelike edge counts as its lower layer, and the carry edge from layer c - 1
    // to layer c is flagged at both ends. A seam edge down from layer c is committed when layer
    // c - 1 is the split round, and raises a carry bit as well. The cut is every committed flip
    // of a qubit on the west column (Z graph) or north row (X graph).
    for (int k = 0; k < NODE_EDGES; k++) begin
      int edge_layer;
      bit split_edge;
      edge_layer = ((k == 0) && (exp_kind[k] == FAR_NODE)) ? layer - 1 : layer;
      split_edge = (k == 0) && (exp_kind[k] == FAR_SEAM) && (layer == w.commit_layers);
      exp_committed[k] = (exp_kind[k] != FAR_NONE)
          && ((edge_layer < w.commit_layers) || split_edge);
      exp_cut[k] = exp_committed[k] && (k >= 1) && (k <= 4) && exp_west_cut[k];
      exp_carry[k] = (exp_committed[k] && (exp_kind[k] == FAR_NODE)
          && (((k == 5) && (layer == w.commit_layers - 1))
          || ((k == 0) && (layer == w.commit_layers)))) || split_edge;
      if (exp_seam[k] && ((k == 0) || (k == 5))) begin
        seen_seam_time++;
      end else if (exp_seam[k]) begin
        seen_seam_space++;
      end
      if (exp_outcome_cut[k]) begin
        seen_outcome_cut++;
      end
      if (split_edge) begin
        seen_split_carry++;
      end
    end

    @(posedge clk);
    #1;

    // Compare
    ok = 1'b1;
    if (valid_out !== 1'b1 || node_present !== present) begin
      ok = 1'b0;
    end
    for (int k = 0; k < NODE_EDGES; k++) begin
      bit edge_ok;
      edge_ok = (exists[k] === (exp_kind[k] != FAR_NONE)) && (far_kind[k] === exp_kind[k])
          && (committed[k] === exp_committed[k]) && (cut[k] === exp_cut[k])
          && (carry[k] === exp_carry[k]) && (seam[k] === exp_seam[k])
          && (outcome_cut[k] === exp_outcome_cut[k]) && (zero_weight[k] === exp_zero[k]);
      if (exp_kind[k] != FAR_NONE) begin
        edge_ok &= (owner[k] === exp_owner[k]);
      end
      if ((exp_kind[k] == FAR_NODE) || (exp_kind[k] == FAR_SEAM)) begin
        edge_ok &= (far_node[k].layer === LAYER_W'(exp_far_layer[k]))
            && (far_node[k].row === ROW_W'(exp_far_row[k]))
            && (far_node[k].hcol === HCOL_W'(exp_far_hcol[k]));
      end
      if ((k >= 1) && (k <= 4) && (exp_kind[k] != FAR_NONE)) begin
        edge_ok &= (qubit_row[k] === DIST_W'(exp_qubit_row[k]))
            && (qubit_col[k] === DIST_W'(exp_qubit_col[k]));
      end
      if (!edge_ok) begin
        if (failed < 20) begin
          $display("FAIL d=%0d g=%0d n=%0d c=%0d final=%0d node (%0d, %0d, %0d) edge %0d:", d, g,
                   w.num_layers, w.commit_layers, w.final_window, layer, row, h, k);
          $display("  kind %0d/%0d far %0d.%0d.%0d/%0d.%0d.%0d owner %0d/%0d zero %0d/%0d",
                   far_kind[k], exp_kind[k], far_node[k].layer, far_node[k].row, far_node[k].hcol,
                   exp_far_layer[k], exp_far_row[k], exp_far_hcol[k], owner[k], exp_owner[k],
                   zero_weight[k], exp_zero[k]);
          $display("  qubit %0d.%0d/%0d.%0d commit %0d/%0d cut %0d/%0d carry %0d/%0d",
                   qubit_row[k], qubit_col[k], exp_qubit_row[k], exp_qubit_col[k], committed[k],
                   exp_committed[k], cut[k], exp_cut[k], carry[k], exp_carry[k]);
          $display("  seam %0d/%0d outcome cut %0d/%0d merge %0d S=%0d E=%0d side %0d", seam[k],
                   exp_seam[k], outcome_cut[k], exp_outcome_cut[k], merge.active, merge.first,
                   merge.split, merge.side);
        end
        ok = 1'b0;
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Check every node address of every layer of a window
  task automatic check_window(int d, int g, window_t w);
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (layer <= w.num_layers) begin
        for (int row = 0; row < NodeRows; row++) begin
          for (int h = 0; h < NodeHcols; h++) begin
            check_node(d, g, w, layer, row, h);
          end
        end
      end
    end
  endtask

  // Hold the outputs while the stage is stalled
  task automatic check_stall();
    logic [NODE_EDGES-1:0] exists_held;
    far_kind_e [NODE_EDGES-1:0] kind_held;
    node_t [NODE_EDGES-1:0] far_held;
    logic present_held;
    exists_held = exists;
    kind_held = far_kind;
    far_held = far_node;
    present_held = node_present;
    @(negedge clk);
    en = 1'b0;
    valid_in = 1'b0;
    node = ~node;
    tag = ~tag;
    @(posedge clk);
    #1;
    if (valid_out === 1'b1 && exists === exists_held && far_kind === kind_held
        && far_node === far_held && node_present === present_held) begin
      passed++;
    end else begin
      $display("FAIL stall: outputs changed while en_i was low");
      failed++;
    end
    @(negedge clk);
    en = 1'b1;
    @(posedge clk);
    #1;
    if (valid_out === 1'b0) begin
      passed++;
    end else begin
      $display("FAIL stall: valid_o did not follow valid_i");
      failed++;
    end
  endtask

  initial begin
    window_t w;
    int windows;

    passed = 0;
    failed = 0;
    seen_seam_space = 0;
    seen_seam_time = 0;
    seen_outcome_cut = 0;
    seen_split_carry = 0;
    seen_absent_facing = 0;
    merge = '{active: 1'b0, first: 0, split: 0, side: SIDE_WEST};
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    en = 1'b0;
    valid_in = 1'b0;
    graph = GRAPH_Z;
    distance = distance_t'(MIN_DISTANCE);
    node = '0;
    num_layers = '0;
    commit_layers = '0;
    final_window = 1'b0;
    tag_below = '0;
    tag = '0;
    tag_above = '0;
    erasure = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (valid_out !== 1'b0) begin
      $display("FAIL reset: valid_o is not clear");
      failed++;
    end

    for (int d = MIN_DISTANCE; d <= MAX_DISTANCE; d += 2) begin
      build_patch(d);
      for (int g = 0; g < NUM_GRAPHS; g++) begin
        int failed_before;
        failed_before = failed;
        build_nodes(d, g);
        build_space_edges(d, g);
        windows = 0;

        // A clean window of commit region and buffer, then its final form
        draw_window(0, 0, 0);
        w = '{num_layers: 2 * d, commit_layers: d, final_window: 1'b0};
        check_window(d, g, w);
        w = '{num_layers: d + 2, commit_layers: d + 2, final_window: 1'b1};
        check_window(d, g, w);
        windows += 2;

        // Full and single-layer windows with every tag flag in use
        draw_window(20, 20, 10);
        w = '{num_layers: MAX_LAYERS, commit_layers: MAX_LAYERS - d, final_window: 1'b0};
        check_window(d, g, w);
        w = '{num_layers: 1, commit_layers: 1, final_window: 1'b0};
        check_window(d, g, w);
        w = '{num_layers: 1, commit_layers: 1, final_window: 1'b1};
        check_window(d, g, w);
        windows += 3;

        // Random windows
        for (int k = 0; k < RandomWindows; k++) begin
          int n;
          n = $urandom_range(MAX_LAYERS, 1);
          w.num_layers = n;
          w.commit_layers = $urandom_range(n, 1);
          w.final_window = 1'($urandom_range(1));
          draw_window($urandom_range(30), $urandom_range(30), $urandom_range(30));
          check_window(d, g, w);
          windows++;
        end

        // Merges on every side: commit regions that end at E, at S - 1 and that hold all of it
        if ((d == MIN_DISTANCE) || (d == MAX_DISTANCE)) begin
          for (int side = 0; side < 4; side++) begin
            build_facing(d, g, side_e'(side));

            // Split round E at the last commit layer
            draw_window(0, 0, 0);
            place_merge('{active: 1'b1, first: 2, split: 2 + d, side: side_e'(side)});
            w = '{num_layers: 3 + 2 * d, commit_layers: 3 + d, final_window: 1'b0};
            check_window(d, g, w);

            // Round S - 1 at the last commit layer
            draw_window(0, 0, 0);
            place_merge('{active: 1'b1, first: d, split: 2 * d, side: side_e'(side)});
            w = '{num_layers: 2 * d, commit_layers: d, final_window: 1'b0};
            check_window(d, g, w);

            // Final window over a longer merge, with S and E erased and erasure flags
            draw_window(0, 0, 10);
            place_merge('{active: 1'b1, first: 1, split: 2 + d, side: side_e'(side)});
            tags[1].erased = 1'b1;
            tags[2+d].erased = 1'b1;
            w = '{num_layers: 5 + d, commit_layers: 5 + d, final_window: 1'b1};
            check_window(d, g, w);

            // Window that starts at S and one that starts inside the merge
            draw_window(0, 0, 0);
            place_merge('{active: 1'b1, first: 0, split: d, side: side_e'(side)});
            w = '{num_layers: d + 2, commit_layers: d + 1, final_window: 1'b0};
            check_window(d, g, w);
            draw_window(0, 0, 5);
            place_merge('{active: 1'b1, first: 1 - d, split: 1, side: side_e'(side)});
            w = '{num_layers: d + 1, commit_layers: 2, final_window: 1'b0};
            check_window(d, g, w);

            // Window that starts at E + 1, with the split tag left below layer 0, and window whose
            // last layer is S - 1, with the merge start tag left above it
            draw_window(0, 0, 0);
            place_merge('{active: 1'b1, first: -1 - d, split: -1, side: side_e'(side)});
            tags[MAX_LAYERS-1].seam_phase = SEAM_SPLIT;
            tags[MAX_LAYERS-1].merged_side = side_e'(side);
            w = '{num_layers: 2 * d, commit_layers: d, final_window: 1'b0};
            check_window(d, g, w);
            draw_window(0, 0, 0);
            place_merge('{active: 1'b1, first: 2 * d, split: 3 * d, side: side_e'(side)});
            w = '{num_layers: 2 * d, commit_layers: d, final_window: 1'b0};
            check_window(d, g, w);
            windows += 7;
          end
        end
        $display("d=%0d graph=%0d: %0d windows, %0d failed so far (%0d new)", d, g, windows,
                 failed, failed - failed_before);
      end
    end
    check_stall();

    // Every merge rule must have been applied
    $display("merges: %0d spacelike and %0d timelike seam edges, %0d outcome-cut edges",
             seen_seam_space, seen_seam_time, seen_outcome_cut);
    $display("merges: %0d split-round carries, %0d absent facing nodes", seen_split_carry,
             seen_absent_facing);
    if ((seen_seam_space == 0) || (seen_seam_time == 0) || (seen_outcome_cut == 0)
        || (seen_split_carry == 0) || (seen_absent_facing == 0)) begin
      $display("FAIL cover: a merge rule was never applied");
      failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) begin
      $display("PASS: %0d checks", passed);
      $finish;
    end else begin
      $fatal(1, "tb_adj_gen: %0d checks failed", failed);
    end
  end

endmodule
