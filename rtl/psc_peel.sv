// Peeling unit

module psc_peel
  import psc_pkg::*;
  import psc_peel_pkg::*;
#(
    parameter graph_e GRAPH = GRAPH_Z,
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Start and stop
    input logic                        engine_peel_start_i,
    input logic                        engine_peel_abort_i,
    // Tile and first round of the job are not needed for peeling
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_job_t                    engine_peel_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input layer_tag_t [MAX_LAYERS-1:0] engine_peel_tags_i,
    input logic [MAX_LAYERS-1:0][MAX_HCOLS-1:0] engine_peel_facing_i,

    // Defect stream
    input  logic       engine_peel_defect_valid_i,
    output logic       peel_engine_defect_ready_o,
    input  node_addr_t engine_peel_defect_node_i,
    input  logic       engine_peel_defect_end_i,

    // Node table port
    output logic       peel_engine_req_valid_o,
    input  logic       engine_peel_req_ready_i,
    output logic       peel_engine_req_we_o,
    output node_addr_t peel_engine_req_addr_o,
    output node_word_t peel_engine_req_wdata_o,
    input  logic       engine_peel_rsp_valid_i,
    input  node_word_t engine_peel_rsp_data_i,
    input  logic       engine_peel_rsp_uncorrectable_i,

    // Committed flips
    output logic        peel_trace_valid_o,
    input  logic        trace_peel_ready_i,
    output correction_t peel_trace_o,

    // Staged results
    output logic                                peel_engine_done_o,
    output logic                                peel_engine_uncorrectable_o,
    output logic                                peel_cut_parity_o,
    output logic                                peel_cut_parity_late_o,
    output logic                                peel_facing_parity_o,
    output logic                                peel_offset_parity_o,
    output logic                                peel_cut_high_o,
    output logic                                peel_cut_high_late_o,
    output logic [MAX_ROWS-1:0][DET_STRIDE-1:0] peel_carry_o,

    // Crossings by merged layer: seam nodes k in the measured graph, facing nodes h in the other
    output logic [MAX_LAYERS-1:0][SEAM_STAB_BITS-1:0] peel_seam_o,

    // Queue ECC events, one pulse per word read
    output logic peel_ecc_corrected_o,
    output logic peel_ecc_uncorrectable_o
);

  localparam int unsigned MaxReads = 8;
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);
  localparam int unsigned RecentDepth = MaxReads;
  localparam int unsigned EdgeSlots = 1 << EDGE_IDX_W;
  // Mark of a node reached by the search pass, a parent edge value no tree uses
  localparam logic [EDGE_IDX_W-1:0] ParentEdgeSearch = 3'd6;
  // Root rank class of a boundary edge
  localparam int unsigned RankClassW = 2;

  // Node table read in flight
  typedef struct packed {
    logic root;
    logic owner;
    logic [EDGE_IDX_W-1:0] edge_idx;
    logic [QUEUE_ADDR_W-1:0] index;
    node_addr_t node;
  } read_tag_t;

  typedef struct packed {
    node_addr_t node;
    node_word_t word;
  } table_write_t;

  typedef enum logic [2:0] {
    PEEL_IDLE,
    PEEL_DEFECT,
    PEEL_SEARCH,
    PEEL_WALK,
    PEEL_DONE
  } peel_state_e;

  // Control state
  peel_state_e state_q;
  logic error_q;
  logic rebuild_q;
  logic root_issue_q;
  node_addr_t root_node_q;
  logic [EDGE_IDX_W-1:0] root_edge_q;
  logic root_boundary_q;
  logic boundary_found_q;
  logic [RankClassW-1:0] boundary_class_q;
  node_addr_t boundary_node_q;
  logic [EDGE_IDX_W-1:0] boundary_edge_q;
  logic [QUEUE_ADDR_W-1:0] head_q;
  logic [QUEUE_ADDR_W-1:0] tail_q;
  logic [ReadCountW-1:0] reads_pending_q;
  logic [RecentDepth-1:0] recent_valid_q;
  node_addr_t [RecentDepth-1:0] recent_node_q;

  // Queue
  logic queue_busy;
  peel_entry_t queue_entry;
  logic queue_uncorrectable;

  // Table writes and reads in flight
  logic [ReadCountW-1:0] write_count_q;
  logic write_push;
  table_write_t write_push_data;
  logic write_pop;
  logic write_empty;
  table_write_t write_head;
  logic [ReadCountW-1:0] tag_count_q;
  logic tag_push;
  read_tag_t tag_push_data;
  logic tag_pop;
  logic tag_empty;
  read_tag_t tag_head;

  // Table request arbitration
  logic read_room;
  logic read_hold_q;
  logic read_want;
  node_addr_t read_node;
  logic read_accept;
  logic write_accept;

  // Response stage
  logic rsp_valid_r0_q;
  node_word_t rsp_data_r0_q;
  logic rsp_bad_r0_q;
  read_tag_t rsp_tag_r0_q;
  logic rsp_grown;
  logic rsp_fresh;
  logic rsp_recent;
  logic rsp_skip;
  logic discover;
  peel_entry_t discover_entry;
  node_word_t discover_word;

  // Search pipeline
  logic pop_issue;
  logic pop_inflight;
  logic node_valid_f1;
  node_t node_f1;
  node_addr_t node_f2;
  logic [QUEUE_ADDR_W-1:0] node_index_f2;
  logic [EDGE_IDX_W-1:0] node_next_edge_f2;
  logic [EDGE_IDX_W-1:0] node_boundary_edge_f2;
  logic [RankClassW-1:0] node_boundary_class_f2;
  logic node_boundary_better_f2;
  logic node_edge_want_f2;
  logic node_edge_accept_f2;
  logic node_done_f2;
  logic search_idle;

  // Reverse walk
  logic walk_queue_read;
  logic [QUEUE_ADDR_W-1:0] walk_queue_read_index;
  logic walk_queue_toggle_read;
  logic walk_queue_toggle_write;
  logic [QUEUE_ADDR_W-1:0] walk_queue_toggle_index;
  logic walk_fail;
  logic walk_adj_valid;
  node_t walk_adj_node;
  logic walk_adj_advance;

  // Adjacency stage, shared by the search and the walk
  logic adj_walk_q;
  logic adj_walk_d;
  layer_tag_t [MAX_LAYERS-1:0] tags_below;
  layer_tag_t [MAX_LAYERS-1:0] tags_above;
  logic adj_en;
  logic adj_valid_in;
  node_t adj_node;
  typedef logic [MAX_LAYERS-1:0] layer_hot_t;

  layer_hot_t walk_layer_hot;
  layer_hot_t pop_layer_hot;
  layer_hot_t adj_layer_hot;
  layer_tag_t [2:0] adj_tags;
  logic adj_valid;
  // Peeling reads the growth from the node words and needs no weights
  /* verilator lint_off UNUSEDSIGNAL */
  logic adj_present;
  logic [NODE_EDGES-1:0] adj_zero_weight;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NODE_EDGES-1:0] adj_exists;
  far_kind_e [NODE_EDGES-1:0] adj_far_kind;
  node_t [NODE_EDGES-1:0] adj_far_node;
  logic [NODE_EDGES-1:0] adj_owner;
  logic [NODE_EDGES-1:0][DIST_W-1:0] adj_qubit_row;
  logic [NODE_EDGES-1:0][DIST_W-1:0] adj_qubit_col;
  logic [NODE_EDGES-1:0] adj_committed;
  logic [NODE_EDGES-1:0] adj_cut;
  logic [NODE_EDGES-1:0] adj_carry;
  logic [NODE_EDGES-1:0] adj_seam;
  logic [NODE_EDGES-1:0] adj_outcome_cut;
  node_t [EdgeSlots-1:0] adj_far_node_pad;
  logic [EdgeSlots-1:0] adj_owner_pad;
  logic [EdgeSlots-1:0][GROWTH_W-1:0] rsp_growth_pad;

  // Events of the cycle
  logic start;
  logic defect_take;
  logic fail;
  logic search_end;
  logic rebuild_start;
  logic rebuild_skip;
  logic walk_end;

  assign start = engine_peel_start_i && !engine_peel_abort_i;

  //--------------------------------------------------------------------------------------------
  // Defect stream
  //--------------------------------------------------------------------------------------------

  // Take a defect only with every mark write accepted, so a skipped defect sees its own mark
  assign peel_engine_defect_ready_o = (state_q == PEEL_DEFECT) && write_empty;
  assign defect_take = engine_peel_defect_valid_i && peel_engine_defect_ready_o;

  //--------------------------------------------------------------------------------------------
  // Node table requests
  //--------------------------------------------------------------------------------------------

  // Mark writes waiting for the port, and tags of the reads in flight
  psc_reg_fifo #(
      .DATA_W($bits(table_write_t)),
      .DEPTH (MaxReads)
  ) u_write_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(engine_peel_abort_i || fail),
      .push_i (write_push),
      .data_i (write_push_data),
      .pop_i  (write_pop),
      .data_o (write_head),
      .empty_o(write_empty),
      .count_o(write_count_q)
  );

  psc_reg_fifo #(
      .DATA_W($bits(read_tag_t)),
      .DEPTH (MaxReads)
  ) u_tag_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(engine_peel_abort_i || start),
      .push_i (tag_push),
      .data_i (tag_push_data),
      .pop_i  (tag_pop),
      .data_o (tag_head),
      .empty_o(tag_empty),
      .count_o(tag_count_q)
  );

  // Count reads against the writes they may cause, so the write buffer never overflows
  assign read_room =
      ({1'b0, reads_pending_q} + {1'b0, write_count_q}) < (ReadCountW + 1)'(MaxReads);
  assign read_want = (state_q == PEEL_SEARCH) && (root_issue_q || node_edge_want_f2);
  assign read_node = root_issue_q ? root_node_q : adj_far_node_pad[node_next_edge_f2];

  // Writes go first, so a later read returns the mark, but a read once offered stays until taken.
  // The recent list covers the marks that such a read overtakes.
  always_comb begin
    peel_engine_req_valid_o = 1'b0;
    peel_engine_req_we_o = 1'b0;
    peel_engine_req_addr_o = read_node;
    peel_engine_req_wdata_o = write_head.word;
    if (read_hold_q) begin
      peel_engine_req_valid_o = 1'b1;
    end else if (!write_empty && (state_q != PEEL_IDLE) && (state_q != PEEL_DONE)) begin
      peel_engine_req_valid_o = 1'b1;
      peel_engine_req_we_o = 1'b1;
      peel_engine_req_addr_o = write_head.node;
    end else if (read_want && read_room) begin
      peel_engine_req_valid_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hold_q <= 1'b0;
    end else begin
      read_hold_q <= peel_engine_req_valid_o && !peel_engine_req_we_o && !engine_peel_req_ready_i
          && !engine_peel_abort_i && !fail;
    end
  end

  assign write_accept = peel_engine_req_valid_o && peel_engine_req_we_o && engine_peel_req_ready_i;
  assign read_accept = peel_engine_req_valid_o && !peel_engine_req_we_o && engine_peel_req_ready_i;
  assign write_pop = write_accept;
  assign node_edge_accept_f2 = read_accept && !root_issue_q;

  // Tag each read
  assign tag_push = read_accept;
  always_comb begin
    tag_push_data = '0;
    tag_push_data.node = read_node;
    if (root_issue_q) begin
      tag_push_data.root = 1'b1;
    end else begin
      tag_push_data.owner = adj_owner_pad[node_next_edge_f2];
      tag_push_data.edge_idx = node_next_edge_f2;
      tag_push_data.index = node_index_f2;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Responses
  //--------------------------------------------------------------------------------------------

  // Register each response with its tag
  assign tag_pop = engine_peel_rsp_valid_i && (state_q == PEEL_SEARCH) && !tag_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_r0_q <= 1'b0;
    end else begin
      rsp_valid_r0_q <= tag_pop && !engine_peel_abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_pop) begin
      rsp_data_r0_q <= engine_peel_rsp_data_i;
      rsp_bad_r0_q  <= engine_peel_rsp_uncorrectable_i;
      rsp_tag_r0_q  <= tag_head;
    end
  end

  // Decide whether the far node joins the tree
  always_comb begin
    rsp_recent = 1'b0;
    for (int unsigned i = 0; i < RecentDepth; i++) begin
      rsp_recent |= recent_valid_q[i] && (recent_node_q[i] == rsp_tag_r0_q.node);
    end
  end

  assign rsp_grown = rsp_tag_r0_q.owner
      || (rsp_growth_pad[EDGE_TU-rsp_tag_r0_q.edge_idx] == GROWTH_FULL);
  assign rsp_fresh = rebuild_q
      ? (rsp_data_r0_q.visited && (rsp_data_r0_q.parent_edge == ParentEdgeSearch))
      : !rsp_data_r0_q.visited;
  assign rsp_skip = (state_q == PEEL_SEARCH) && rsp_valid_r0_q && !rsp_bad_r0_q
      && rsp_tag_r0_q.root && !rebuild_q && rsp_data_r0_q.visited;
  assign discover = (state_q == PEEL_SEARCH) && rsp_valid_r0_q && !rsp_bad_r0_q
      && (rsp_tag_r0_q.root ? !rsp_skip
      : (rsp_grown && rsp_fresh && !rsp_recent));

  // Build the queue entry and the marked word
  always_comb begin
    discover_entry.parity = rsp_data_r0_q.defect;
    discover_entry.node   = rsp_tag_r0_q.node;
    for (int unsigned i = 0; i < NODE_EDGES; i++) begin
      discover_entry.full[i] = (rsp_data_r0_q.growth[i] == GROWTH_FULL);
    end
    if (rsp_tag_r0_q.root) begin
      discover_entry.parent_edge  = root_edge_q;
      discover_entry.parent_index = '0;
    end else begin
      discover_entry.parent_edge  = EDGE_TU - rsp_tag_r0_q.edge_idx;
      discover_entry.parent_index = rsp_tag_r0_q.index;
    end
    discover_word = rsp_data_r0_q;
    discover_word.visited = 1'b1;
    discover_word.parent_edge = rebuild_q ? discover_entry.parent_edge : ParentEdgeSearch;
  end

  assign write_push = discover;
  assign write_push_data = '{node: rsp_tag_r0_q.node, word: discover_word};

  //--------------------------------------------------------------------------------------------
  // Search pipeline: pop, adjacency, one read per candidate edge
  //--------------------------------------------------------------------------------------------

  psc_peel_pop #(
      .GRAPH       (GRAPH),
      .SEAM_MODE   (SEAM_MODE),
      .RANK_CLASS_W(RankClassW)
  ) u_pop (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .peel_pop_active_i         (state_q == PEEL_SEARCH),
      .peel_pop_clear_i          (engine_peel_abort_i || fail || start),
      .peel_pop_rebuild_i        (rebuild_q),
      .peel_pop_facing_i         (engine_peel_facing_i),
      .peel_pop_tags_i           (engine_peel_tags_i),
      .peel_pop_queue_ready_i    ((head_q != tail_q) && !queue_busy),
      .peel_pop_head_i           (head_q),
      .pop_queue_issue_o         (pop_issue),
      .pop_peel_inflight_o       (pop_inflight),
      .queue_pop_node_i          (queue_entry.node),
      .queue_pop_parent_edge_i   (queue_entry.parent_edge),
      .queue_pop_full_i          (queue_entry.full),
      .pop_adj_valid_o           (node_valid_f1),
      .pop_adj_node_o            (node_f1),
      .pop_adj_done_o            (node_done_f2),
      .adj_pop_valid_i           (adj_valid),
      .adj_pop_exists_i          (adj_exists),
      .adj_pop_far_kind_i        (adj_far_kind),
      .adj_pop_far_node_i        (adj_far_node),
      .adj_pop_owner_i           (adj_owner),
      .pop_peel_edge_want_o      (node_edge_want_f2),
      .pop_peel_edge_o           (node_next_edge_f2),
      .pop_peel_node_o           (node_f2),
      .pop_peel_index_o          (node_index_f2),
      .peel_pop_edge_accept_i    (node_edge_accept_f2),
      .peel_pop_boundary_found_i (boundary_found_q),
      .peel_pop_boundary_class_i (boundary_class_q),
      .peel_pop_boundary_node_i  (boundary_node_q),
      .peel_pop_boundary_edge_i  (boundary_edge_q),
      .pop_peel_boundary_better_o(node_boundary_better_f2),
      .pop_peel_boundary_class_o (node_boundary_class_f2),
      .pop_peel_boundary_edge_o  (node_boundary_edge_f2)
  );

  // A pass ends when the queue is empty and every read came back
  assign search_idle = (state_q == PEEL_SEARCH) && !root_issue_q && (reads_pending_q == '0)
      && !rsp_valid_r0_q && (head_q == tail_q) && !pop_inflight && !node_valid_f1
      && !adj_valid;
  assign search_end = search_idle && !fail;

  // Rebuild from the first grown boundary edge unless that is at the search root
  assign rebuild_start = search_end && !rebuild_q && boundary_found_q
      && (boundary_node_q != root_node_q);
  assign rebuild_skip = search_end && !rebuild_q && boundary_found_q
      && (boundary_node_q == root_node_q);

  //--------------------------------------------------------------------------------------------
  // Reverse walk and queue
  //--------------------------------------------------------------------------------------------

  psc_peel_walk #(
      .GRAPH    (GRAPH),
      .SEAM_MODE(SEAM_MODE)
  ) u_walk (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .peel_walk_active_i        (state_q == PEEL_WALK),
      .peel_walk_start_i         (start),
      .peel_walk_abort_i         (engine_peel_abort_i),
      .peel_walk_fail_i          (fail),
      .peel_walk_search_end_i    (search_end),
      .peel_walk_tail_i          (tail_q),
      .peel_walk_root_boundary_i (root_boundary_q),
      .peel_walk_root_edge_i     (root_edge_q),
      .peel_walk_distance_i      (engine_peel_job_i.distance),
      .peel_walk_tags_i          (engine_peel_tags_i),
      .walk_peel_fail_o          (walk_fail),
      .walk_peel_end_o           (walk_end),
      .walk_queue_read_o         (walk_queue_read),
      .walk_queue_read_index_o   (walk_queue_read_index),
      .walk_queue_toggle_read_o  (walk_queue_toggle_read),
      .walk_queue_toggle_write_o (walk_queue_toggle_write),
      .walk_queue_toggle_index_o (walk_queue_toggle_index),
      .queue_walk_entry_i        (queue_entry),
      .queue_walk_uncorrectable_i(queue_uncorrectable),
      .walk_adj_valid_o          (walk_adj_valid),
      .walk_adj_node_o           (walk_adj_node),
      .walk_adj_advance_o        (walk_adj_advance),
      .adj_walk_en_i             (adj_en),
      .adj_walk_valid_i          (adj_valid),
      .adj_walk_far_kind_i       (adj_far_kind),
      .adj_walk_far_node_i       (adj_far_node),
      .adj_walk_committed_i      (adj_committed),
      .adj_walk_cut_i            (adj_cut),
      .adj_walk_carry_i          (adj_carry),
      .adj_walk_seam_i           (adj_seam),
      .adj_walk_outcome_cut_i    (adj_outcome_cut),
      .adj_walk_lattice_col_i    ((GRAPH == GRAPH_X) ? adj_qubit_row : adj_qubit_col),
      .peel_trace_valid_o        (peel_trace_valid_o),
      .trace_peel_ready_i        (trace_peel_ready_i),
      .peel_trace_o              (peel_trace_o),
      .walk_cut_parity_o         (peel_cut_parity_o),
      .walk_cut_parity_late_o    (peel_cut_parity_late_o),
      .walk_facing_parity_o      (peel_facing_parity_o),
      .walk_offset_parity_o      (peel_offset_parity_o),
      .walk_cut_high_o           (peel_cut_high_o),
      .walk_cut_high_late_o      (peel_cut_high_late_o),
      .walk_carry_o              (peel_carry_o),
      .walk_seam_o               (peel_seam_o)
  );

  psc_peel_queue u_queue (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .abort_i                    (engine_peel_abort_i),
      .search_queue_append_i      (discover),
      .search_queue_append_index_i(tail_q),
      .search_queue_append_entry_i(discover_entry),
      .search_queue_pop_i         (pop_issue),
      .search_queue_pop_index_i   (head_q),
      .walk_queue_read_i          (walk_queue_read),
      .walk_queue_read_index_i    (walk_queue_read_index),
      .walk_queue_toggle_read_i   (walk_queue_toggle_read),
      .walk_queue_toggle_write_i  (walk_queue_toggle_write),
      .walk_queue_toggle_index_i  (walk_queue_toggle_index),
      .search_queue_root_edge_i   (root_edge_q),
      .queue_search_busy_o        (queue_busy),
      .queue_entry_o              (queue_entry),
      .queue_uncorrectable_o      (queue_uncorrectable),
      .queue_ecc_corrected_o      (peel_ecc_corrected_o),
      .queue_ecc_uncorrectable_o  (peel_ecc_uncorrectable_o)
  );

  //--------------------------------------------------------------------------------------------
  // Adjacency
  //--------------------------------------------------------------------------------------------

  // Walk select in a flop of its own, equal to state_q == PEEL_WALK. The node mux drives the
  // layer selects of the tag lookups, so it must not wait for a decode of the state.
  assign adj_walk_d = !engine_peel_abort_i && !start && !fail
      && (((state_q == PEEL_SEARCH) && search_end && !rsp_skip && !rebuild_start)
      || ((state_q == PEEL_WALK) && !walk_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_walk_q <= 1'b0;
    end else begin
      adj_walk_q <= adj_walk_d;
    end
  end

  // Rotate the tags by one layer each way, so that the three lookups share the node's layer as
  // select with no adder in front. The wrap is that of the layer sums they replace.
  always_comb begin
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      tags_below[l] = engine_peel_tags_i[LAYER_W'(l+MAX_LAYERS-1)];
      tags_above[l] = engine_peel_tags_i[LAYER_W'(l+1)];
    end
  end

  assign adj_node = adj_walk_q ? walk_adj_node : node_f1;

  // Decode the layer of both node sources and look up the tags below, at and above the node by
  // the decoded layer, so that neither the walk select nor a layer bit drives every lookup
  assign walk_layer_hot = layer_hot_t'(1) << walk_adj_node.layer;
  assign pop_layer_hot = layer_hot_t'(1) << node_f1.layer;
  assign adj_layer_hot = adj_walk_q ? walk_layer_hot : pop_layer_hot;

  always_comb begin
    adj_tags = '0;
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      if (adj_layer_hot[l]) begin
        adj_tags = adj_tags | {tags_above[l], engine_peel_tags_i[l], tags_below[l]};
      end
    end
  end

  assign adj_valid_in = adj_walk_q ? walk_adj_valid : node_valid_f1;
  assign adj_en = adj_walk_q ? (!adj_valid || walk_adj_advance) : (!adj_valid || node_done_f2);

  // Tile graphs, or the seam graphs in a seam decoder
  psc_adj_select #(
      .SEAM_MODE(SEAM_MODE)
  ) u_adj_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .en_i           (adj_en || engine_peel_abort_i || fail || start),
      .valid_i        (adj_valid_in && !engine_peel_abort_i && !fail && !start),
      .graph_i        (GRAPH),
      .distance_i     (engine_peel_job_i.distance),
      .node_i         (adj_node),
      .num_layers_i   (engine_peel_job_i.num_layers),
      .commit_layers_i(engine_peel_job_i.commit_layers),
      .final_window_i (engine_peel_job_i.final_window),
      .tag_below_i    (adj_tags[0]),
      .tag_i          (adj_tags[1]),
      .tag_above_i    (adj_tags[2]),
      .erasure_i      ('0),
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

  // Select per-edge outputs by a 3-bit index through views padded to eight edges
  assign adj_far_node_pad = {{(EdgeSlots - NODE_EDGES) {node_t'('0)}}, adj_far_node};
  assign adj_owner_pad = {{(EdgeSlots - NODE_EDGES) {1'b0}}, adj_owner};
  assign rsp_growth_pad = {{(EdgeSlots - NODE_EDGES) {GROWTH_W'(0)}}, rsp_data_r0_q.growth};

  //--------------------------------------------------------------------------------------------
  // Control
  //--------------------------------------------------------------------------------------------

  assign fail = ((state_q == PEEL_SEARCH) && ((rsp_valid_r0_q && rsp_bad_r0_q)
      || (pop_inflight && queue_uncorrectable)))
      || ((state_q == PEEL_WALK) && walk_fail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PEEL_IDLE;
      error_q <= 1'b0;
      rebuild_q <= 1'b0;
      root_issue_q <= 1'b0;
      root_boundary_q <= 1'b0;
      boundary_found_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      reads_pending_q <= '0;
      recent_valid_q <= '0;
    end else if (engine_peel_abort_i) begin
      state_q <= PEEL_IDLE;
      error_q <= 1'b0;
      root_issue_q <= 1'b0;
      reads_pending_q <= '0;
      recent_valid_q <= '0;
    end else if (start) begin
      state_q <= PEEL_DEFECT;
      error_q <= 1'b0;
      root_issue_q <= 1'b0;
      reads_pending_q <= '0;
      recent_valid_q <= '0;
    end else if (fail) begin
      state_q <= PEEL_DONE;
      error_q <= 1'b1;
      root_issue_q <= 1'b0;
    end else begin
      case (state_q)
        PEEL_DEFECT: begin
          if (defect_take && engine_peel_defect_end_i) begin
            state_q <= PEEL_DONE;
          end else if (defect_take) begin
            state_q <= PEEL_SEARCH;
            rebuild_q <= 1'b0;
            root_issue_q <= 1'b1;
            root_boundary_q <= 1'b0;
            boundary_found_q <= 1'b0;
            head_q <= '0;
            tail_q <= '0;
            recent_valid_q <= '0;
          end
        end
        PEEL_SEARCH: begin
          if (read_accept && root_issue_q) begin
            root_issue_q <= 1'b0;
          end
          if (rsp_skip) begin
            state_q <= PEEL_DEFECT;
          end else if (rebuild_start) begin
            rebuild_q <= 1'b1;
            root_issue_q <= 1'b1;
            root_boundary_q <= 1'b1;
            head_q <= '0;
            tail_q <= '0;
            recent_valid_q <= '0;
          end else if (search_end) begin
            state_q <= PEEL_WALK;
            root_boundary_q <= rebuild_q || rebuild_skip;
          end
          if (pop_issue) begin
            head_q <= head_q + 1'b1;
          end
          if (discover) begin
            tail_q <= tail_q + 1'b1;
            recent_valid_q <= {recent_valid_q[RecentDepth-2:0], 1'b1};
          end
          reads_pending_q <= reads_pending_q + ReadCountW'(read_accept)
              - ReadCountW'(rsp_valid_r0_q);
          if (node_boundary_better_f2) begin
            boundary_found_q <= 1'b1;
          end
        end
        PEEL_WALK: begin
          if (walk_end) begin
            state_q <= PEEL_DEFECT;
          end
        end
        PEEL_DONE: begin
          state_q <= PEEL_IDLE;
        end
        default: begin
          state_q <= PEEL_IDLE;
        end
      endcase
    end
  end

  // Root, first boundary edge and recent discoveries
  always_ff @(posedge clk_i) begin
    if (defect_take && !engine_peel_defect_end_i) begin
      root_node_q <= engine_peel_defect_node_i;
      root_edge_q <= PARENT_EDGE_NONE;
    end else if (rebuild_start || rebuild_skip) begin
      root_node_q <= boundary_node_q;
      root_edge_q <= boundary_edge_q;
    end
    if (node_boundary_better_f2) begin
      boundary_class_q <= node_boundary_class_f2;
      boundary_node_q  <= node_f2;
      boundary_edge_q  <= node_boundary_edge_f2;
    end
    if (discover) begin
      recent_node_q <= {recent_node_q[RecentDepth-2:0], rsp_tag_r0_q.node};
    end
  end

  assign peel_engine_done_o = (state_q == PEEL_DONE);
  assign peel_engine_uncorrectable_o = error_q;

endmodule
