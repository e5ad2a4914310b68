// Seam row reader

module psc_seam_reader
  import psc_pkg::*;
  import psc_uf_pkg::ROW_OUTSTANDING;
(
    input logic clk_i,
    input logic rst_ni,

    // Job of the seam decoder
    input  logic      job_start_i,
    input  seam_job_t job_i,
    output logic      idle_o,

    // Virtual row reads of the inner decoder
    input  logic     dec_reader_req_valid_i,
    output logic     reader_dec_req_ready_o,
    input  row_req_t dec_reader_req_i,
    output logic     reader_dec_rsp_valid_o,
    output row_rsp_t reader_dec_rsp_o,

    // Reads of tile rows and seam store words
    output logic      seam_store_req_valid_o,
    input  logic      store_seam_req_ready_i,
    output seam_req_t seam_store_req_o,
    input  logic      store_seam_rsp_valid_i,
    input  row_rsp_t  store_seam_rsp_i,

    // Sources of the uncorrectable words of this job
    output seam_row_error_t reader_seam_row_error_o
);

  // A layer takes both headers and the seam store word, then the seam and facing words that the
  // headers' summary bits mark as nonzero
  localparam int unsigned ReadIndexW = 3;
  localparam int unsigned HeaderReads = 3;
  localparam int unsigned WordReads = 4;
  localparam int unsigned Outstanding = 8;
  localparam int unsigned OutstandingW = $clog2(Outstanding + 1);
  localparam int unsigned TagPtrW = $clog2(Outstanding);
  localparam int unsigned InfoDepth = 8;
  localparam int unsigned InfoPtrW = $clog2(InfoDepth);
  localparam int unsigned QueueDepth = ROW_OUTSTANDING;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ChainNodes = MAX_DISTANCE - 1;
  localparam int unsigned ErasureBits = SEAM_QUBITS + 2;
  localparam int unsigned StoreBits = SEAM_FIELD_FACING_HIGH + FACING_NODES;

  // Bit of the erased flag in a row header: the layer tag's lowest bit
  localparam int unsigned TagErased = 0;

  typedef enum logic [ReadIndexW-1:0] {
    READ_OWNER_HEADER   = 3'd0,
    READ_PARTNER_HEADER = 3'd1,
    READ_STORE          = 3'd2,
    READ_OWNER_SEAM     = 3'd3,
    READ_PARTNER_SEAM   = 3'd4,
    READ_OWNER_FACING   = 3'd5,
    READ_PARTNER_FACING = 3'd6
  } read_index_e;

  // Word reads of a layer, one bit each, in read order
  typedef enum logic [1:0] {
    WORD_OWNER_SEAM     = 2'd0,
    WORD_PARTNER_SEAM   = 2'd1,
    WORD_OWNER_FACING   = 2'd2,
    WORD_PARTNER_FACING = 2'd3
  } word_index_e;

  // Virtual row of one layer, packed. The inner decoder reads it in the detector row map: seam
  // node k of the measured graph and chain node k' of the other graph at {row k, h 0}; word 9
  // holds the erasure flags of seam qubit q at bit q and of the low and high tile-qubit edges at
  // bits 13 and 14; the tag marks the measured graph by MERGED_SIDE, east for ZZ, south for XX.
  typedef struct packed {
    logic uncorrectable;
    layer_tag_t tag;
    logic [SEAM_STAB_BITS-1:0] measured;
    logic [ChainNodes-1:0] chain;
    logic [ErasureBits-1:0] erasure;
  } virtual_row_t;

  // What the header reads of a layer found
  typedef struct packed {
    logic erased;
    logic uncorrectable;
    logic [WordReads-1:0] need;
    logic [StoreBits-1:0] store;
  } layer_info_t;

  // Layer and kind of a read in flight
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    read_index_e read;
  } read_tag_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ROW_WORD_W-1:0] word;
  } pending_t;

  seam_job_t job_q;
  round_t start_offset_q;
  round_t start_next_q;
  graph_e measured_graph;
  graph_e other_graph;
  logic active_q;

  // Header reads
  logic [LAYER_COUNT_W-1:0] header_layer_q;
  logic [1:0] header_read_q;
  logic header_valid;
  logic header_take;

  // Word reads
  logic [LAYER_COUNT_W-1:0] word_layer_q;
  logic [WordReads-1:0] word_sent_q;
  logic [WordReads-1:0] word_left;
  logic word_known;
  logic word_valid;
  logic word_take;
  logic word_skip;
  word_index_e word_pick;

  // Request port
  logic hold_q;
  logic hold_word_q;
  logic use_word;
  logic request_pending;
  logic [LAYER_W-1:0] request_layer;
  read_index_e request_read;
  logic [OutstandingW-1:0] outstanding_q;
  logic fetch_taken;
  logic [ROW_WORD_W-1:0] owner_facing_word;
  logic [ROW_WORD_W-1:0] partner_facing_word;

  // Reads in flight
  read_tag_t [Outstanding-1:0] tag_q;
  logic [TagPtrW-1:0] tag_head_q;
  logic [TagPtrW-1:0] tag_tail_q;
  read_tag_t response_tag;

  // Collect
  layer_info_t [InfoDepth-1:0] info_q;
  logic [LAYER_COUNT_W-1:0] info_layers_q;
  logic [LAYER_COUNT_W-1:0] build_layer_q;
  layer_info_t build_info;
  logic [WordReads-1:0][WORD_W-1:0] word_data_q;
  logic [WordReads-1:0] word_arrived_q;
  logic word_bad_q;
  logic [WordReads-1:0] word_arriving;
  logic [WordReads-1:0][WORD_W-1:0] word_data;
  logic build;
  logic build_last;
  virtual_row_t built_row;
  virtual_row_t [MAX_LAYERS-1:0] rows_q;
  logic [MAX_LAYERS-1:0] built_q;

  // Answers
  pending_t [QueueDepth-1:0] queue_q;
  logic [QueuePtrW-1:0] queue_head_q;
  logic [QueuePtrW-1:0] queue_tail_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  pending_t head;
  virtual_row_t head_row;
  logic rsp_valid_q;
  row_rsp_t rsp_q;

  assign measured_graph = job_q.vertical ? GRAPH_X : GRAPH_Z;
  assign other_graph = job_q.vertical ? GRAPH_Z : GRAPH_X;

  // Take the job; the offsets of rounds S and S + 1 from the window's first round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      start_offset_q <= '0;
      start_next_q <= '0;
    end else if (job_start_i) begin
      job_q <= job_i;
      start_offset_q <= job_i.merge_start - job_i.window.first_round;
      start_next_q <= job_i.merge_start + 1'b1 - job_i.window.first_round;
    end
  end

  //------------------------------------------------------------------------------------------
  // Requests: header reads run ahead, word reads follow the headers that call for them
  //------------------------------------------------------------------------------------------

  // Facing plaquette row of the other graph: row d of the owner, row 0 of the partner
  assign owner_facing_word = ROW_WORD_W'(ROW_WORD_DET_Z) + ROW_WORD_W'(DET_WORDS * other_graph)
      + ROW_WORD_W'(job_q.window.distance[DIST_W-1:2]);
  assign partner_facing_word = ROW_WORD_W'(ROW_WORD_DET_Z) + ROW_WORD_W'(DET_WORDS * other_graph);

  // Header reads of a layer whose info entry the build has freed
  assign header_valid = active_q && (header_layer_q < job_q.window.num_layers)
      && ({1'b0, header_layer_q} < {1'b0, build_layer_q} + (LAYER_COUNT_W + 1)'(InfoDepth));

  // Word reads of the oldest layer whose headers are in; a layer without one is passed in a cycle
  assign word_known = active_q && (word_layer_q < info_layers_q);
  assign word_left = info_q[word_layer_q[InfoPtrW-1:0]].need & ~word_sent_q;
  assign word_valid = word_known && (word_left != '0);
  assign word_skip = word_known && (word_left == '0);

  always_comb begin
    word_pick = WORD_OWNER_SEAM;
    for (int w = WordReads - 1; w >= 0; w--) begin
      if (word_left[w]) begin
        word_pick = word_index_e'(w);
      end
    end
  end

  // A request that waits keeps its source, so it stays stable until taken
  assign use_word = hold_q ? hold_word_q : word_valid;
  assign request_pending = use_word ? word_valid : header_valid;
  assign request_layer = use_word ? word_layer_q[LAYER_W-1:0] : header_layer_q[LAYER_W-1:0];
  assign request_read = use_word ? read_index_e'(READ_OWNER_SEAM + word_pick)
      : read_index_e'(header_read_q);

  assign seam_store_req_valid_o = request_pending && (outstanding_q < OutstandingW'(Outstanding));
  assign fetch_taken = seam_store_req_valid_o && store_seam_req_ready_i;
  assign word_take = fetch_taken && use_word;
  assign header_take = fetch_taken && !use_word;

  always_comb begin
    seam_store_req_o = '{
        seam_store: 1'b0,
        tile: job_q.window.tile,
        merge_slot: job_q.merge_slot,
        slot: job_q.window.first_round[SLOT_W-1:0] + SLOT_W'(request_layer),
        word: ROW_WORD_W'(ROW_WORD_HEADER)
    };
    case (request_read)
      READ_PARTNER_HEADER: seam_store_req_o.tile = job_q.partner;
      READ_STORE: begin
        seam_store_req_o.seam_store = 1'b1;
        seam_store_req_o.word = '0;
      end
      READ_OWNER_SEAM: seam_store_req_o.word = ROW_WORD_W'(ROW_WORD_SEAM);
      READ_PARTNER_SEAM: begin
        seam_store_req_o.tile = job_q.partner;
        seam_store_req_o.word = ROW_WORD_W'(ROW_WORD_SEAM);
      end
      READ_OWNER_FACING: seam_store_req_o.word = owner_facing_word;
      READ_PARTNER_FACING: begin
        seam_store_req_o.tile = job_q.partner;
        seam_store_req_o.word = partner_facing_word;
      end
      default: seam_store_req_o.word = ROW_WORD_W'(ROW_WORD_HEADER);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      header_layer_q <= '0;
      header_read_q <= '0;
      word_layer_q <= '0;
      word_sent_q <= '0;
      hold_q <= 1'b0;
      hold_word_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      hold_q <= seam_store_req_valid_o && !store_seam_req_ready_i;
      hold_word_q <= use_word;
      outstanding_q <= outstanding_q + OutstandingW'(fetch_taken)
          - OutstandingW'(store_seam_rsp_valid_i);
      if (job_start_i) begin
        active_q <= 1'b1;
        header_layer_q <= '0;
        header_read_q <= '0;
        word_layer_q <= '0;
        word_sent_q <= '0;
      end else begin
        if (build_last) begin
          active_q <= 1'b0;
        end
        if (header_take) begin
          if (header_read_q == 2'(HeaderReads - 1)) begin
            header_read_q  <= '0;
            header_layer_q <= header_layer_q + 1'b1;
          end else begin
            header_read_q <= header_read_q + 1'b1;
          end
        end
        if (word_skip || (word_take && (word_left == (WordReads'(1) << word_pick)))) begin
          word_layer_q <= word_layer_q + 1'b1;
          word_sent_q  <= '0;
        end else if (word_take) begin
          word_sent_q <= word_sent_q | (WordReads'(1) << word_pick);
        end
      end
    end
  end

  // Kind and layer of every read in flight, in request order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_head_q <= '0;
      tag_tail_q <= '0;
    end else begin
      if (fetch_taken) begin
        tag_tail_q <= tag_tail_q + 1'b1;
      end
      if (store_seam_rsp_valid_i) begin
        tag_head_q <= tag_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_taken) begin
      tag_q[tag_tail_q] <= '{layer: request_layer, read: request_read};
    end
  end

  assign response_tag = tag_q[tag_head_q];

  //------------------------------------------------------------------------------------------
  // Collect the header reads of each layer, then build its virtual row once its words are in
  //------------------------------------------------------------------------------------------

  // Note which words each header marks as nonzero, and keep the seam store word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_layers_q <= '0;
    end else if (job_start_i) begin
      info_layers_q <= '0;
    end else if (store_seam_rsp_valid_i && (response_tag.read == READ_STORE)) begin
      info_layers_q <= info_layers_q + 1'b1;
    end
  end

  logic [ROW_WORDS-1:0] response_summary;
  logic [ InfoPtrW-1:0] entry;

  // Summary bits of a header, above its layer tag
  assign response_summary = store_seam_rsp_i.data[$bits(layer_tag_t)+:ROW_WORDS];
  assign entry = response_tag.layer[InfoPtrW-1:0];

  always_ff @(posedge clk_i) begin
    if (store_seam_rsp_valid_i) begin
      case (response_tag.read)
        READ_OWNER_HEADER: begin
          info_q[entry].erased <= store_seam_rsp_i.data[TagErased];
          info_q[entry].uncorrectable <= store_seam_rsp_i.uncorrectable;
          info_q[entry].need[WORD_OWNER_SEAM] <= response_summary[ROW_WORD_SEAM];
          info_q[entry].need[WORD_OWNER_FACING] <= response_summary[owner_facing_word];
        end
        READ_PARTNER_HEADER: begin
          info_q[entry].erased <= info_q[entry].erased || store_seam_rsp_i.data[TagErased];
          info_q[entry].uncorrectable <= info_q[entry].uncorrectable
              || store_seam_rsp_i.uncorrectable;
          info_q[entry].need[WORD_PARTNER_SEAM] <= response_summary[ROW_WORD_SEAM];
          info_q[entry].need[WORD_PARTNER_FACING] <= response_summary[partner_facing_word];
        end
        READ_STORE: begin
          info_q[entry].uncorrectable <= info_q[entry].uncorrectable
              || store_seam_rsp_i.uncorrectable;
          info_q[entry].store <= store_seam_rsp_i.data[StoreBits-1:0];
        end
        default: ;
      endcase
    end
  end

  // Note the source of every uncorrectable word of the job, so that only tile rows get rebuilt
  seam_row_error_t row_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_error_q <= '0;
    end else if (job_start_i) begin
      row_error_q <= '0;
    end else if (store_seam_rsp_valid_i && store_seam_rsp_i.uncorrectable) begin
      unique case (response_tag.read)
        READ_STORE: row_error_q.store <= 1'b1;
        READ_OWNER_HEADER, READ_OWNER_SEAM, READ_OWNER_FACING: row_error_q.owner <= 1'b1;
        default: row_error_q.partner <= 1'b1;
      endcase
    end
  end

  assign reader_seam_row_error_o = row_error_q;

  // Words of the layer being built; a word that the header marks as zero reads as zero
  assign build_info = info_q[build_layer_q[InfoPtrW-1:0]];

  always_comb begin
    word_arriving = '0;
    if (store_seam_rsp_valid_i && (response_tag.read >= READ_OWNER_SEAM)) begin
      word_arriving[2'(response_tag.read-READ_OWNER_SEAM)] = 1'b1;
    end
    for (int w = 0; w < WordReads; w++) begin
      word_data[w] = '0;
      if (word_arriving[w]) begin
        word_data[w] = store_seam_rsp_i.data;
      end else if (build_info.need[w]) begin
        word_data[w] = word_data_q[w];
      end
    end
  end

  assign build = active_q && (build_layer_q < info_layers_q)
      && ((word_arrived_q | word_arriving) == build_info.need);
  assign build_last = build && (build_layer_q == job_q.window.num_layers - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_layer_q <= '0;
      word_arrived_q <= '0;
      word_bad_q <= 1'b0;
    end else if (job_start_i) begin
      build_layer_q <= '0;
      word_arrived_q <= '0;
      word_bad_q <= 1'b0;
    end else if (build) begin
      build_layer_q <= build_layer_q + 1'b1;
      word_arrived_q <= '0;
      word_bad_q <= 1'b0;
    end else if (word_arriving != '0) begin
      word_arrived_q <= word_arrived_q | word_arriving;
      word_bad_q <= word_bad_q || store_seam_rsp_i.uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < WordReads; w++) begin
      if (word_arriving[w]) begin
        word_data_q[w] <= store_seam_rsp_i.data;
      end
    end
  end

  // Virtual row of the layer being built: seam nodes k and chain nodes k' at {row k, h 0}
  always_comb begin
    logic [WORD_W-1:0] owner_seam;
    logic [WORD_W-1:0] partner_seam;
    logic [MAX_HCOLS-1:0] owner_nodes;
    logic [MAX_HCOLS-1:0] partner_nodes;
    logic [LAYER_COUNT_W-1:0] layer;
    distance_t distance;
    logic round_start;
    logic round_after_start;
    logic round_split;
    logic round_before_split;
    logic carry_layer;
    virtual_row_t row;

    owner_seam = word_data[WORD_OWNER_SEAM];
    partner_seam = word_data[WORD_PARTNER_SEAM];
    distance = job_q.window.distance;
    layer = build_layer_q;

    // Rounds S and S + 1 by their offsets, E as the last layer of the final window
    round_start = (start_offset_q == round_t'(layer));
    round_after_start = (start_next_q == round_t'(layer));
    round_split = job_q.window.final_window && (layer == job_q.window.num_layers - 1'b1);
    round_before_split = job_q.window.final_window
        && (layer == job_q.window.num_layers - LAYER_COUNT_W'(2));
    carry_layer = (layer == '0);

    // Layer tag: the merged side names the measured graph, east for ZZ and south for XX
    row = '0;
    row.uncorrectable = build_info.uncorrectable || word_bad_q
        || ((word_arriving != '0) && store_seam_rsp_i.uncorrectable);
    row.tag.erased = build_info.erased;
    row.tag.absent[measured_graph] = round_start || round_split;
    row.tag.bottom[measured_graph] = round_after_start;
    row.tag.top[measured_graph] = round_before_split;
    row.tag.merged_side = job_q.vertical ? SIDE_SOUTH : SIDE_EAST;
    row.tag.seam_slot = job_q.merge_slot;
    row.tag.seam_owner = 1'b1;

    // Seam nodes k = 0 to d of rounds S + 1 to E - 1, with their artificial defects and in layer
    // 0 the carry of the merge's last window
    if (!round_start && !round_split) begin
      for (int k = 0; k < SEAM_STAB_BITS; k++) begin
        row.measured[k] = (owner_seam[SEAM_ROW_DET+k] ^ build_info.store[SEAM_FIELD_MEASURED+k]
            ^ (carry_layer && job_q.carry[measured_graph][k])) && (DIST_W'(k) <= distance);
      end
    end

    // Facing nodes h of both tiles with their artificial defects: the owner is the west tile of
    // ZZ and the north tile of XX, and its facing row is row d
    owner_nodes = MAX_HCOLS'(word_data[WORD_OWNER_FACING] >> {distance[1:0], 3'b000})
        ^ build_info.store[SEAM_FIELD_FACING_LOW+:MAX_HCOLS];
    partner_nodes = word_data[WORD_PARTNER_FACING][MAX_HCOLS-1:0]
        ^ build_info.store[SEAM_FIELD_FACING_HIGH+:MAX_HCOLS];

    // Chain node k' takes h = k' / 2 of the west or south tile when even, else of the other
    for (int k = 0; k < ChainNodes; k++) begin
      logic from_owner;
      logic node;
      from_owner = job_q.vertical ? (k % 2 == 1) : (k % 2 == 0);
      node = from_owner ? owner_nodes[k/2] : partner_nodes[k/2];

      // Close the facing stabilizers with the seam readouts k' and k' + 1 in round E
      if (round_split) begin
        node = node ^ owner_seam[SEAM_ROW_DET+k] ^ owner_seam[SEAM_ROW_DET+k+1];
      end
      node = node ^ (carry_layer && job_q.carry[other_graph][k]);
      row.chain[k] = node && (DIST_W'(k + 2) <= distance);
    end

    // Seam qubits q, then the tile-qubit edges of the chain's first and last node
    for (int q = 0; q < SEAM_QUBITS; q++) begin
      row.erasure[q] = owner_seam[SEAM_ROW_ERASURE+q] && (DIST_W'(q + 1) <= distance);
    end
    row.erasure[SEAM_QUBITS] = job_q.vertical ? partner_seam[SEAM_ROW_EDGE_ERASURE]
        : owner_seam[SEAM_ROW_EDGE_ERASURE];
    row.erasure[SEAM_QUBITS+1] = job_q.vertical ? owner_seam[SEAM_ROW_EDGE_ERASURE]
        : partner_seam[SEAM_ROW_EDGE_ERASURE];
    built_row = row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= '0;
    end else if (job_start_i) begin
      built_q <= '0;
    end else if (build) begin
      built_q[build_layer_q[LAYER_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (build) begin
      rows_q[build_layer_q[LAYER_W-1:0]] <= built_row;
    end
  end

  //------------------------------------------------------------------------------------------
  // Answer the inner decoder's reads in order, once their layer is built
  //------------------------------------------------------------------------------------------

  assign reader_dec_req_ready_o = (queue_count_q != QueueCountW'(QueueDepth));
  assign queue_push = dec_reader_req_valid_i && reader_dec_req_ready_o;
  assign head = queue_q[queue_head_q];
  assign head_row = rows_q[head.layer];
  assign queue_pop = (queue_count_q != '0) && built_q[head.layer];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QueueCountW'(queue_push) - QueueCountW'(queue_pop);
    end
  end

  // Index each read by its layer in the window
  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_tail_q] <= '{
          layer: LAYER_W'(dec_reader_req_i.slot - job_q.window.first_round[SLOT_W-1:0]),
          word: dec_reader_req_i.word
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      rsp_q <= '{
          uncorrectable: head_row.uncorrectable,
          data:
          virtual_word
          (
              head_row.tag,
              head_row.measured,
              head_row.chain,
              head_row.erasure,
              head.word,
              measured_graph
          )
      };
    end
  end

  // Expand a packed row into the detector row word map
  function automatic logic [WORD_W-1:0] det_word(input logic [SEAM_STAB_BITS-1:0] nodes,
                                                 input logic [1:0] quarter);
    logic [WORD_W-1:0] word;
    logic [4*ROW_WORD_W-1:0] padded;
    padded = {{(4 * ROW_WORD_W - SEAM_STAB_BITS) {1'b0}}, nodes};
    word   = '0;
    for (int b = 0; b < 4; b++) begin
      word[DET_STRIDE*b] = padded[4*quarter+b];
    end
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] virtual_word(
      input layer_tag_t tag, input logic [SEAM_STAB_BITS-1:0] measured,
      input logic [ChainNodes-1:0] chain, input logic [ErasureBits-1:0] erasure,
      input logic [ROW_WORD_W-1:0] word, input graph_e measured_graph_i);
    logic [NUM_GRAPHS-1:0][SEAM_STAB_BITS-1:0] nodes;
    logic [ROW_WORDS-1:0] summary;
    logic [WORD_W-1:0] data;
    logic [2:0] index;
    nodes[measured_graph_i] = measured;
    nodes[!measured_graph_i] = SEAM_STAB_BITS'(chain);
    summary = '0;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      for (int q = 0; q < DET_WORDS; q++) begin
        summary[ROW_WORD_DET_Z+DET_WORDS*g+q] = det_word(nodes[g], 2'(q)) != '0;
      end
    end
    summary[ROW_WORD_ERASURE] = erasure != '0;
    data = '0;
    if (word == ROW_WORD_W'(ROW_WORD_HEADER)) begin
      data = {summary, tag};
    end else if (word < ROW_WORD_W'(ROW_WORD_ERASURE)) begin
      index = 3'(word - ROW_WORD_W'(ROW_WORD_DET_Z));
      data  = det_word(nodes[index[2]], index[1:0]);
    end else if (word == ROW_WORD_W'(ROW_WORD_ERASURE)) begin
      data = WORD_W'(erasure);
    end
    return data;
  endfunction

  assign reader_dec_rsp_valid_o = rsp_valid_q;
  assign reader_dec_rsp_o = rsp_q;
  assign idle_o = !active_q && (outstanding_q == '0);

  logic unused_job;
  assign unused_job = ^{job_q.merge_start, job_q.window.clear_carry, job_q.window.commit_layers,
                       job_q.carry[other_graph][MAX_ROWS-1:ChainNodes]};

endmodule
