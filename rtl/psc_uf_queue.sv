// Work queue of list nodes

module psc_uf_queue
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Push side, one entry a cycle, no backpressure
    input  logic                             push_valid_i,
    input  queue_entry_t                     push_entry_i,
    output logic         [QUEUE_SPACE_W-1:0] push_space_o,
    input  logic                             flush_i,
    output logic                             settled_o,

    // Pop side
    output logic         pop_valid_o,
    input  logic         pop_ready_i,
    output queue_entry_t pop_entry_o,

    output logic uncorrectable_o,
    output logic corrected_o
);

  localparam int unsigned EntryW = $bits(queue_entry_t);
  localparam int unsigned PushCountW = $clog2(QUEUE_PUSH_DEPTH + 1);
  localparam int unsigned PopCountW = $clog2(QUEUE_POP_DEPTH + 1);

  // Two entries and their valid flags in the low bits of a 32-bit word
  typedef struct packed {
    logic [WORD_W-2*(EntryW+1)-1:0] reserved;
    logic valid_high;
    queue_entry_t entry_high;
    logic valid_low;
    queue_entry_t entry_low;
  } queue_word_t;

  queue_entry_t [QUEUE_PUSH_DEPTH-1:0] push_buffer_q;
  logic [PushCountW-1:0] push_count_q;
  logic [PushCountW-1:0] push_count_d;
  logic flush_pending_q;

  queue_entry_t [QUEUE_POP_DEPTH-1:0] pop_buffer_q;
  logic [PopCountW-1:0] pop_count_q;
  logic [PopCountW-1:0] pop_count_d;

  logic [QUEUE_ADDR_W-1:0] write_ptr_q;
  logic [QUEUE_ADDR_W-1:0] read_ptr_q;
  logic [QUEUE_ADDR_W:0] words_q;
  logic [QUEUE_ADDR_W:0] words_up;
  logic [QUEUE_ADDR_W:0] words_down;
  logic read_pending_q;

  logic write_pair;
  logic write_single;
  logic write_word;
  logic read_word;
  logic [1:0] push_taken;
  queue_word_t write_data;
  code_word_t write_code;
  code_word_t read_code;
  queue_word_t read_data;
  logic [WORD_W-1:0] read_raw;
  logic read_corrected;
  logic read_uncorrectable;
  logic [1:0] read_entries;
  logic pop_take;

  // Write a full pair first, a single entry only when flushed
  assign write_pair   = (push_count_q >= PushCountW'(2));
  assign write_single = (push_count_q == PushCountW'(1)) && flush_pending_q;
  assign write_word   = !clear_i && (write_pair || write_single);
  assign push_taken   = write_pair ? 2'd2 : (write_single ? 2'd1 : 2'd0);

  always_comb begin
    write_data = '0;
    write_data.valid_low = 1'b1;
    write_data.entry_low = push_buffer_q[0];
    write_data.valid_high = write_pair;
    write_data.entry_high = write_pair ? push_buffer_q[1] : '0;
  end

  psc_secded_enc u_encode (
      .data_i(write_data),
      .code_o(write_code)
  );

  // Read when no write is due and the pop buffer has room for a whole word
  assign read_word = !clear_i && !write_word && (words_q != '0) && !read_pending_q
      && (pop_count_q <= PopCountW'(QUEUE_POP_DEPTH - 2));

  psc_ram_sp #(
      .DEPTH(QUEUE_WORDS),
      .WIDTH(CODE_W)
  ) u_list (
      .clk_i  (clk_i),
      .req_i  (write_word || read_word),
      .we_i   (write_word),
      .addr_i (write_word ? write_ptr_q : read_ptr_q),
      .wdata_i(write_code),
      .rdata_o(read_code)
  );

  psc_secded_dec u_decode (
      .code_i(read_code),
      .data_o(read_raw),
      .corrected_o(read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  assign read_data = queue_word_t'(read_raw);
  assign read_entries = read_pending_q ? (2'(read_data.valid_low) + 2'(read_data.valid_high))
      : 2'd0;

  // Push buffer
  always_comb begin
    push_count_d = push_count_q - PushCountW'(push_taken) + PushCountW'(push_valid_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= '0;
      flush_pending_q <= 1'b0;
    end else if (clear_i) begin
      push_count_q <= '0;
      flush_pending_q <= 1'b0;
    end else begin
      push_count_q <= push_count_d;
      if (flush_i) begin
        flush_pending_q <= 1'b1;
      end else if (push_count_d == '0) begin
        flush_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < QUEUE_PUSH_DEPTH; i++) begin
      if ((PushCountW'(i) + PushCountW'(push_taken)) < push_count_q) begin
        push_buffer_q[i] <= push_buffer_q[(i+int'(push_taken))%QUEUE_PUSH_DEPTH];
      end
      if (push_valid_i && (PushCountW'(i) == push_count_q - PushCountW'(push_taken))) begin
        push_buffer_q[i] <= push_entry_i;
      end
    end
  end

  // Word pointers; a cycle writes or reads at most one word, so the count steps from sums of the
  // flops alone and the late write and read flags only select
  assign words_up   = words_q + (QUEUE_ADDR_W + 1)'(1);
  assign words_down = words_q - (QUEUE_ADDR_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      words_q <= '0;
      read_pending_q <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      words_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_word;
      if (write_word) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_word) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (write_word) begin
        words_q <= words_up;
      end else if (read_word) begin
        words_q <= words_down;
      end
    end
  end

  // Pop buffer takes up to two entries of a read word
  assign pop_take = pop_valid_o && pop_ready_i;

  always_comb begin
    pop_count_d = pop_count_q - PopCountW'(pop_take) + PopCountW'(read_entries);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_count_q <= '0;
    end else if (clear_i) begin
      pop_count_q <= '0;
    end else begin
      pop_count_q <= pop_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [PopCountW-1:0] base;
    base = pop_count_q - PopCountW'(pop_take);
    for (int i = 0; i < QUEUE_POP_DEPTH; i++) begin
      if (pop_take && (PopCountW'(i + 1) < pop_count_q)) begin
        pop_buffer_q[i] <= pop_buffer_q[(i+1)%QUEUE_POP_DEPTH];
      end
    end
    if (read_pending_q) begin
      if (read_data.valid_low) begin
        pop_buffer_q[base] <= read_data.entry_low;
        if (read_data.valid_high) begin
          pop_buffer_q[base+1'b1] <= read_data.entry_high;
        end
      end else if (read_data.valid_high) begin
        pop_buffer_q[base] <= read_data.entry_high;
      end
    end
  end

  assign pop_valid_o = (pop_count_q != '0);
  assign pop_entry_o = pop_buffer_q[0];

  assign push_space_o = QUEUE_SPACE_W'(QUEUE_PUSH_DEPTH) - push_count_q;
  assign settled_o = (push_count_q == '0);
  assign uncorrectable_o = read_pending_q && read_uncorrectable;

  // A queue word is read once, so a corrected word is reported but not written back
  assign corrected_o = read_pending_q && read_corrected;

  logic unused_read;
  assign unused_read = ^read_data.reserved;

endmodule
