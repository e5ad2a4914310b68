// Seam store

module psc_seam_store
  import psc_pkg::*;
#(
    localparam int unsigned AddrW = SEAM_STORE_ADDR_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Sweep and scrub timing, shared with the banks
    input logic             init_done_i,
    input logic [AddrW-1:0] sweep_addr_i,
    input logic             scrub_en_i,
    input logic             scrub_tick_i,

    // Built rounds, which hand the word of a merged round to a new merge
    input logic         [NUM_TILES-1:0] build_store_built_valid_i,
    input built_round_t [NUM_TILES-1:0] build_store_built_i,

    // Seam crossings of the tile decoders
    input  logic      [NUM_TILES-1:0] dec_store_xor_valid_i,
    output logic      [NUM_TILES-1:0] store_dec_xor_ready_o,
    input  seam_xor_t [NUM_TILES-1:0] dec_store_xor_i,

    // Reads of the seam decoders
    input  logic     [NUM_SEAM_ENGINES-1:0]            seam_store_req_valid_i,
    output logic     [NUM_SEAM_ENGINES-1:0]            store_seam_req_ready_o,
    input  logic     [NUM_SEAM_ENGINES-1:0][AddrW-1:0] seam_store_req_addr_i,
    output logic     [NUM_SEAM_ENGINES-1:0]            store_seam_rsp_valid_o,
    output row_rsp_t [NUM_SEAM_ENGINES-1:0]            store_seam_rsp_o,

    // ECC events
    output logic store_unit_ecc_corrected_o,
    output logic store_unit_ecc_uncorrectable_o
);

  // Crossing write-backs: room for every crossing read in the three stages and one more
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned TilePtrW = $clog2(NUM_TILES);

  // Words of the store as rows and columns, for the decoded claim write
  localparam int unsigned ColumnW = AddrW / 2;
  localparam int unsigned Columns = 2 ** ColumnW;
  localparam int unsigned Rows = SEAM_STORE_WORDS / Columns;

  typedef enum logic [1:0] {
    KIND_READ  = 2'd0,
    KIND_CROSS = 2'd1,
    KIND_SCRUB = 2'd2,
    KIND_WRITE = 2'd3
  } kind_e;

  // Access in the RAM cycle and on its way to the response
  typedef struct packed {
    logic valid;
    kind_e kind;
    logic engine;
    logic word_valid;
    logic cancel;
    logic [AddrW-1:0] addr;
  } access_t;

  // Word ownership: a merge owns a word from the first build of its round there
  logic [SEAM_STORE_WORDS-1:0] word_valid_q;
  logic [SEAM_STORE_WORDS-1:0] word_generation_q;
  logic [SEAM_STORE_WORDS-1:0][1:0] word_built_q;

  logic [NUM_TILES-1:0] claim_pending_q;
  logic [NUM_TILES-1:0][AddrW-1:0] claim_addr_q;
  logic [NUM_TILES-1:0] claim_generation_q;
  logic [NUM_TILES-1:0] claim_owner_q;
  logic [NUM_TILES-1:0] claim_take;
  logic claim_any;
  logic [TilePtrW-1:0] claim_select;
  logic [AddrW-1:0] claim_word;
  logic claim_side;
  logic claim_clear;
  logic claim_forward;
  logic [1:0] claim_built;
  logic claim_write_q;
  logic claim_write_clear_q;
  logic [AddrW-1:0] claim_write_word_q;
  logic claim_write_generation_q;
  logic claim_write_side_q;
  logic [Rows-1:0] claim_row;
  logic [Columns-1:0] claim_column;
  logic [Columns-1:0] claim_write_column_q;
  logic [Rows-1:0] claim_write_clear_row_q;
  logic [Rows-1:0][1:0] claim_write_side_row_q;
  logic [SEAM_STORE_WORDS-1:0] word_clear;
  logic [SEAM_STORE_WORDS-1:0][1:0] word_set;

  // Grants
  logic sweep_grant_s0;
  logic [NUM_SEAM_ENGINES-1:0] read_eligible_s0;
  logic [NUM_SEAM_ENGINES-1:0] read_grant_s0;
  logic read_engine_s0;
  logic read_last_q;
  logic write_back_grant_s0;
  logic [NUM_TILES-1:0] cross_eligible_s0;
  logic [NUM_TILES-1:0] cross_grant_s0;
  logic cross_any_s0;
  logic [TilePtrW-1:0] cross_select_s0;
  logic [TilePtrW-1:0] cross_last_q;
  logic cross_room_s0;
  logic scrub_write_grant_s0;
  logic scrub_read_grant_s0;
  logic any_grant_s0;
  access_t access_s0;
  logic [AddrW-1:0] cross_addr_s0;
  logic [WORD_W-1:0] write_data_s0;

  // Pipeline
  access_t access_s1_q;
  access_t read_s2_q;
  access_t read_s3_q;
  logic [WORD_W-1:0] access_data_s1_q;
  code_word_t access_code_s1;
  code_word_t ram_rdata_s2;
  code_word_t code_s3_q;
  logic [SEAM_DEFECT_W-1:0] defects_s1_q;
  logic [SEAM_DEFECT_W-1:0] defects_s2_q;
  logic [SEAM_DEFECT_W-1:0] defects_s3_q;
  logic [WORD_W-1:0] decoded_data_s3;
  logic decoded_corrected_s3;
  logic decoded_uncorrectable_s3;
  logic checked_s3;
  logic [WORD_W-1:0] cross_data_s3;
  logic match_s1;
  logic match_s2;
  logic match_s3;

  logic [NUM_SEAM_ENGINES-1:0] rsp_valid_s4_q;
  row_rsp_t rsp_s4_q;
  logic ecc_corrected_s4_q;
  logic ecc_uncorrectable_s4_q;

  // Crossing write-back queue
  logic [QueueDepth-1:0][AddrW-1:0] queue_addr_q;
  logic [QueueDepth-1:0][WORD_W-1:0] queue_data_q;
  logic [QueueDepth-1:0] queue_occupied;
  logic [QueuePtrW-1:0] queue_head_q;
  logic [QueuePtrW-1:0] queue_tail_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic [QueueCountW-1:0] cross_in_flight;
  logic queue_push;
  logic queue_pop;

  // Scrubber
  logic scrub_due_q;
  logic [AddrW-1:0] scrub_addr_q;
  logic scrub_write_valid_q;
  logic [AddrW-1:0] scrub_write_addr_q;
  logic [WORD_W-1:0] scrub_write_data_q;
  logic scrub_busy;
  logic scrub_push;

  //------------------------------------------------------------------------------------------
  // Word ownership
  //------------------------------------------------------------------------------------------

  // Hold each merged round that a tile built until its turn; a tile builds one round per period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_pending_q <= '0;
      claim_addr_q <= '0;
      claim_generation_q <= '0;
      claim_owner_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (build_store_built_valid_i[t]
            && (build_store_built_i[t].tag.seam_phase != SEAM_NONE)) begin
          claim_pending_q[t] <= 1'b1;
          claim_addr_q[t] <= {
            build_store_built_i[t].tag.seam_slot, build_store_built_i[t].round[SLOT_W-1:0]
          };
          claim_generation_q[t] <= build_store_built_i[t].round[SLOT_W];
          claim_owner_q[t] <= build_store_built_i[t].tag.seam_owner;
        end else if (claim_take[t]) begin
          claim_pending_q[t] <= 1'b0;
        end
      end
    end
  end

  // Take the lowest pending claim
  always_comb begin
    claim_select = '0;
    for (int t = NUM_TILES - 1; t >= 0; t--) begin
      if (claim_pending_q[t]) begin
        claim_select = TilePtrW'(t);
      end
    end
  end

  assign claim_any = (claim_pending_q != '0);
  assign claim_take = claim_any ? (NUM_TILES'(1) << claim_select) : '0;

  // Forward the claim of the cycle before, which is written one cycle late to keep the word
  // decode off the decision path
  assign claim_word = claim_addr_q[claim_select];
  assign claim_side = claim_owner_q[claim_select];
  assign claim_forward = claim_write_q && (claim_write_word_q == claim_word);

  always_comb begin
    claim_built = word_built_q[claim_word];
    if (claim_forward) begin
      if (claim_write_clear_q) begin
        claim_built = '0;
      end
      claim_built[claim_write_side_q] = 1'b1;
    end
  end

  // A second build of the same side, or a build of another generation, starts a new round: the
  // word is empty until its first crossing. The two tiles' builds of one round claim it once.
  // A forwarded claim has left the word at its own generation.
  assign claim_clear = claim_any && (claim_built[claim_side] || (claim_forward
      ? (claim_write_generation_q != claim_generation_q[claim_select])
      : (word_generation_q[claim_word] != claim_generation_q[claim_select])));

  // Register the claim for its write, decoded by rows and columns to keep each fan-out small
  assign claim_row = Rows'(1) << claim_word[AddrW-1:ColumnW];
  assign claim_column = Columns'(1) << claim_word[ColumnW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_write_q <= 1'b0;
      claim_write_clear_q <= 1'b0;
      claim_write_word_q <= '0;
      claim_write_generation_q <= 1'b0;
      claim_write_side_q <= 1'b0;
      claim_write_column_q <= '0;
      claim_write_clear_row_q <= '0;
      claim_write_side_row_q <= '0;
    end else begin
      claim_write_q <= claim_any;
      claim_write_clear_row_q <= claim_clear ? claim_row : '0;
      for (int r = 0; r < Rows; r++) begin
        claim_write_side_row_q[r] <= (claim_any && claim_row[r]) ? 2'(1 << claim_side) : '0;
      end
      if (claim_any) begin
        claim_write_clear_q <= claim_clear;
        claim_write_word_q <= claim_word;
        claim_write_generation_q <= claim_generation_q[claim_select];
        claim_write_side_q <= claim_side;
        claim_write_column_q <= claim_column;
      end
    end
  end

  // Find the word of the claim write
  for (genvar w = 0; w < SEAM_STORE_WORDS; w++) begin : g_claim_write
    localparam int unsigned Row = w >> ColumnW;
    localparam int unsigned Column = w & (Columns - 1);

    assign word_clear[w] = claim_write_clear_row_q[Row] && claim_write_column_q[Column];
    assign word_set[w]   = claim_write_column_q[Column] ? claim_write_side_row_q[Row] : 2'b00;
  end

  // Write each claim one cycle late. No access looks a word up in that cycle, because reads and
  // crossings are not granted while a claim waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      word_generation_q <= '0;
      word_built_q <= '0;
    end else begin
      // Mark and look up words in stage 1, off the grant path. Both moved by one cycle, so
      // every access still sees the marks of the accesses granted before it.
      if (access_s1_q.valid && (access_s1_q.kind == KIND_CROSS)) begin
        word_valid_q[access_s1_q.addr] <= 1'b1;
      end
      for (int w = 0; w < SEAM_STORE_WORDS; w++) begin
        if (word_clear[w]) begin
          word_valid_q[w] <= 1'b0;
          word_generation_q[w] <= claim_write_generation_q;
          word_built_q[w] <= word_set[w];
        end else if (word_set[w] != 2'b00) begin
          word_built_q[w] <= word_built_q[w] | word_set[w];
        end
      end
    end
  end

  //------------------------------------------------------------------------------------------
  // Arbitration
  //------------------------------------------------------------------------------------------

  // Words with a crossing between its read and its write: three stages, then the queue
  localparam int unsigned Pending = 3 + QueueDepth;

  logic [Pending-1:0] pending_valid;
  logic [Pending-1:0][AddrW-1:0] pending_addr;

  assign pending_valid[0] = access_s1_q.valid && (access_s1_q.kind == KIND_CROSS);
  assign pending_valid[1] = read_s2_q.valid && (read_s2_q.kind == KIND_CROSS);
  assign pending_valid[2] = read_s3_q.valid && (read_s3_q.kind == KIND_CROSS);
  assign pending_addr[0] = access_s1_q.addr;
  assign pending_addr[1] = read_s2_q.addr;
  assign pending_addr[2] = read_s3_q.addr;
  assign pending_valid[Pending-1:3] = queue_occupied;
  assign pending_addr[Pending-1:3] = queue_addr_q;

  function automatic logic in_flight(input logic [AddrW-1:0] addr, input logic [Pending-1:0] valid,
                                     input logic [Pending-1:0][AddrW-1:0] pending);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < Pending; p++) begin
      hit = hit || (valid[p] && (pending[p] == addr));
    end
    return hit;
  endfunction

  for (genvar q = 0; q < QueueDepth; q++) begin : g_queue_occupied
    localparam logic [QueuePtrW-1:0] Entry = QueuePtrW'(q);
    logic [QueuePtrW-1:0] offset;

    // Count from the head, which works because the depth is a power of two
    assign offset = Entry - queue_head_q;
    assign queue_occupied[q] = QueueCountW'(offset) < queue_count_q;
  end

  assign sweep_grant_s0 = !init_done_i;

  // Reads of the seam decoders wait for a crossing of the same word and for pending claims
  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_read_eligible
    assign read_eligible_s0[e] = init_done_i && !claim_any && seam_store_req_valid_i[e]
        && !in_flight(
        seam_store_req_addr_i[e], pending_valid, pending_addr
    );
  end

  // Alternate the engines when both wait
  assign read_engine_s0 = read_eligible_s0[1] && (!read_eligible_s0[0] || !read_last_q);
  assign read_grant_s0  = (read_eligible_s0 != '0) ? (NUM_SEAM_ENGINES'(1) << read_engine_s0) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_last_q <= 1'b0;
    end else if (read_grant_s0 != '0) begin
      read_last_q <= read_engine_s0;
    end
  end

  assign write_back_grant_s0 = init_done_i && (read_grant_s0 == '0) && (queue_count_q != '0);

  // Start a crossing only with room in the queue for every crossing in flight
  assign cross_in_flight = QueueCountW'(access_s1_q.valid && (access_s1_q.kind == KIND_CROSS))
      + QueueCountW'(read_s2_q.valid && (read_s2_q.kind == KIND_CROSS))
      + QueueCountW'(read_s3_q.valid && (read_s3_q.kind == KIND_CROSS));
  assign cross_room_s0 = (queue_count_q + cross_in_flight) < QueueCountW'(QueueDepth);

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_cross_eligible
    assign cross_eligible_s0[t] = dec_store_xor_valid_i[t] && !in_flight(
        {dec_store_xor_i[t].merge_slot, dec_store_xor_i[t].round_slot}, pending_valid, pending_addr
    );
  end

  // Take the tiles in turn, starting after the last one taken
  always_comb begin
    cross_select_s0 = '0;
    for (int k = NUM_TILES; k >= 1; k--) begin
      logic [TilePtrW-1:0] t;
      t = cross_last_q + TilePtrW'(k);
      if (cross_eligible_s0[t]) begin
        cross_select_s0 = t;
      end
    end
  end

  assign cross_any_s0 = init_done_i && !claim_any && (read_grant_s0 == '0)
      && !write_back_grant_s0 && cross_room_s0 && (cross_eligible_s0 != '0);
  assign cross_grant_s0 = cross_any_s0 ? (NUM_TILES'(1) << cross_select_s0) : '0;
  assign cross_addr_s0 = {
    dec_store_xor_i[cross_select_s0].merge_slot, dec_store_xor_i[cross_select_s0].round_slot
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_last_q <= '0;
    end else if (cross_any_s0) begin
      cross_last_q <= cross_select_s0;
    end
  end

  // Scrub last: one read at a time, and only with no write-back of its own left
  assign scrub_busy = (access_s1_q.valid && (access_s1_q.kind == KIND_SCRUB))
      || (read_s2_q.valid && (read_s2_q.kind == KIND_SCRUB))
      || (read_s3_q.valid && (read_s3_q.kind == KIND_SCRUB));
  assign scrub_write_grant_s0 = init_done_i && (read_grant_s0 == '0) && !write_back_grant_s0
      && !cross_any_s0 && scrub_write_valid_q;
  assign scrub_read_grant_s0 = init_done_i && (read_grant_s0 == '0) && !write_back_grant_s0
      && !cross_any_s0 && !scrub_write_valid_q && !scrub_busy && scrub_en_i && scrub_due_q;

  assign any_grant_s0 = sweep_grant_s0 || (read_grant_s0 != '0) || write_back_grant_s0
      || cross_any_s0 || scrub_write_grant_s0 || scrub_read_grant_s0;

  assign store_seam_req_ready_o = read_grant_s0;
  assign store_dec_xor_ready_o = cross_grant_s0;

  // Select the granted access
  always_comb begin
    access_s0 = '{
        valid: any_grant_s0,
        kind: KIND_WRITE,
        engine: 1'b0,
        word_valid: 1'b1,
        cancel: 1'b0,
        addr: sweep_addr_i
    };
    write_data_s0 = '0;
    if (read_grant_s0 != '0) begin
      access_s0.kind   = KIND_READ;
      access_s0.engine = read_engine_s0;
      access_s0.addr   = seam_store_req_addr_i[read_engine_s0];
    end else if (write_back_grant_s0) begin
      access_s0.addr = queue_addr_q[queue_head_q];
      write_data_s0  = queue_data_q[queue_head_q];
    end else if (cross_any_s0) begin
      access_s0.kind = KIND_CROSS;
      access_s0.addr = cross_addr_s0;
    end else if (scrub_write_grant_s0) begin
      access_s0.addr = scrub_write_addr_q;
      write_data_s0  = scrub_write_data_q;
    end else if (scrub_read_grant_s0) begin
      access_s0.kind = KIND_SCRUB;
      access_s0.addr = scrub_addr_q;
    end
  end

  //------------------------------------------------------------------------------------------
  // RAM and read pipeline
  //------------------------------------------------------------------------------------------

  // Find scrub reads that a crossing write-back overtakes
  assign match_s1 = write_back_grant_s0 && (access_s1_q.kind == KIND_SCRUB)
      && (access_s1_q.addr == queue_addr_q[queue_head_q]);
  assign match_s2 = write_back_grant_s0 && (read_s2_q.kind == KIND_SCRUB)
      && (read_s2_q.addr == queue_addr_q[queue_head_q]);
  assign match_s3 = write_back_grant_s0 && (read_s3_q.kind == KIND_SCRUB)
      && (read_s3_q.addr == queue_addr_q[queue_head_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_s1_q <= '0;
      read_s2_q   <= '0;
      read_s3_q   <= '0;
    end else begin
      access_s1_q <= access_s0;
      read_s2_q <= access_s1_q;
      read_s2_q.valid <= access_s1_q.valid && (access_s1_q.kind != KIND_WRITE);
      read_s2_q.cancel <= match_s1;
      read_s2_q.word_valid <= !(access_s1_q.kind inside {KIND_READ, KIND_CROSS})
          || word_valid_q[access_s1_q.addr];
      read_s3_q <= read_s2_q;
      read_s3_q.cancel <= read_s2_q.cancel || match_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_grant_s0 && (access_s0.kind == KIND_WRITE)) begin
      access_data_s1_q <= write_data_s0;
    end
    if (cross_any_s0) begin
      defects_s1_q <= dec_store_xor_i[cross_select_s0].defects;
    end
    if (access_s1_q.valid) begin
      defects_s2_q <= defects_s1_q;
    end
    if (read_s2_q.valid) begin
      defects_s3_q <= defects_s2_q;
    end
  end

  // Encode the write data in the RAM cycle, behind the access register
  psc_secded_enc u_encoder (
      .data_i(access_data_s1_q),
      .code_o(access_code_s1)
  );

  // Take a whole 2,048-word macro: the platform has no 256 x 39 shape, and 256 words of
  // flops are past the synthesis limit for one array. The upper 1,792 words stay unused.
  psc_ram_sp #(
      .DEPTH(BANK_WORDS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (access_s1_q.valid),
      .we_i   (access_s1_q.kind == KIND_WRITE),
      .addr_i ({{(BANK_ADDR_W - SEAM_STORE_ADDR_W) {1'b0}}, access_s1_q.addr}),
      .wdata_i(access_code_s1),
      .rdata_o(ram_rdata_s2)
  );

  // Register the code word before correction, for the macro's output delay
  always_ff @(posedge clk_i) begin
    if (read_s2_q.valid) begin
      code_s3_q <= ram_rdata_s2;
    end
  end

  psc_secded_dec u_decoder (
      .code_i         (code_s3_q),
      .data_o         (decoded_data_s3),
      .corrected_o    (decoded_corrected_s3),
      .uncorrectable_o(decoded_uncorrectable_s3)
  );

  // Ignore the stored bits of a word that no crossing of its merge has written yet
  assign checked_s3 = read_s3_q.valid && read_s3_q.word_valid;
  assign cross_data_s3 = read_s3_q.word_valid ? decoded_data_s3
      ^ WORD_W'(defects_s3_q) : WORD_W'(defects_s3_q);

  // Register responses and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_s4_q <= '0;
      ecc_corrected_s4_q <= 1'b0;
      ecc_uncorrectable_s4_q <= 1'b0;
    end else begin
      for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
        rsp_valid_s4_q[e] <= read_s3_q.valid && (read_s3_q.kind == KIND_READ)
            && (read_s3_q.engine == 1'(e));
      end
      ecc_corrected_s4_q <= checked_s3 && decoded_corrected_s3 && !decoded_uncorrectable_s3;
      ecc_uncorrectable_s4_q <= checked_s3 && decoded_uncorrectable_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_s3_q.valid && (read_s3_q.kind == KIND_READ)) begin
      rsp_s4_q <= '{
          uncorrectable: read_s3_q.word_valid && decoded_uncorrectable_s3,
          data: read_s3_q.word_valid ? decoded_data_s3 : '0
      };
    end
  end

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_rsp
    assign store_seam_rsp_valid_o[e] = rsp_valid_s4_q[e];
    assign store_seam_rsp_o[e] = rsp_s4_q;
  end

  assign store_unit_ecc_corrected_o = ecc_corrected_s4_q;
  assign store_unit_ecc_uncorrectable_o = ecc_uncorrectable_s4_q;

  //------------------------------------------------------------------------------------------
  // Write-backs
  //------------------------------------------------------------------------------------------

  // Queue each crossing's new word; an uncorrectable word stays as it is, so its readers fail
  assign queue_push = read_s3_q.valid && (read_s3_q.kind == KIND_CROSS)
      && !(read_s3_q.word_valid && decoded_uncorrectable_s3);
  assign queue_pop = write_back_grant_s0;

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

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_addr_q[queue_tail_q] <= read_s3_q.addr;
      queue_data_q[queue_tail_q] <= cross_data_s3;
    end
  end

  // Write a corrected scrub word back unless a crossing overtook its read
  assign scrub_push = read_s3_q.valid && (read_s3_q.kind == KIND_SCRUB) && decoded_corrected_s3
      && !decoded_uncorrectable_s3 && !read_s3_q.cancel && !match_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_write_valid_q <= 1'b0;
      scrub_write_addr_q  <= '0;
      scrub_write_data_q  <= '0;
    end else if (scrub_push) begin
      scrub_write_valid_q <= 1'b1;
      scrub_write_addr_q  <= read_s3_q.addr;
      scrub_write_data_q  <= decoded_data_s3;
    end else if (scrub_write_grant_s0 || (write_back_grant_s0
               && (queue_addr_q[queue_head_q] == scrub_write_addr_q))) begin
      scrub_write_valid_q <= 1'b0;
    end
  end

  // Make a scrub read due at each tick and walk the store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_due_q  <= 1'b0;
      scrub_addr_q <= '0;
    end else begin
      scrub_due_q <= init_done_i && scrub_en_i && ((scrub_due_q && !scrub_read_grant_s0)
                                                   || scrub_tick_i);
      if (scrub_read_grant_s0) begin
        scrub_addr_q <= scrub_addr_q + 1'b1;
      end
    end
  end

endmodule
