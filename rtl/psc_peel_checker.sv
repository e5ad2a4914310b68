// Peeling unit checker

module psc_peel_checker
  import psc_pkg::*;
  import psc_peel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of the peeling unit
    input logic        engine_peel_start_i,
    input logic        engine_peel_abort_i,
    input logic        engine_peel_defect_valid_i,
    input logic        peel_engine_defect_ready_o,
    input node_addr_t  engine_peel_defect_node_i,
    input logic        engine_peel_defect_end_i,
    input logic        peel_engine_req_valid_o,
    input logic        engine_peel_req_ready_i,
    input logic        peel_engine_req_we_o,
    input node_addr_t  peel_engine_req_addr_o,
    input node_word_t  peel_engine_req_wdata_o,
    input logic        engine_peel_rsp_valid_i,
    input logic        peel_trace_valid_o,
    input logic        trace_peel_ready_i,
    input correction_t peel_trace_o,
    input logic        peel_engine_done_o,
    input logic        peel_engine_uncorrectable_o,
    input layer_tag_t [MAX_LAYERS-1:0] engine_peel_tags_i,
    input logic [MAX_LAYERS-1:0][MAX_HCOLS-1:0] engine_peel_facing_i,

    // Internal state
    input logic                         graph_x,
    input logic                         seam_mode,
    input logic                         idle,
    input logic                         searching,
    input logic                         walking,
    input logic                         adj_walk,
    input logic                         fail,
    input logic                         defect_take,
    input logic                         discover,
    input logic                         discover_root,
    input node_addr_t                   discover_node,
    input logic       [NODE_ADDR_W-1:0] discover_parent_index,
    input logic                         rebuild,
    input logic                         rebuild_start,
    input logic                         rebuild_skip,
    input logic                         search_end,
    input node_addr_t                   root_node,
    input node_addr_t                   boundary_node,
    input logic       [ EDGE_IDX_W-1:0] boundary_edge,
    input logic       [NODE_ADDR_W-1:0] tail,
    input logic                         write_push,
    input logic                         write_pop,
    input logic       [            3:0] write_count,
    input logic                         tag_push,
    input logic                         tag_pop,
    input logic       [            3:0] tag_count,
    input logic       [            3:0] reads_pending,
    input logic                         node_done,
    input node_addr_t                   node,
    input logic       [ NODE_EDGES-1:0] node_full,
    input logic       [ NODE_EDGES-1:0] adj_exists,
    input far_kind_e  [ NODE_EDGES-1:0] adj_far_kind,
    input node_t      [ NODE_EDGES-1:0] adj_far_node,
    input logic                         node_valid,
    input logic       [QUEUE_ADDR_W-1:0] node_index,
    input logic       [ EDGE_IDX_W-1:0] node_parent_edge,
    input peel_entry_t                  discover_entry,
    input logic                         peel_ecc_corrected_o,
    input logic                         peel_ecc_uncorrectable_o
);

  localparam int unsigned MaxReads = 8;

  // Take the reset for the disable clauses through a net of its own. Verilator otherwise counts
  // the clauses as synchronous uses of the design's asynchronous reset (SYNCASYNCNET).
  logic checks_off;
  assign checks_off = !rst_ni;

  // Shadow state of one cluster and one peel
  logic [NODE_COUNT-1:0] search_member_q;
  logic [NODE_COUNT-1:0] rebuild_member_q;
  logic [NODE_EDGES-1:0] trace_seen_q[NODE_COUNT];
  logic [NODE_ADDR_W+WORD_W:0] request;
  logic [NODE_ADDR_W+WORD_W:0] request_q;
  logic request_waits;
  correction_t trace_q;
  logic trace_waits;
  logic [NODE_ADDR_W:0] defect;
  logic [NODE_ADDR_W:0] defect_q;
  logic defect_waits;
  logic boundary_here;
  int boundary_key;
  int search_count;
  int rebuild_count;
  node_addr_t defect_node;
  bit min_found;
  int min_key;

  //--------------------------------------------------------------------------------------------
  // Handshakes
  //--------------------------------------------------------------------------------------------

  // Hold a request, a flip and a defect until taken. An abort goes in the antecedent, not in the
  // disable clause: the disable clause reads current values, after the abort pulse has ended. The
  // registers hold last cycle's values.
  assign request = {
    peel_engine_req_we_o,
    peel_engine_req_addr_o,
    peel_engine_req_we_o ? peel_engine_req_wdata_o : '0
  };
  assign request_waits = peel_engine_req_valid_o && !engine_peel_req_ready_i && !fail
      && !engine_peel_abort_i;
  assign trace_waits = peel_trace_valid_o && !trace_peel_ready_i && !engine_peel_abort_i;
  assign defect = {engine_peel_defect_node_i, engine_peel_defect_end_i};
  assign defect_waits = engine_peel_defect_valid_i && !peel_engine_defect_ready_o && !idle
      && !peel_engine_done_o && !engine_peel_abort_i;

  always_ff @(posedge clk_i) begin
    request_q <= request;
    trace_q   <= peel_trace_o;
    defect_q  <= defect;
  end

  assert property (@(posedge clk_i) disable iff (checks_off)
      request_waits |=> peel_engine_req_valid_o && (request == request_q))
  else $error("peel: table request changed before it was taken");

  assert property (@(posedge clk_i) disable iff (checks_off)
      trace_waits |=> peel_trace_valid_o && (peel_trace_o == trace_q))
  else $error("peel: flip changed before it was taken");

  assert property (@(posedge clk_i) disable iff (checks_off)
      defect_waits |=> engine_peel_defect_valid_i && (defect == defect_q))
  else $error("peel: defect beat changed before it was taken");

  // Stop everything after an abort
  assert property (@(posedge clk_i) disable iff (checks_off)
      engine_peel_abort_i |=> !peel_engine_req_valid_o && !peel_trace_valid_o
      && !peel_engine_done_o)
  else $error("peel: activity after abort");

  assert property (@(posedge clk_i) disable iff (checks_off)
      idle |-> !peel_engine_req_valid_o && !peel_trace_valid_o)
  else $error("peel: activity while idle");

  assert property (@(posedge clk_i) disable iff (checks_off)
      peel_engine_done_o |=> !peel_engine_done_o)
  else $error("peel: done longer than one cycle");

  assert property (@(posedge clk_i) disable iff (checks_off) engine_peel_start_i |-> idle)
  else $error("peel: start while busy");

  // Reads only while searching, and a response only for a read
  assert property (@(posedge clk_i) disable iff (checks_off)
      peel_engine_req_valid_o && !peel_engine_req_we_o |-> searching)
  else $error("peel: read outside a search");

  assert property (@(posedge clk_i) disable iff (checks_off)
      engine_peel_rsp_valid_i && searching |-> tag_count != '0)
  else $error("peel: response without a read");

  //--------------------------------------------------------------------------------------------
  // Buffers
  //--------------------------------------------------------------------------------------------

  assert property (@(posedge clk_i) disable iff (checks_off)
      write_push && !write_pop |-> write_count < 4'(MaxReads))
  else $error("peel: write buffer overflow");

  assert property (@(posedge clk_i) disable iff (checks_off)
      tag_push && !tag_pop |-> tag_count < 4'(MaxReads))
  else $error("peel: read tag overflow");

  assert property (@(posedge clk_i) disable iff (checks_off) reads_pending <= 4'(MaxReads))
  else $error("peel: more than %0d reads outstanding", MaxReads);

  assert property (@(posedge clk_i) disable iff (checks_off) discover |-> tail != '1)
  else $error("peel: BFS queue overflow");

  //--------------------------------------------------------------------------------------------
  // Trees
  //--------------------------------------------------------------------------------------------

  // Find the node's grown boundary edge of the lowest rank {class, node, edge}. Class 0 is a
  // spacelike seam edge of the graph that the layer's merge does not measure, into a facing node
  // whose detector is set, class 2 the same with the detector clear, class 1 every other edge.
  always_comb begin
    logic [LAYER_W-1:0] layer;
    seam_phase_e phase;
    side_e side;
    logic other;
    int rank_class;
    int key;
    layer = node[NODE_ADDR_W-1-:LAYER_W];
    phase = engine_peel_tags_i[layer].seam_phase;
    side = engine_peel_tags_i[layer].merged_side;
    other = !seam_mode && (phase != SEAM_NONE)
        && (((side == SIDE_NORTH) || (side == SIDE_SOUTH)) != graph_x);
    rank_class = 1;
    key = 0;
    boundary_here = 1'b0;
    boundary_key  = 0;
    for (int k = 0; k < NODE_EDGES; k++) begin
      if (adj_exists[k] && (adj_far_kind[k] != FAR_NODE) && node_full[k]) begin
        rank_class = 1;
        if (other && (k != int'(EDGE_TD)) && (k != int'(EDGE_TU)) && (adj_far_kind[k] == FAR_SEAM)) begin
          rank_class = engine_peel_facing_i[layer][adj_far_node[k].hcol] ? 0 : 2;
        end
        key = (rank_class << (NODE_ADDR_W + EDGE_IDX_W)) | int'({node, 3'(k)});
        if (!boundary_here || (key < boundary_key)) begin
          boundary_here = 1'b1;
          boundary_key  = key;
        end
      end
    end
  end

  // Every node joins a tree once per pass; the rebuilt tree holds exactly the searched cluster
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_count <= 0;
      rebuild_count <= 0;
      min_found <= 1'b0;
    end else begin
      if (defect_take && !engine_peel_defect_end_i) begin
        search_member_q <= '0;
        rebuild_member_q <= '0;
        search_count <= 0;
        rebuild_count <= 0;
        defect_node <= engine_peel_defect_node_i;
        min_found <= 1'b0;
      end
      if (discover) begin
        if (discover_root && !rebuild) begin
          assert (discover_node == defect_node)
          else $error("peel: search root %h is not the defect %h", discover_node, defect_node);
        end
        if (!discover_root) begin
          assert (discover_parent_index < tail)
          else $error("peel: node %h joins under an entry not yet queued", discover_node);
        end
        if (!rebuild) begin
          assert (!search_member_q[discover_node])
          else $error("peel: node %h joins the search twice", discover_node);
          search_member_q[discover_node] <= 1'b1;
          search_count <= search_count + 1;
        end else begin
          assert (search_member_q[discover_node] && !rebuild_member_q[discover_node])
          else $error("peel: node %h of the rebuild is not a once-searched member", discover_node);
          rebuild_member_q[discover_node] <= 1'b1;
          rebuild_count <= rebuild_count + 1;
        end
      end
      if (search_end && rebuild) begin
        assert (rebuild_count == search_count)
        else $error("peel: rebuild holds %0d nodes, search %0d", rebuild_count, search_count);
      end

      // First grown boundary edge in canonical order
      if (node_done && !rebuild && boundary_here && (!min_found || (boundary_key < min_key))) begin
        min_found <= 1'b1;
        min_key   <= boundary_key;
      end
      if (search_end && !rebuild) begin
        assert (min_found == (rebuild_start || rebuild_skip))
        else
          $error(
              "peel: boundary root taken %0d, expected %0d",
              rebuild_start || rebuild_skip,
              min_found
          );
        if (min_found) begin
          assert (int'({boundary_node, boundary_edge}) == (min_key & ((1 << (NODE_ADDR_W + 3)) - 1)))
          else
            $error(
                "peel: boundary root %h.%0d, expected %h.%0d of class %0d",
                boundary_node,
                boundary_edge,
                (min_key >> 3) & ((1 << NODE_ADDR_W) - 1),
                min_key & 7,
                min_key >> (NODE_ADDR_W + 3)
            );
        end
      end
      if (rebuild_start) begin
        assert (boundary_node != root_node)
        else $error("peel: rebuild from the search root");
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Queue entries
  //--------------------------------------------------------------------------------------------

  // The root takes entry 0, and only the root
  assert property (@(posedge clk_i) disable iff (checks_off)
      discover |-> discover_root == (tail == '0))
  else $error("peel: root and entry 0 disagree");

  // A stored entry gives back what was queued, but for the parent edge's growth bit
  always_ff @(posedge clk_i) begin
    if (!checks_off && discover && !discover_root) begin
      assert ((discover_entry.node.row < ROW_W'(MAX_ROWS))
          && (discover_entry.node.hcol < HCOL_W'(MAX_HCOLS))
          && (discover_entry.parent_edge < EDGE_IDX_W'(NODE_EDGES)))
      else $error("peel: node %h edge %0d outside the queue entry's place field", discover_node,
                  discover_entry.parent_edge);
      assert (unpack_entry(pack_entry(discover_entry))
          == (discover_entry & ~(peel_entry_t'(1) << (QUEUE_ADDR_W + int'(discover_entry.parent_edge)))))
      else $error("peel: queue entry of node %h does not round-trip", discover_node);
    end
  end

  // The parent edge leads to a node, so its growth bit is never read
  assert property (@(posedge clk_i) disable iff (checks_off)
      searching && node_valid && (node_index != '0)
      |-> adj_far_kind[node_parent_edge] == FAR_NODE)
  else $error("peel: parent edge %0d of node %h has no far node", node_parent_edge, node);

  assert property (@(posedge clk_i) disable iff (checks_off)
      !(peel_ecc_corrected_o && peel_ecc_uncorrectable_o))
  else $error("peel: queue word both corrected and uncorrectable");

  // A flip leaves once per peel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NODE_COUNT; i++) begin
        trace_seen_q[i] <= '0;
      end
    end else begin
      if (engine_peel_start_i) begin
        for (int unsigned i = 0; i < NODE_COUNT; i++) begin
          trace_seen_q[i] <= '0;
        end
      end
      if (peel_trace_valid_o && trace_peel_ready_i) begin
        assert (!trace_seen_q[peel_trace_o.node][peel_trace_o.edge_idx])
        else $error("peel: edge %h.%0d flipped twice", peel_trace_o.node, peel_trace_o.edge_idx);
        trace_seen_q[peel_trace_o.node][peel_trace_o.edge_idx] <= 1'b1;
      end
    end
  end

  // Walk select of the adjacency stage follows the state
  assert property (@(posedge clk_i) disable iff (checks_off) adj_walk == walking)
  else $error("peel: adjacency walk select differs from the walk state");

  // End at once on an uncorrectable word
  assert property (@(posedge clk_i) disable iff (checks_off)
      fail && !engine_peel_abort_i |=> peel_engine_done_o && peel_engine_uncorrectable_o)
  else $error("peel: uncorrectable word without an error done");

endmodule

// Simulation only: synthesis reads the peeling unit without its checker
`ifndef SYNTHESIS
bind psc_peel psc_peel_checker u_psc_peel_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .engine_peel_start_i        (engine_peel_start_i),
    .engine_peel_abort_i        (engine_peel_abort_i),
    .engine_peel_defect_valid_i (engine_peel_defect_valid_i),
    .peel_engine_defect_ready_o (peel_engine_defect_ready_o),
    .engine_peel_defect_node_i  (engine_peel_defect_node_i),
    .engine_peel_defect_end_i   (engine_peel_defect_end_i),
    .peel_engine_req_valid_o    (peel_engine_req_valid_o),
    .engine_peel_req_ready_i    (engine_peel_req_ready_i),
    .peel_engine_req_we_o       (peel_engine_req_we_o),
    .peel_engine_req_addr_o     (peel_engine_req_addr_o),
    .peel_engine_req_wdata_o    (peel_engine_req_wdata_o),
    .engine_peel_rsp_valid_i    (engine_peel_rsp_valid_i),
    .peel_trace_valid_o         (peel_trace_valid_o),
    .trace_peel_ready_i         (trace_peel_ready_i),
    .peel_trace_o               (peel_trace_o),
    .peel_engine_done_o         (peel_engine_done_o),
    .peel_engine_uncorrectable_o(peel_engine_uncorrectable_o),
    .engine_peel_tags_i         (engine_peel_tags_i),
    .engine_peel_facing_i       (engine_peel_facing_i),
    .graph_x                    (GRAPH == GRAPH_X),
    .seam_mode                  (SEAM_MODE),
    .idle                       (state_q == PEEL_IDLE),
    .searching                  (state_q == PEEL_SEARCH),
    .walking                    (state_q == PEEL_WALK),
    .adj_walk                   (adj_walk_q),
    .fail                       (fail),
    .defect_take                (defect_take),
    .discover                   (discover),
    .discover_root              (rsp_tag_r0_q.root),
    .discover_node              (rsp_tag_r0_q.node),
    .discover_parent_index      (rsp_tag_r0_q.index),
    .rebuild                    (rebuild_q),
    .rebuild_start              (rebuild_start),
    .rebuild_skip               (rebuild_skip),
    .search_end                 (search_end),
    .root_node                  (root_node_q),
    .boundary_node              (boundary_node_q),
    .boundary_edge              (boundary_edge_q),
    .tail                       (tail_q),
    .write_push                 (write_push),
    .write_pop                  (write_pop),
    .write_count                (write_count_q),
    .tag_push                   (tag_push),
    .tag_pop                    (tag_pop),
    .tag_count                  (tag_count_q),
    .reads_pending              (reads_pending_q),
    .node_done                  (node_done_f2),
    .node                       (node_f2),
    .node_full                  (u_pop.node_full_f2_q),
    .adj_exists                 (adj_exists),
    .adj_far_kind               (adj_far_kind),
    .adj_far_node               (adj_far_node),
    .node_valid                 (adj_valid),
    .node_index                 (node_index_f2),
    .node_parent_edge           (u_pop.node_parent_edge_f2_q),
    .discover_entry             (discover_entry),
    .peel_ecc_corrected_o       (peel_ecc_corrected_o),
    .peel_ecc_uncorrectable_o   (peel_ecc_uncorrectable_o)
);
`endif
