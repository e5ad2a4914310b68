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
    input  row_rsp_t  store_seam_rsp_i
);

  // Reads of one layer: both headers, both seam words, both facing words, the seam store word
  localparam int unsigned LayerReads = 7;
  localparam int unsigned ReadIndexW = 3;
  localparam int unsigned Outstanding = 8;
  localparam int unsigned OutstandingW = $clog2(Outstanding + 1);
  localparam int unsigned QueueDepth = ROW_OUTSTANDING;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ChainNodes = MAX_DISTANCE - 1;
  localparam int unsigned ErasureBits = SEAM_QUBITS + 2;

  // Bit of the erased flag in a row header: the layer tag's lowest bit
  localparam int unsigned TagErased = 0;

  typedef enum logic [ReadIndexW-1:0] {
    READ_OWNER_HEADER   = 3'd0,
    READ_PARTNER_HEADER = 3'd1,
    READ_OWNER_SEAM     = 3'd2,
    READ_PARTNER_SEAM   = 3'd3,
    READ_OWNER_FACING   = 3'd4,
    READ_PARTNER_FACING = 3'd5,
    READ_STORE          = 3'd6
  } read_index_e;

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

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ROW_WORD_W-1:0] word;
  } pending_t;

  seam_job_t job_q;
  round_t start_offset_q;
  round_t start_next_q;
  graph_e measured_graph;
  graph_e other_graph;

  // Fetch
  logic fetch_active_q;
  logic [LAYER_W-1:0] fetch_layer_q;
  read_index_e fetch_read_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic fetch_taken;
  logic [SLOT_W-1:0] fetch_slot;
  logic [ROW_WORD_W-1:0] owner_facing_word;
  logic [ROW_WORD_W-1:0] partner_facing_word;

  // Collect
  logic [LAYER_W-1:0] collect_layer_q;
  read_index_e collect_read_q;
  logic collect_bad_q;
  logic [LayerReads-2:0][WORD_W-1:0] collect_word_q;
  logic collect_last;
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
  // Fetch the words of each layer in order
  //------------------------------------------------------------------------------------------

  assign fetch_slot = job_q.window.first_round[SLOT_W-1:0] + SLOT_W'(fetch_layer_q);

  // Facing plaquette row of the other graph: row d of the owner, row 0 of the partner
  assign owner_facing_word = ROW_WORD_W'(ROW_WORD_DET_Z) + ROW_WORD_W'(DET_WORDS * other_graph)
      + ROW_WORD_W'(job_q.window.distance[DIST_W-1:2]);
  assign partner_facing_word = ROW_WORD_W'(ROW_WORD_DET_Z) + ROW_WORD_W'(DET_WORDS * other_graph);

  always_comb begin
    seam_store_req_o = '{
        seam_store: 1'b0,
        tile: job_q.window.tile,
        merge_slot: job_q.merge_slot,
        slot: fetch_slot,
        word: ROW_WORD_W'(ROW_WORD_HEADER)
    };
    case (fetch_read_q)
      READ_PARTNER_HEADER: seam_store_req_o.tile = job_q.partner;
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
      READ_STORE: begin
        seam_store_req_o.seam_store = 1'b1;
        seam_store_req_o.word = '0;
      end
      default: seam_store_req_o.word = ROW_WORD_W'(ROW_WORD_HEADER);
    endcase
  end

  assign seam_store_req_valid_o = fetch_active_q && (outstanding_q < OutstandingW'(Outstanding));
  assign fetch_taken = seam_store_req_valid_o && store_seam_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_layer_q  <= '0;
      fetch_read_q   <= READ_OWNER_HEADER;
      outstanding_q  <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(fetch_taken)
          - OutstandingW'(store_seam_rsp_valid_i);
      if (job_start_i) begin
        fetch_active_q <= 1'b1;
        fetch_layer_q  <= '0;
        fetch_read_q   <= READ_OWNER_HEADER;
      end else if (fetch_taken) begin
        if (fetch_read_q == READ_STORE) begin
          fetch_read_q  <= READ_OWNER_HEADER;
          fetch_layer_q <= fetch_layer_q + 1'b1;
          if ({1'b0, fetch_layer_q} == job_q.window.num_layers - 1'b1) begin
            fetch_active_q <= 1'b0;
          end
        end else begin
          fetch_read_q <= read_index_e'(fetch_read_q + 1'b1);
        end
      end
    end
  end

  //------------------------------------------------------------------------------------------
  // Build each layer's virtual row from its seven words
  //------------------------------------------------------------------------------------------

  assign collect_last = store_seam_rsp_valid_i && (collect_read_q == READ_STORE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_layer_q <= '0;
      collect_read_q  <= READ_OWNER_HEADER;
      collect_bad_q   <= 1'b0;
    end else if (job_start_i) begin
      collect_layer_q <= '0;
      collect_read_q  <= READ_OWNER_HEADER;
      collect_bad_q   <= 1'b0;
    end else if (store_seam_rsp_valid_i) begin
      if (collect_last) begin
        collect_read_q  <= READ_OWNER_HEADER;
        collect_layer_q <= collect_layer_q + 1'b1;
        collect_bad_q   <= 1'b0;
      end else begin
        collect_read_q <= read_index_e'(collect_read_q + 1'b1);
        collect_bad_q  <= collect_bad_q || store_seam_rsp_i.uncorrectable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_seam_rsp_valid_i && !collect_last) begin
      collect_word_q[collect_read_q] <= store_seam_rsp_i.data;
    end
  end

  // Virtual row of the collected layer: seam nodes k and chain nodes k' at {row k, h 0}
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
    virtual_row_t row;

    owner_seam = collect_word_q[READ_OWNER_SEAM];
    partner_seam = collect_word_q[READ_PARTNER_SEAM];
    distance = job_q.window.distance;
    layer = {1'b0, collect_layer_q};

    // Rounds S and S + 1 by their offsets, E as the last layer of the final window
    round_start = (start_offset_q == round_t'(layer));
    round_after_start = (start_next_q == round_t'(layer));
    round_split = job_q.window.final_window && (layer == job_q.window.num_layers - 1'b1);
    round_before_split = job_q.window.final_window
        && (layer == job_q.window.num_layers - LAYER_COUNT_W'(2));

    // Layer tag: the merged side names the measured graph, east for ZZ and south for XX
    row = '0;
    row.uncorrectable = collect_bad_q || store_seam_rsp_i.uncorrectable;
    row.tag.erased = collect_word_q[READ_OWNER_HEADER][TagErased] || collect_word_q[READ_PARTNER_HEADER][TagErased];
    row.tag.absent[measured_graph] = round_start || round_split;
    row.tag.bottom[measured_graph] = round_after_start;
    row.tag.top[measured_graph] = round_before_split;
    row.tag.merged_side = job_q.vertical ? SIDE_SOUTH : SIDE_EAST;
    row.tag.seam_slot = job_q.merge_slot;
    row.tag.seam_owner = 1'b1;

    // Seam nodes k = 0 to d of rounds S + 1 to E - 1, with their artificial defects
    if (!round_start && !round_split) begin
      for (int k = 0; k < SEAM_STAB_BITS; k++) begin
        row.measured[k] = (owner_seam[SEAM_ROW_DET+k] ^ store_seam_rsp_i.data[SEAM_FIELD_MEASURED+k])
            && (DIST_W'(k) <= distance);
      end
    end

    // Facing nodes h of both tiles with their artificial defects: the owner is the west tile of
    // ZZ and the north tile of XX, and its facing row is row d
    owner_nodes = MAX_HCOLS'(collect_word_q[READ_OWNER_FACING] >> {distance[1:0], 3'b000})
        ^ store_seam_rsp_i.data[SEAM_FIELD_FACING_LOW+:MAX_HCOLS];
    partner_nodes = collect_word_q[READ_PARTNER_FACING][MAX_HCOLS-1:0]
        ^ store_seam_rsp_i.data[SEAM_FIELD_FACING_HIGH+:MAX_HCOLS];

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
    end else if (collect_last) begin
      built_q[collect_layer_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (collect_last) begin
      rows_q[collect_layer_q] <= built_row;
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
  assign idle_o = !fetch_active_q && (outstanding_q == '0);

  logic unused_job;
  assign unused_job = ^{job_q.merge_start, job_q.window.clear_carry, job_q.window.commit_layers};

endmodule
