// Packet buffers and raw log writers

module psc_link_buffer
  import psc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned EntryW  = $clog2(ENTRIES),
    localparam int unsigned BeatW   = $clog2(PKT_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Buffer taken by the first beat of a packet
    input  logic              rx_buffer_alloc_i,
    output logic [EntryW-1:0] buffer_rx_alloc_entry_o,
    output logic [  EntryW:0] buffer_rx_free_count_o,

    // Beat of a packet into its buffer
    input logic                  rx_buffer_fill_i,
    input logic [    EntryW-1:0] rx_buffer_fill_entry_i,
    input logic [     BeatW-1:0] rx_buffer_fill_beat_i,
    input logic [SYN_DATA_W-1:0] rx_buffer_fill_data_i,

    // Verdict: keep a good packet for its writer, or free the buffer
    input logic               rx_buffer_verdict_i,
    input logic               rx_buffer_keep_i,
    input logic  [EntryW-1:0] rx_buffer_entry_i,
    input tile_t              rx_buffer_tile_i,
    input logic  [SLOT_W-1:0] rx_buffer_slot_i,

    // Raw log writes, one port per tile bank
    output logic [NUM_TILES-1:0]                  link_store_write_valid_o,
    input  logic [NUM_TILES-1:0]                  store_link_write_ready_i,
    output logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] link_store_write_addr_o,
    output logic [NUM_TILES-1:0][     WORD_W-1:0] link_store_write_data_o,

    // Last word of a packet written
    output logic [NUM_TILES-1:0]             buffer_replay_written_o,
    output logic [NUM_TILES-1:0][SLOT_W-1:0] buffer_replay_written_slot_o
);

  localparam int unsigned WordCountW = $clog2(RAW_PAYLOAD_WORDS);

  // Beat words: header beat, two middle beats, CRC beat
  localparam int unsigned HeadWords = (SYN_DATA_W - PKT_HEADER_W) / WORD_W;
  localparam int unsigned BeatWords = SYN_DATA_W / WORD_W;

  typedef logic [RAW_PAYLOAD_WORDS-1:0][WORD_W-1:0] payload_t;

  // Buffers
  logic [ENTRIES-1:0] pool_busy_q;
  logic [ENTRIES-1:0] pool_good_q;
  logic [ENTRIES-1:0] pool_claimed_q;
  tile_t [ENTRIES-1:0] pool_tile_q;
  logic [ENTRIES-1:0][SLOT_W-1:0] pool_slot_q;
  payload_t [ENTRIES-1:0] pool_words_q;
  logic [ENTRIES-1:0] pool_shift;
  logic [ENTRIES-1:0] pool_free;
  logic [EntryW-1:0] alloc_entry;
  logic [EntryW:0] free_count;

  // Writers
  logic [NUM_TILES-1:0] writer_busy_q;
  logic [NUM_TILES-1:0][EntryW-1:0] writer_entry_q;
  logic [NUM_TILES-1:0][WordCountW-1:0] writer_count_q;
  logic [NUM_TILES-1:0] writer_claim;
  logic [NUM_TILES-1:0][EntryW-1:0] writer_claim_entry;
  logic [NUM_TILES-1:0] writer_step;
  logic [NUM_TILES-1:0] writer_done;
  logic [NUM_TILES-1:0][SLOT_W-1:0] writer_slot;

  assign pool_free = ~pool_busy_q;

  always_comb begin
    alloc_entry = '0;
    free_count  = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (pool_free[e]) begin
        alloc_entry = EntryW'(e);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      free_count = free_count + (EntryW + 1)'(pool_free[e]);
    end
  end

  // Allocate at the first beat, release after the verdict or the last write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_busy_q <= '0;
      pool_good_q <= '0;
      pool_claimed_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic released_entry;
        released_entry = (rx_buffer_verdict_i && !rx_buffer_keep_i && (rx_buffer_entry_i == EntryW'(e)));
        for (int t = 0; t < NUM_TILES; t++) begin
          if (writer_done[t] && (writer_entry_q[t] == EntryW'(e))) begin
            released_entry = 1'b1;
          end
        end
        if (rx_buffer_alloc_i && (alloc_entry == EntryW'(e))) begin
          pool_busy_q[e] <= 1'b1;
        end else if (released_entry) begin
          pool_busy_q[e] <= 1'b0;
        end
        if (rx_buffer_verdict_i && rx_buffer_keep_i && (rx_buffer_entry_i == EntryW'(e))) begin
          pool_good_q[e] <= 1'b1;
        end else if (released_entry) begin
          pool_good_q[e] <= 1'b0;
        end
        for (int t = 0; t < NUM_TILES; t++) begin
          if (writer_claim[t] && (writer_claim_entry[t] == EntryW'(e))) begin
            pool_claimed_q[e] <= 1'b1;
          end
        end
        if (released_entry) begin
          pool_claimed_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_buffer_verdict_i && rx_buffer_keep_i) begin
      pool_tile_q[rx_buffer_entry_i] <= rx_buffer_tile_i;
      pool_slot_q[rx_buffer_entry_i] <= rx_buffer_slot_i;
    end
  end

  // Fill the payload words from the beats, drain them one word at a time
  for (genvar e = 0; e < ENTRIES; e++) begin : g_pool
    logic fill;
    assign fill = rx_buffer_fill_i && (rx_buffer_fill_entry_i == EntryW'(e));

    always_ff @(posedge clk_i) begin
      if (fill) begin
        case (rx_buffer_fill_beat_i)
          2'd0: begin
            for (int w = 0; w < HeadWords; w++) begin
              pool_words_q[e][w] <= rx_buffer_fill_data_i[PKT_HEADER_W+WORD_W*w+:WORD_W];
            end
          end
          2'd1: begin
            for (int w = 0; w < BeatWords; w++) begin
              pool_words_q[e][HeadWords+w] <= rx_buffer_fill_data_i[WORD_W*w+:WORD_W];
            end
          end
          2'd2: begin
            for (int w = 0; w < BeatWords; w++) begin
              pool_words_q[e][HeadWords+BeatWords+w] <= rx_buffer_fill_data_i[WORD_W*w+:WORD_W];
            end
          end
          default: begin
            for (int w = 0; w < HeadWords; w++) begin
              pool_words_q[e][HeadWords+2*BeatWords+w] <= rx_buffer_fill_data_i[WORD_W*w+:WORD_W];
            end
          end
        endcase
      end else if (pool_shift[e]) begin
        pool_words_q[e] <= {{WORD_W{1'b0}}, pool_words_q[e][RAW_PAYLOAD_WORDS-1:1]};
      end
    end
  end

  assign buffer_rx_alloc_entry_o = alloc_entry;
  assign buffer_rx_free_count_o  = free_count;

  // Claim the lowest good buffer of the tile, one writer per tile
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      writer_claim[t] = 1'b0;
      writer_claim_entry[t] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (pool_good_q[e] && !pool_claimed_q[e] && (pool_tile_q[e] == tile_t'(t))) begin
          writer_claim[t] = !writer_busy_q[t];
          writer_claim_entry[t] = EntryW'(e);
        end
      end
    end
  end

  always_comb begin
    pool_shift = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      writer_step[t] = writer_busy_q[t] && store_link_write_ready_i[t];
      writer_done[t] = writer_step[t] && (writer_count_q[t] == WordCountW'(RAW_PAYLOAD_WORDS - 1));
      writer_slot[t] = pool_slot_q[writer_entry_q[t]];
      if (writer_step[t]) begin
        pool_shift[writer_entry_q[t]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_busy_q  <= '0;
      writer_entry_q <= '0;
      writer_count_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (writer_claim[t]) begin
          writer_busy_q[t]  <= 1'b1;
          writer_entry_q[t] <= writer_claim_entry[t];
          writer_count_q[t] <= '0;
        end else if (writer_done[t]) begin
          writer_busy_q[t] <= 1'b0;
        end else if (writer_step[t]) begin
          writer_count_q[t] <= writer_count_q[t] + WordCountW'(1);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      link_store_write_valid_o[t] = writer_busy_q[t];
      link_store_write_addr_o[t] = bank_addr(RING_RAW, writer_slot[t],
                                             ROW_WORD_W'(ROW_WORD_RAW_PAYLOAD) + writer_count_q[t]);
      link_store_write_data_o[t] = pool_words_q[writer_entry_q[t]][0];
    end
  end

  assign buffer_replay_written_o = writer_done;
  assign buffer_replay_written_slot_o = writer_slot;

endmodule
