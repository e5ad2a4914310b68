// Detector row reader

module psc_uf_reader
  import psc_pkg::*;
  import psc_uf_pkg::*;
#(
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  logic       start_i,
    input  logic       stop_i,
    input  dec_job_t   job_i,
    input  carry_row_t carry_i,
    output logic       idle_o,
    output logic       row_error_o,

    // Window store
    output logic     dec_store_req_valid_o,
    input  logic     store_dec_req_ready_i,
    output row_req_t dec_store_req_o,
    input  logic     store_dec_rsp_valid_i,
    input  row_rsp_t store_dec_rsp_i,

    // Seam owner's word 15 of a split round, read by the partner tile
    output logic      dec_peer_req_valid_o,
    input  logic      peer_dec_req_ready_i,
    output peer_req_t dec_peer_req_o,
    input  logic      peer_dec_rsp_valid_i,
    input  row_rsp_t  peer_dec_rsp_i,

    // Layer tags and detector words
    output layer_tag_t [ MAX_LAYERS-1:0] tags_o,
    output logic       [ NUM_GRAPHS-1:0] det_valid_o,
    output logic       [DET_INDEX_W-1:0] det_index_o,
    output logic       [     WORD_W-1:0] det_data_o,
    output logic                         rows_done_o,

    // Facing detectors of the other graph in merged rounds, closed in round E
    output logic [NUM_GRAPHS-1:0][MAX_LAYERS-1:0][MAX_HCOLS-1:0] facing_o,

    // Zero-weight scan, one layer at a time
    output logic                   scan_valid_o,
    output logic [    LAYER_W-1:0] scan_layer_o,
    output logic [DATA_QUBITS-1:0] erasure_o,
    input  logic [ NUM_GRAPHS-1:0] scan_ack_i,
    output logic                   scan_finished_o
);

  localparam int unsigned OutW = $clog2(ROW_OUTSTANDING + 1);
  localparam int unsigned PtrW = $clog2(ROW_OUTSTANDING);
  localparam int unsigned ErasureW = ERASURE_WORDS * WORD_W;
  localparam int unsigned GridCols = 4;

  typedef enum logic [3:0] {
    RQ_IDLE,
    RQ_HEADERS,
    RQ_DET,
    RQ_DET_WAIT,
    RQ_PEER_SELECT,
    RQ_PEER_WAIT,
    RQ_SCAN_SELECT,
    RQ_SCAN_FETCH,
    RQ_SCAN_WAIT,
    RQ_DRAIN
  } request_state_e;

  // The layer's header is in before its detector and seam words are requested, so each request
  // takes the header fields that its response needs
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ROW_WORD_W-1:0] word;
    logic absent;
    logic [3:0] facing;
    side_e side;
  } pending_t;

  request_state_e state_q;
  row_header_t [MAX_LAYERS-1:0] header_q;
  logic [LAYER_COUNT_W-1:0] headers_in_q;
  logic [LAYER_COUNT_W-1:0] layer_q;
  logic [ROW_WORDS-1:0] words_q;
  logic words_loaded_q;
  logic rows_done_q;
  logic scan_valid_q;
  logic scan_finished_q;
  logic [NUM_GRAPHS-1:0] scan_acked_q;
  logic [ErasureW-1:0] erasure_q;
  logic [NUM_GRAPHS-1:0][MAX_LAYERS-1:0][MAX_HCOLS-1:0] facing_det_q;
  logic [MAX_LAYERS-1:0][MAX_HCOLS-1:0] closure_q;
  logic peer_req_valid_q;
  logic peer_wait_q;

  pending_t [ROW_OUTSTANDING-1:0] pending_q;
  logic [PtrW-1:0] pending_head_q;
  logic [PtrW-1:0] pending_tail_q;
  logic [OutW-1:0] pending_count_q;

  logic [NUM_GRAPHS-1:0] det_valid_q;
  logic [DET_INDEX_W-1:0] det_index_q;
  logic [WORD_W-1:0] det_data_q;

  logic request_valid;
  row_req_t request;
  logic held_valid_q;
  row_req_t held_q;
  logic request_taken;
  logic [ROW_WORD_W-1:0] next_word;
  logic [ROW_WORDS-1:0] carry_words;
  logic [MAX_LAYERS-1:0] need_scan;
  logic [MAX_LAYERS-1:0] scan_left_q;
  logic [MAX_LAYERS-1:0] scan_pick;
  logic [LAYER_W-1:0] next_scan;
  logic [ROW_WORDS-1:0] scan_words;
  logic [MAX_LAYERS-1:0] split_owner;
  logic [MAX_LAYERS-1:0] split_partner;
  logic [MAX_LAYERS-1:0] peer_left_q;
  logic [MAX_LAYERS-1:0] peer_pick;
  logic [LAYER_W-1:0] next_peer;
  logic peer_north;
  tile_t peer_tile;
  logic [HCOL_W-1:0] hcol_last;
  logic [DET_STRIDE-1:0] hcol_mask;
  pending_t head;
  pending_t request_entry;

  // Carry words of layer 0, one per graph and detector word
  function automatic logic [WORD_W-1:0] carry_word(input carry_row_t carry, input int unsigned g,
                                                   input int unsigned k);
    logic [WORD_W-1:0] word;
    word = '0;
    for (int b = 0; b < 4; b++) begin
      if (4 * k + b < MAX_ROWS) begin
        word[DET_STRIDE*b+:DET_STRIDE] = carry[g][4*k+b];
      end
    end
    return word;
  endfunction

  always_comb begin
    carry_words = '0;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      for (int k = 0; k < DET_WORDS; k++) begin
        carry_words[ROW_WORD_DET_Z+DET_WORDS*g+k] = carry_word(carry_i, g, k) != '0;
      end
    end
  end

  // Layers whose zero-weight edges need a scan
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic in_window;
      logic erased_below;
      logic erased_above;
      in_window = LAYER_COUNT_W'(l) < job_i.num_layers;
      erased_below = (l > 0) && header_q[(l+MAX_LAYERS-1)%MAX_LAYERS].tag.erased;
      erased_above = (LAYER_COUNT_W'(l + 1) < job_i.num_layers)
          && header_q[(l+1)%MAX_LAYERS].tag.erased;
      need_scan[l] = in_window && ((header_q[l].summary[ROW_WORD_ERASURE+:ERASURE_WORDS] != '0)
          || header_q[l].tag.erased || erased_below || erased_above);
    end
  end

  // Lowest set bit of a layer mask, one-hot
  function automatic logic [MAX_LAYERS-1:0] lowest_layer(input logic [MAX_LAYERS-1:0] layers);
    logic [MAX_LAYERS-1:0] below;
    below = '0;
    for (int l = 1; l < MAX_LAYERS; l++) begin
      below[l] = below[l-1] || layers[l-1];
    end
    return layers & ~below;
  endfunction

  // Pick the lowest layer left to scan. The layers are registered as the scan starts and each is
  // cleared when it is picked, which keeps the layer count and the search off the words_q load.
  assign scan_pick = lowest_layer(scan_left_q);

  // Encode the pick and select its summary
  always_comb begin
    next_scan  = '0;
    scan_words = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (scan_pick[l]) begin
        next_scan  = next_scan | LAYER_W'(l);
        scan_words = scan_words | header_q[l].summary;
      end
    end
  end

  // Split rounds whose facing detectors take the seam readouts, from the own or the owner's row
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic split;
      split = !SEAM_MODE && (LAYER_COUNT_W'(l) < job_i.num_layers)
          && (header_q[l].tag.seam_phase == SEAM_SPLIT) && !header_q[l].tag.erased;
      split_owner[l] = split && header_q[l].tag.seam_owner;
      split_partner[l] = split && !header_q[l].tag.seam_owner;
    end
  end

  // Pick the lowest partner layer left to read, registered and cleared as for the scan
  assign peer_pick = lowest_layer(peer_left_q);

  // Encode the pick and select its side
  always_comb begin
    next_peer  = '0;
    peer_north = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (peer_pick[l]) begin
        next_peer  = next_peer | LAYER_W'(l);
        peer_north = peer_north || (header_q[l].tag.merged_side == SIDE_NORTH);
      end
    end
  end

  // Owner tile: west of a partner on a ZZ seam, north of it on an XX seam
  assign peer_tile = peer_north ? job_i.tile - tile_t'(GridCols) : job_i.tile - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_req_valid_q <= 1'b0;
      peer_wait_q <= 1'b0;
    end else begin
      if ((state_q == RQ_PEER_SELECT) && (peer_left_q != '0) && !stop_i) begin
        peer_req_valid_q <= 1'b1;
      end else if (peer_dec_req_ready_i) begin
        peer_req_valid_q <= 1'b0;
      end
      if (peer_req_valid_q && peer_dec_req_ready_i) begin
        peer_wait_q <= 1'b1;
      end else if (peer_dec_rsp_valid_i) begin
        peer_wait_q <= 1'b0;
      end
    end
  end

  // Load the layers left to read and scan as each pass starts, and clear each layer as it is
  // picked. A stop is left off these enables to keep its fan-out down. The masks are read only in
  // the select states, and each pass loads its mask before it reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_left_q <= '0;
      scan_left_q <= '0;
    end else begin
      if ((state_q == RQ_DET_WAIT) && (pending_count_q == '0)) begin
        peer_left_q <= split_partner;
      end else if (state_q == RQ_PEER_SELECT) begin
        peer_left_q <= peer_left_q & ~peer_pick;
      end
      if ((state_q == RQ_PEER_SELECT) && (peer_left_q == '0)) begin
        scan_left_q <= need_scan;
      end else if (state_q == RQ_SCAN_SELECT) begin
        scan_left_q <= scan_left_q & ~scan_pick;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == RQ_PEER_SELECT) && (peer_left_q != '0)) begin
      dec_peer_req_o <= '{tile: peer_tile, slot: job_i.first_round[SLOT_W-1:0] + SLOT_W'(next_peer)};
    end
  end

  assign dec_peer_req_valid_o = peer_req_valid_q;

  // Lowest row word still to read in this layer
  always_comb begin
    next_word = '0;
    for (int w = ROW_WORDS - 1; w >= 0; w--) begin
      if (words_q[w]) begin
        next_word = ROW_WORD_W'(w);
      end
    end
  end

  always_comb begin
    request_valid = 1'b0;
    request = '{slot: job_i.first_round[SLOT_W-1:0] + layer_q, word: next_word};
    case (state_q)
      RQ_HEADERS: begin
        request_valid = 1'b1;
        request.word  = ROW_WORD_W'(ROW_WORD_HEADER);
      end
      RQ_DET, RQ_SCAN_FETCH: request_valid = words_loaded_q && (words_q != '0);
      RQ_DRAIN: begin
        request_valid = held_valid_q;
        request = held_q;
      end
      default: request_valid = 1'b0;
    endcase
    if (pending_count_q == OutW'(ROW_OUTSTANDING)) begin
      request_valid = 1'b0;
    end
  end

  assign dec_store_req_valid_o = request_valid;
  assign dec_store_req_o = request;
  assign request_taken = request_valid && store_dec_req_ready_i;

  // A request offered when the job stops is still offered until taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q <= '0;
    end else if (state_q != RQ_DRAIN) begin
      held_valid_q <= request_valid && !store_dec_req_ready_i;
      held_q <= request;
    end else if (request_taken) begin
      held_valid_q <= 1'b0;
    end
  end

  // Requests in flight, answered in order
  assign head = pending_q[pending_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else begin
      if (request_taken) begin
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (store_dec_rsp_valid_i) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      pending_count_q <= pending_count_q + OutW'(request_taken) - OutW'(store_dec_rsp_valid_i);
    end
  end

  // Take the header fields of a detector or seam word with the request
  always_comb begin
    logic [2:0] det_word;
    logic [LAYER_W-1:0] layer;
    det_word = 3'(request.word - ROW_WORD_W'(ROW_WORD_DET_Z));
    layer = layer_q[LAYER_W-1:0];
    request_entry = '{
        layer: layer,
        word: request.word,
        absent: header_q[layer].tag.absent[det_word[2]],
        facing: facing_rows(
            header_q[layer].tag.seam_phase,
            header_q[layer].tag.merged_side,
            det_word[2],
            det_word[1:0],
            job_i.distance
        ),
        side: header_q[layer].tag.merged_side
    };
  end

  always_ff @(posedge clk_i) begin
    if (request_taken) begin
      pending_q[pending_tail_q] <= request_entry;
    end
  end

  // Valid bits of a detector word: rows up to d, half-columns up to (d - 3) / 2
  assign hcol_last = job_i.distance[DIST_W-1:1] - 1'b1;

  always_comb begin
    hcol_mask = '0;
    for (int h = 0; h < DET_STRIDE; h++) begin
      hcol_mask[h] = (HCOL_W'(h) <= hcol_last) && (h < MAX_HCOLS);
    end
  end

  function automatic logic [WORD_W-1:0] det_mask(input logic [1:0] k, input distance_t distance,
                                                 input logic [DET_STRIDE-1:0] hcols);
    logic [WORD_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < 4; b++) begin
      if ({k, 2'(b)} <= ROW_W'(distance)) begin
        mask[DET_STRIDE*b+:DET_STRIDE] = hcols;
      end
    end
    return mask;
  endfunction

  // Facing plaquette row of the other graph in rounds S to E, which tile windows leave out: one
  // flag per row of detector word k
  function automatic logic [3:0] facing_rows(input seam_phase_e phase, input side_e side,
                                             input logic graph, input logic [1:0] k,
                                             input distance_t distance);
    logic [3:0] rows;
    logic measured_x;
    logic [ROW_W-1:0] facing_row;
    rows = '0;
    measured_x = (side == SIDE_NORTH) || (side == SIDE_SOUTH);
    facing_row = ((side == SIDE_EAST) || (side == SIDE_SOUTH)) ? ROW_W'(distance) : '0;
    for (int b = 0; b < 4; b++) begin
      rows[b] = (phase != SEAM_NONE) && (graph != measured_x) && ({k, 2'(b)} == facing_row);
    end
    return rows;
  endfunction

  function automatic logic [WORD_W-1:0] facing_mask(input logic [3:0] rows);
    logic [WORD_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < 4; b++) begin
      mask[DET_STRIDE*b+:DET_STRIDE] = {DET_STRIDE{rows[b]}};
    end
    return mask;
  endfunction

  // Seam readouts k' and k' + 1 of each facing node h, with k' = 2h or 2h + 1 by row and graph
  function automatic logic [MAX_HCOLS-1:0] seam_closure(input logic [WORD_W-1:0] word,
                                                        input side_e side, input logic distance_odd,
                                                        input logic [DET_STRIDE-1:0] hcols);
    logic [MAX_HCOLS-1:0] closure;
    logic other_x;
    logic row_odd;
    logic odd;
    other_x = (side == SIDE_EAST) || (side == SIDE_WEST);
    row_odd = ((side == SIDE_EAST) || (side == SIDE_SOUTH)) && distance_odd;
    odd = row_odd ^ other_x;
    for (int h = 0; h < MAX_HCOLS; h++) begin
      closure[h] = hcols[h] && (odd ? (word[SEAM_ROW_DET+2*h+1] ^ word[SEAM_ROW_DET+2*h+2])
          : (word[SEAM_ROW_DET+2*h] ^ word[SEAM_ROW_DET+2*h+1]));
    end
    return closure;
  endfunction

  // Fold the facing row's byte of a detector word
  function automatic logic [MAX_HCOLS-1:0] facing_byte(input logic [WORD_W-1:0] word);
    logic [MAX_HCOLS-1:0] bits;
    bits = '0;
    for (int b = 0; b < 4; b++) begin
      bits |= word[DET_STRIDE*b+:MAX_HCOLS];
    end
    return bits;
  endfunction

  // Take each response in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [2:0] det_word;
    logic [ROW_WORD_W-1:0] erasure_word;
    logic graph;
    logic [WORD_W-1:0] data;
    logic [WORD_W-1:0] facing_bits;
    if (!rst_ni) begin
      header_q <= '0;
      headers_in_q <= '0;
      erasure_q <= '0;
      facing_det_q <= '0;
      closure_q <= '0;
      det_valid_q <= '0;
      det_index_q <= '0;
      det_data_q <= '0;
    end else begin
      det_valid_q <= '0;
      if (start_i && (state_q == RQ_IDLE)) begin
        headers_in_q <= '0;
        facing_det_q <= '0;
        closure_q <= '0;
      end
      if ((state_q == RQ_SCAN_SELECT) && (scan_left_q != '0)) begin
        erasure_q <= '0;
      end
      if (store_dec_rsp_valid_i && (state_q != RQ_DRAIN) && !store_dec_rsp_i.uncorrectable) begin
        det_word = 3'(head.word - ROW_WORD_W'(ROW_WORD_DET_Z));
        erasure_word = head.word - ROW_WORD_W'(ROW_WORD_ERASURE);
        graph = det_word[2];
        data = store_dec_rsp_i.data;
        if (head.word == ROW_WORD_W'(ROW_WORD_HEADER)) begin
          header_q[head.layer] <= row_header_t'(data);
          headers_in_q <= headers_in_q + 1'b1;
        end else if (head.word < ROW_WORD_W'(ROW_WORD_ERASURE)) begin
          if (head.layer == '0) begin
            data = data ^ carry_word(carry_i, int'(graph), int'(det_word[1:0]));
          end
          if (head.absent) begin
            data = '0;
          end
          det_valid_q[graph] <= 1'b1;
          det_index_q <= {head.layer, det_word[1:0]};
          facing_bits = data & det_mask(
              det_word[1:0], job_i.distance, hcol_mask
          ) & facing_mask(
              head.facing
          );

          // Only one word of a graph and layer holds the facing row, so it is written whatever
          // its bits; this keeps the response data off the write enable
          if (!SEAM_MODE && (head.facing != '0)) begin
            facing_det_q[graph][head.layer] <= facing_byte(facing_bits);
          end
          det_data_q <= data & det_mask(
              det_word[1:0], job_i.distance, hcol_mask
          ) & ~facing_mask(
              head.facing
          );
        end else if (head.word < ROW_WORD_W'(ROW_WORD_SEAM)) begin
          erasure_q[WORD_W*int'(erasure_word)+:WORD_W] <= data;
        end else if (!SEAM_MODE) begin
          closure_q[head.layer] <= seam_closure(data, head.side, job_i.distance[0], hcol_mask);
        end
      end
      if ((state_q == RQ_PEER_WAIT) && peer_dec_rsp_valid_i && !peer_dec_rsp_i.uncorrectable) begin
        closure_q[layer_q[LAYER_W-1:0]] <= seam_closure(
            peer_dec_rsp_i.data,
            header_q[layer_q[LAYER_W-1:0]].tag.merged_side,
            job_i.distance[0],
            hcol_mask
        );
      end
    end
  end

  assign row_error_o = ((store_dec_rsp_valid_i && store_dec_rsp_i.uncorrectable)
      || (peer_dec_rsp_valid_i && peer_dec_rsp_i.uncorrectable))
      && (state_q != RQ_DRAIN) && (state_q != RQ_IDLE);

  // Request sequence: headers, detector words, then erasure words of each scanned layer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RQ_IDLE;
      layer_q <= '0;
      words_q <= '0;
      words_loaded_q <= 1'b0;
      rows_done_q <= 1'b0;
      scan_valid_q <= 1'b0;
      scan_finished_q <= 1'b0;
      scan_acked_q <= '0;
    end else if (stop_i && (state_q != RQ_DRAIN)) begin
      state_q <= RQ_DRAIN;
      scan_valid_q <= 1'b0;
    end else begin
      case (state_q)
        RQ_IDLE: begin
          if (start_i) begin
            layer_q <= '0;
            words_loaded_q <= 1'b0;
            rows_done_q <= 1'b0;
            scan_finished_q <= 1'b0;
            scan_valid_q <= 1'b0;
            state_q <= RQ_HEADERS;
          end
        end
        RQ_HEADERS: begin
          if (request_taken) begin
            if (layer_q == job_i.num_layers - 1'b1) begin
              layer_q <= '0;
              state_q <= RQ_DET;
            end else begin
              layer_q <= layer_q + 1'b1;
            end
          end
        end
        RQ_DET: begin
          if (!words_loaded_q) begin
            if (headers_in_q > layer_q) begin
              words_q <= (header_q[layer_q[LAYER_W-1:0]].summary
                  | ((layer_q == '0) ? carry_words : '0))
                  & (ROW_WORDS'({DET_WORDS * NUM_GRAPHS{1'b1}} << ROW_WORD_DET_Z)
                  | (ROW_WORDS'(split_owner[layer_q[LAYER_W-1:0]]) << ROW_WORD_SEAM));
              words_loaded_q <= 1'b1;
            end
          end else if (words_q == '0) begin
            words_loaded_q <= 1'b0;
            if (layer_q == job_i.num_layers - 1'b1) begin
              state_q <= RQ_DET_WAIT;
            end else begin
              layer_q <= layer_q + 1'b1;
            end
          end else if (request_taken) begin
            words_q[next_word] <= 1'b0;
          end
        end
        RQ_DET_WAIT: begin
          if (pending_count_q == '0) begin
            layer_q <= '0;
            state_q <= RQ_PEER_SELECT;
          end
        end
        RQ_PEER_SELECT: begin
          if (peer_left_q == '0) begin
            rows_done_q <= 1'b1;
            layer_q <= '0;
            state_q <= RQ_SCAN_SELECT;
          end else begin
            layer_q <= LAYER_COUNT_W'(next_peer);
            state_q <= RQ_PEER_WAIT;
          end
        end
        RQ_PEER_WAIT: begin
          if (peer_dec_rsp_valid_i) begin
            layer_q <= layer_q + 1'b1;
            state_q <= RQ_PEER_SELECT;
          end
        end
        RQ_SCAN_SELECT: begin
          if (scan_left_q == '0) begin
            scan_finished_q <= 1'b1;
            state_q <= RQ_IDLE;
          end else begin
            layer_q <= LAYER_COUNT_W'(next_scan);
            words_q <= scan_words & ROW_WORDS'({ERASURE_WORDS{1'b1}} << ROW_WORD_ERASURE);
            words_loaded_q <= 1'b1;
            state_q <= RQ_SCAN_FETCH;
          end
        end
        RQ_SCAN_FETCH: begin
          if (words_q == '0) begin
            words_loaded_q <= 1'b0;
            state_q <= RQ_SCAN_WAIT;
          end else if (request_taken) begin
            words_q[next_word] <= 1'b0;
          end
        end
        RQ_SCAN_WAIT: begin
          if (!scan_valid_q) begin
            if (pending_count_q == '0) begin
              scan_valid_q <= 1'b1;
              scan_acked_q <= '0;
            end
          end else if ((scan_acked_q | scan_ack_i) == '1) begin
            scan_valid_q <= 1'b0;
            layer_q <= layer_q + 1'b1;
            state_q <= RQ_SCAN_SELECT;
          end else begin
            scan_acked_q <= scan_acked_q | scan_ack_i;
          end
        end
        RQ_DRAIN: begin
          if ((pending_count_q == '0) && !held_valid_q && !peer_req_valid_q && !peer_wait_q) begin
            state_q <= RQ_IDLE;
          end
        end
        default: state_q <= RQ_IDLE;
      endcase
    end
  end

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      tags_o[l] = header_q[l].tag;
    end
  end

  assign det_valid_o = det_valid_q;
  assign det_index_o = det_index_q;
  assign det_data_o = det_data_q;
  assign rows_done_o = rows_done_q;

  // Close the facing detectors of the graph that a layer's merge does not measure
  always_comb begin
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        logic other;
        other = ((header_q[l].tag.merged_side == SIDE_EAST)
            || (header_q[l].tag.merged_side == SIDE_WEST)) == (g == int'(GRAPH_X));
        facing_o[g][l] = facing_det_q[g][l] ^ (other ? closure_q[l] : '0);
      end
    end
  end
  assign scan_valid_o = scan_valid_q;
  assign scan_layer_o = layer_q[LAYER_W-1:0];
  assign erasure_o = erasure_q[DATA_QUBITS-1:0];
  assign scan_finished_o = scan_finished_q;
  assign idle_o = (state_q == RQ_IDLE) && (pending_count_q == '0);

  logic unused_erasure;
  assign unused_erasure = ^{erasure_q[ErasureW-1:DATA_QUBITS], job_i.first_round[ROUND_W-1:SLOT_W],
                            job_i.commit_layers, job_i.final_window, job_i.clear_carry};

endmodule
