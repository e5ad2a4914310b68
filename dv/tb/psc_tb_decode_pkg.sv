// Decode core testbench types

package psc_tb_decode_pkg;
  import psc_pkg::*;

  localparam int unsigned GRAPH_BITS = MAX_ROWS * DET_STRIDE;

  typedef logic [GRAPH_BITS-1:0] graph_row_t;

  // Table fault request, served by the taps bound into the node table RAMs
  string table_match;
  int unsigned tap_count;
  string tap_paths[$];
  bit inject_armed;
  logic [NODE_ADDR_W-1:0] inject_address;
  int unsigned inject_first_bit;
  int unsigned inject_second_bit;
  bit inject_done;
  string inject_path;
  logic [CODE_W-1:0] inject_word;

  // Peeling queue fault request, served by the taps bound into the peeling queues: flip one or two
  // bits of the word of the armed append, and count the queue ECC events
  bit queue_armed;
  bit queue_double;
  int unsigned queue_countdown;
  int unsigned queue_first_bit;
  int unsigned queue_second_bit;
  bit queue_done;
  logic [NODE_ADDR_W-1:0] queue_address;
  string queue_path;
  logic [CODE_W-1:0] queue_word;
  int unsigned queue_corrected;
  int unsigned queue_uncorrectable;
  int unsigned queue_corrected_total;
  int unsigned queue_uncorrectable_total;

  // Table scan request: every tap counts its words that hold no clean code word or differ from word 0
  int unsigned scan_id;
  int unsigned scan_words;
  int unsigned scan_bad;
  int unsigned scan_mixed;

  // Cover points counted from the expected values of each window
  localparam int unsigned NUM_COVER = 9;
  localparam string COVER_NAMES[NUM_COVER] = '{
      "low",
      "high",
      "timelike",
      "time_boundary",
      "crossing",
      "erasure",
      "erased",
      "final",
      "readout"
  };

  // Nearest-rank percentile of a list of cycle counts
  function automatic int unsigned percentile(input int unsigned values[$], input int unsigned percent);
    int unsigned sorted[$];
    int unsigned rank;
    sorted = values;
    sorted.sort();
    rank = (32'(sorted.size()) * percent + 99) / 100;
    return (rank == 0) ? 0 : sorted[rank-1];
  endfunction

  function automatic real mean(input int unsigned values[$]);
    real sum;
    sum = 0.0;
    foreach (values[k]) begin
      sum += values[k];
    end
    return (values.size() == 0) ? 0.0 : sum / values.size();
  endfunction

  function automatic int unsigned maximum(input int unsigned values[$]);
    int unsigned result;
    result = 0;
    foreach (values[k]) begin
      if (values[k] > result) begin
        result = values[k];
      end
    end
    return result;
  endfunction

  // Whether a RAM path names a node table
  function automatic bit is_table_path(string path);
    if (table_match.len() == 0 || table_match.len() > path.len()) begin
      return 1'b0;
    end
    for (int unsigned k = 0; k + table_match.len() <= path.len(); k++) begin
      if (path.substr(k, k + table_match.len() - 1) == table_match) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One window of a vector file with its expected results
  class window_c;
    string file_name;
    int unsigned line_number;
    int unsigned seq;
    tile_t tile;
    round_t first_round;
    int unsigned num_layers;
    int unsigned commit_layers;
    int unsigned distance;
    bit final_window;
    logic [WORD_W-1:0] rows[MAX_LAYERS][ROW_WORDS];
    bit row_seen[MAX_LAYERS];
    graph_row_t carry_in[NUM_GRAPHS];
    graph_row_t expect_carry[NUM_GRAPHS];
    bit carry_in_seen[NUM_GRAPHS];
    bit expect_carry_seen[NUM_GRAPHS];
    logic [NUM_GRAPHS-1:0] expect_cut;
    bit expect_commit_seen;
    int unsigned expect_corr[int unsigned];

    // Merge fields of the commit record and crossings by {merge slot, round slot}
    bit expect_merge_seen;
    commit_rec_t expect_merge;
    logic [SEAM_DEFECT_W-1:0] expect_xor[int unsigned];

    // Seam owner's word 15 of a split round, by layer, for a partner tile's window
    logic [WORD_W-1:0] owner_seam[int unsigned];
    tile_t owner_tile[int unsigned];

    function new(string file_name, int unsigned line_number);
      this.file_name = file_name;
      this.line_number = line_number;
      foreach (row_seen[l]) begin
        row_seen[l] = 1'b0;
      end
      foreach (carry_in[g]) begin
        carry_in[g] = '0;
        expect_carry[g] = '0;
        carry_in_seen[g] = 1'b0;
        expect_carry_seen[g] = 1'b0;
      end
      expect_cut = '0;
      expect_commit_seen = 1'b0;
      expect_merge_seen = 1'b0;
      expect_merge = '0;
    endfunction

    function string name();
      return $sformatf("%s window %0d (line %0d)", file_name, seq, line_number);
    endfunction

    function dec_job_t job();
      dec_job_t value;
      value.tile = tile;
      value.first_round = first_round;
      value.num_layers = LAYER_COUNT_W'(num_layers);
      value.commit_layers = LAYER_COUNT_W'(commit_layers);
      value.distance = DIST_W'(distance);
      value.final_window = final_window;
      value.clear_carry = 1'b0;
      return value;
    endfunction

    function logic [SLOT_W-1:0] slot(int unsigned layer);
      return SLOT_W'(first_round + round_t'(layer));
    endfunction

    // Offset parity of each graph from the expected committed corrections: the flips of TD edges
    // keyed at a node whose layer has the graph's BOTTOM flag, which end on the time boundary
    function logic [NUM_GRAPHS-1:0] expect_offset();
      logic [NUM_GRAPHS-1:0] parity;
      parity = '0;
      foreach (expect_corr[key]) begin
        int unsigned graph;
        node_t node;
        graph = key >> (NODE_ADDR_W + EDGE_IDX_W);
        node = node_t'(NODE_ADDR_W'(key >> EDGE_IDX_W));
        if ((key % (1 << EDGE_IDX_W) == int'(EDGE_TD)) && tag(int'(node.layer)).bottom[graph]) begin
          parity[graph] = !parity[graph];
        end
      end
      return parity;
    endfunction

    // High cut parities of each graph from the expected committed corrections: spacelike flips on
    // lattice column d - 1 (east column of the Z graph, south row of the X graph), split at the
    // merge start when the commit region holds it
    function void expect_high(input bit segment_valid, input int unsigned segment_layer,
                              output logic [NUM_GRAPHS-1:0] high,
                              output logic [NUM_GRAPHS-1:0] high_late);
      high = '0;
      high_late = '0;
      foreach (expect_corr[key]) begin
        int unsigned graph;
        int unsigned index;
        int unsigned position;
        node_t node;
        graph = key >> (NODE_ADDR_W + EDGE_IDX_W);
        node = node_t'(NODE_ADDR_W'(key >> EDGE_IDX_W));
        index = key % (1 << EDGE_IDX_W);
        position = 2 * int'(node.hcol) + 1 + ((int'(node.row) + graph) % 2);
        if ((index == int'(EDGE_UR) || index == int'(EDGE_DR)) && position == distance - 1) begin
          if (segment_valid && 32'(node.layer) >= segment_layer) begin
            high_late[graph] = !high_late[graph];
          end else begin
            high[graph] = !high[graph];
          end
        end
      end
    endfunction

    // A layer of a merge, whose crossings and merge fields the vectors must carry
    function bit has_merge();
      for (int unsigned l = 0; l < num_layers; l++) begin
        if (tag(l).seam_phase != SEAM_NONE) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Detector bits of one graph in one layer, carry included
    function graph_row_t detectors(int unsigned layer, int unsigned graph);
      logic [DET_WORDS*WORD_W-1:0] words;
      int unsigned base;
      base = (graph == 0) ? ROW_WORD_DET_Z : ROW_WORD_DET_X;
      for (int unsigned k = 0; k < DET_WORDS; k++) begin
        words[k*WORD_W+:WORD_W] = rows[layer][base+k];
      end
      return words[GRAPH_BITS-1:0] ^ ((layer == 0) ? carry_in[graph] : '0);
    endfunction

    // Cover points of the window, in the order of COVER_NAMES
    function logic [NUM_COVER-1:0] cover_points();
      logic [NUM_COVER-1:0] points;
      node_t node;
      int unsigned graph;
      edge_idx_e edge_index;
      int unsigned parity;
      int unsigned layer;
      layer_tag_t layer_tag;
      points = '0;
      foreach (expect_corr[key]) begin
        graph = key >> (NODE_ADDR_W + EDGE_IDX_W);
        edge_index = edge_idx_e'(EDGE_IDX_W'(key));
        node = node_t'(NODE_ADDR_W'(key >> EDGE_IDX_W));
        parity = 32'(node.row[0] ^ graph[0]);
        layer = 32'(node.layer);
        layer_tag = tag(layer);

        // Spatial boundaries: far h of -1 or (d - 1) / 2
        if ((edge_index == EDGE_UL || edge_index == EDGE_DL) && node.hcol == 0 && parity == 0) begin
          points[0] = 1'b1;
        end
        if ((edge_index == EDGE_UR || edge_index == EDGE_DR) && 32'(node.hcol) + parity == (distance - 1) / 2) begin
          points[1] = 1'b1;
        end

        // Timelike edges and time boundaries
        if (edge_index == EDGE_TD || edge_index == EDGE_TU) begin
          points[2] = 1'b1;
        end
        if (edge_index == EDGE_TD && (layer == 0 || layer_tag.bottom[graph] || tag(layer - 1).absent[graph])) begin
          points[3] = 1'b1;
        end
        if (edge_index == EDGE_TU && (layer_tag.top[graph] || layer + 1 == num_layers ||
                                      tag(layer + 1).absent[graph])) begin
          points[3] = 1'b1;
        end
      end
      points[4] = expect_carry[0] != '0 || expect_carry[1] != '0;
      for (int unsigned l = 0; l < num_layers; l++) begin
        for (int unsigned k = 0; k < ERASURE_WORDS; k++) begin
          if (rows[l][ROW_WORD_ERASURE+k] != '0) begin
            points[5] = 1'b1;
          end
        end
        points[6] |= tag(l).erased;
        points[8] |= tag(l).readout;
      end
      points[7] = final_window;
      return points;
    endfunction

    function bit carry_in_zero();
      return carry_in[0] == '0 && carry_in[1] == '0;
    endfunction

    function layer_tag_t tag(int unsigned layer);
      row_header_t header;
      header = row_header_t'(rows[layer][ROW_WORD_HEADER]);
      return header.tag;
    endfunction

    // Defect addresses of one graph, ascending
    function void defects(int unsigned graph, ref node_addr_t list[$]);
      graph_row_t bits;
      node_t node;
      list.delete();
      for (int unsigned l = 0; l < num_layers; l++) begin
        bits = detectors(l, graph);
        for (int unsigned b = 0; b < GRAPH_BITS; b++) begin
          if (bits[b]) begin
            node.layer = LAYER_W'(l);
            node.row = ROW_W'(b / DET_STRIDE);
            node.hcol = HCOL_W'(b % DET_STRIDE);
            list.push_back(node_addr_t'(node));
          end
        end
      end
    endfunction
  endclass

  // Key of a correction: {graph, node, edge}
  function automatic int unsigned correction_key(int unsigned graph, int unsigned node,
                                                 int unsigned edge_index);
    return (graph << (NODE_ADDR_W + EDGE_IDX_W)) | (node << EDGE_IDX_W) | edge_index;
  endfunction

  function automatic string correction_text(int unsigned key);
    node_t node;
    int unsigned edge_index;
    edge_index = key % (1 << EDGE_IDX_W);
    node = node_t'(NODE_ADDR_W'(key >> EDGE_IDX_W));
    return $sformatf("g%0d node %03h (layer %0d row %0d h %0d) edge %0d", key >> (NODE_ADDR_W + EDGE_IDX_W),
                     node_addr_t'(node), node.layer, node.row, node.hcol, edge_index);
  endfunction

  // Read every window of a vector file; returns the number of format errors
  function automatic int unsigned read_vectors(string file_name, ref window_c windows[$]);
    int fd;
    string line;
    string keyword;
    int unsigned line_number;
    int unsigned errors;
    int unsigned fields;
    window_c current;
    int unsigned values[7];
    int unsigned layer;
    int unsigned graph;
    logic [WORD_W-1:0] words[ROW_WORDS];
    logic [GRAPH_BITS-1:0] carry;
    int unsigned node;
    int unsigned edge_index;
    int unsigned cut_z;
    int unsigned cut_x;
    int unsigned merge_fields[11];
    bit bad_merge;
    int unsigned xor_slot;
    int unsigned xor_round;
    logic [SEAM_DEFECT_W-1:0] xor_defects;

    errors = 0;
    line_number = 0;
    current = null;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open vector file %s", file_name);
      return 1;
    end
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        break;
      end
      line_number++;
      keyword = "";
      fields = $sscanf(line, "%s", keyword);
      if (fields != 1 || keyword.len() == 0 || keyword[0] == "#") begin
        continue;
      end

      // Parse one record
      if (keyword == "window") begin
        if (current != null) begin
          $display("ERROR: %s:%0d: window inside a window", file_name, line_number);
          errors++;
        end
        current = new(file_name, line_number);
        fields = $sscanf(line, "window %h %h %h %h %h %h %h", values[0], values[1], values[2],
                         values[3], values[4], values[5], values[6]);
        if (fields != 7) begin
          $display("ERROR: %s:%0d: window line has %0d fields", file_name, line_number, fields);
          errors++;
        end
        current.seq = values[0];
        current.tile = tile_t'(values[1]);
        current.first_round = round_t'(values[2]);
        current.num_layers = values[3];
        current.commit_layers = values[4];
        current.distance = values[5];
        current.final_window = values[6][0];
        if (values[1] >= NUM_TILES || values[3] < 1 || values[3] > MAX_LAYERS || values[4] < 1 ||
            values[4] > values[3] || values[5] < MIN_DISTANCE || values[5] > MAX_DISTANCE ||
            values[5] % 2 == 0 || values[6] > 1) begin
          $display("ERROR: %s:%0d: window fields out of range", file_name, line_number);
          errors++;
        end
      end else if (current == null) begin
        $display("ERROR: %s:%0d: %s outside a window", file_name, line_number, keyword);
        errors++;
      end else if (keyword == "row") begin
        fields = $sscanf(line, "row %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", layer,
                         words[0], words[1], words[2], words[3], words[4], words[5], words[6],
                         words[7], words[8], words[9], words[10], words[11], words[12], words[13],
                         words[14], words[15]);
        if (fields != 1 + ROW_WORDS || layer >= current.num_layers || current.row_seen[layer]) begin
          $display("ERROR: %s:%0d: bad row line", file_name, line_number);
          errors++;
        end else begin
          current.row_seen[layer] = 1'b1;
          foreach (words[k]) begin
            current.rows[layer][k] = words[k];
          end
        end
      end else if (keyword == "carry_in" || keyword == "expect_carry") begin
        if (keyword == "carry_in") begin
          fields = $sscanf(line, "carry_in %h %h", graph, carry);
        end else begin
          fields = $sscanf(line, "expect_carry %h %h", graph, carry);
        end
        if (fields != 2 || graph >= NUM_GRAPHS) begin
          $display("ERROR: %s:%0d: bad %s line", file_name, line_number, keyword);
          errors++;
        end else if (keyword == "carry_in") begin
          current.carry_in[graph] = carry;
          current.carry_in_seen[graph] = 1'b1;
        end else begin
          current.expect_carry[graph] = carry;
          current.expect_carry_seen[graph] = 1'b1;
        end
      end else if (keyword == "expect_commit") begin
        fields = $sscanf(line, "expect_commit %h %h", cut_z, cut_x);
        if (fields != 2 || cut_z > 1 || cut_x > 1) begin
          $display("ERROR: %s:%0d: bad expect_commit line", file_name, line_number);
          errors++;
        end
        current.expect_cut = {cut_x[0], cut_z[0]};
        current.expect_commit_seen = 1'b1;
      end else if (keyword == "expect_merge") begin
        // Segment valid and layer, late cut parities, facing parity, offset parities, high cut
        // parities below S and from S on
        fields = $sscanf(line, "expect_merge %h %h %h %h %h %h %h %h %h %h %h", merge_fields[0],
                         merge_fields[1], merge_fields[2], merge_fields[3], merge_fields[4],
                         merge_fields[5], merge_fields[6], merge_fields[7], merge_fields[8],
                         merge_fields[9], merge_fields[10]);
        bad_merge = (fields != 11) || (merge_fields[1] >= MAX_LAYERS);
        foreach (merge_fields[f]) begin
          bad_merge |= (f != 1) && (merge_fields[f] > 1);
        end
        if (bad_merge) begin
          $display("ERROR: %s:%0d: bad expect_merge line", file_name, line_number);
          errors++;
        end else begin
          current.expect_merge_seen = 1'b1;
          current.expect_merge.segment_valid = merge_fields[0][0];
          current.expect_merge.segment_layer = LAYER_W'(merge_fields[1]);
          current.expect_merge.cut_parity_late = {merge_fields[3][0], merge_fields[2][0]};
          current.expect_merge.facing_parity = merge_fields[4][0];
          current.expect_merge.offset_parity = {merge_fields[6][0], merge_fields[5][0]};
          current.expect_merge.cut_high = {merge_fields[8][0], merge_fields[7][0]};
          current.expect_merge.cut_high_late = {merge_fields[10][0], merge_fields[9][0]};
        end
      end else if (keyword == "owner_seam") begin
        fields = $sscanf(line, "owner_seam %h %h %h", layer, values[0], values[1]);
        if (fields != 3 || layer >= current.num_layers || values[0] >= NUM_TILES
            || current.owner_seam.exists(layer)) begin
          $display("ERROR: %s:%0d: bad owner_seam line", file_name, line_number);
          errors++;
        end else begin
          current.owner_seam[layer] = WORD_W'(values[1]);
          current.owner_tile[layer] = tile_t'(values[0]);
        end
      end else if (keyword == "expect_xor") begin
        fields = $sscanf(line, "expect_xor %h %h %h", xor_slot, xor_round, xor_defects);
        if (fields != 3 || xor_slot >= NUM_MERGE_SLOTS || xor_round >= RING_SLOTS) begin
          $display("ERROR: %s:%0d: bad expect_xor line", file_name, line_number);
          errors++;
        end else begin
          if (!current.expect_xor.exists(xor_slot * RING_SLOTS + xor_round)) begin
            current.expect_xor[xor_slot*RING_SLOTS+xor_round] = '0;
          end
          current.expect_xor[xor_slot*RING_SLOTS+xor_round] ^= xor_defects;
        end
      end else if (keyword == "expect_corr") begin
        fields = $sscanf(line, "expect_corr %h %h %h", graph, node, edge_index);
        if (fields != 3 || graph >= NUM_GRAPHS || node >= NODE_COUNT || edge_index >= NODE_EDGES) begin
          $display("ERROR: %s:%0d: bad expect_corr line", file_name, line_number);
          errors++;
        end else if (current.expect_corr.exists(correction_key(graph, node, edge_index))) begin
          $display("ERROR: %s:%0d: repeated expect_corr", file_name, line_number);
          errors++;
        end else begin
          current.expect_corr[correction_key(graph, node, edge_index)] = 1;
        end
      end else if (keyword == "end") begin
        for (int unsigned l = 0; l < current.num_layers; l++) begin
          if (!current.row_seen[l]) begin
            $display("ERROR: %s: row %0d missing", current.name(), l);
            errors++;
          end
        end
        foreach (current.expect_corr[key]) begin
          node_t node;
          node = node_t'(NODE_ADDR_W'(key >> EDGE_IDX_W));
          if (32'(node.layer) >= current.num_layers || 32'(node.row) > current.distance ||
              32'(node.hcol) > (current.distance - 3) / 2) begin
            $display("ERROR: %s: expect_corr %s lies outside the window", current.name(), correction_text(key));
            errors++;
          end
        end
        if (!current.expect_commit_seen || !current.carry_in_seen[0] || !current.carry_in_seen[1] ||
            !current.expect_carry_seen[0] || !current.expect_carry_seen[1]) begin
          $display("ERROR: %s: carry_in, expect_commit or expect_carry missing", current.name());
          errors++;
        end
        windows.push_back(current);
        current = null;
      end else begin
        $display("ERROR: %s:%0d: unknown record %s", file_name, line_number, keyword);
        errors++;
      end
    end
    $fclose(fd);
    if (current != null) begin
      $display("ERROR: %s: last window has no end line", file_name);
      errors++;
    end
    return errors;
  endfunction

endpackage
