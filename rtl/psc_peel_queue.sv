// Peeling queue

module psc_peel_queue
  import psc_pkg::*;
  import psc_peel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Append of a discovered node
    input logic                    search_queue_append_i,
    input logic [QUEUE_ADDR_W-1:0] search_queue_append_index_i,
    input peel_entry_t             search_queue_append_entry_i,

    // Pop of the search
    input logic                    search_queue_pop_i,
    input logic [QUEUE_ADDR_W-1:0] search_queue_pop_index_i,

    // Reverse walk and the toggle of a parent entry
    input logic                    walk_queue_read_i,
    input logic [QUEUE_ADDR_W-1:0] walk_queue_read_index_i,
    input logic                    walk_queue_toggle_read_i,
    input logic                    walk_queue_toggle_write_i,
    input logic [QUEUE_ADDR_W-1:0] walk_queue_toggle_index_i,

    // Root fields that the root entry does not store
    input logic [EDGE_IDX_W-1:0] search_queue_root_edge_i,

    // An append holds the port
    output logic queue_search_busy_o,

    // Entry read in the cycle before, corrected
    output peel_entry_t queue_entry_o,
    output logic        queue_uncorrectable_o,

    // ECC events, one pulse per word read
    output logic queue_ecc_corrected_o,
    output logic queue_ecc_uncorrectable_o
);

  // Code word of an entry
  function automatic logic [psc_secded_pkg::CODE_W-1:0] code_of(
      input logic [psc_secded_pkg::DATA_W-1:0] data);
    logic [psc_secded_pkg::HAMMING_W-1:0] hamming;
    for (int unsigned k = 0; k < psc_secded_pkg::HAMMING_W; k++) begin
      hamming[k] = ^(data & psc_secded_pkg::check_mask(k));
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  // The code is linear, so a toggle of the parity bit flips a fixed set of code bits
  localparam int unsigned ParityBit = $bits(queue_entry_t) - 1;
  localparam logic [psc_secded_pkg::DATA_W-1:0] ParityData = 1 << ParityBit;
  localparam logic [psc_secded_pkg::CODE_W-1:0] ParityFlip = code_of(ParityData);

  logic append_valid_q;
  logic [QUEUE_ADDR_W-1:0] append_index_q;
  queue_entry_t append_data_q;
  logic [psc_secded_pkg::CODE_W-1:0] append_code;
  logic queue_req;
  logic queue_we;
  logic [QUEUE_ADDR_W-1:0] queue_addr;
  logic [psc_secded_pkg::CODE_W-1:0] queue_wcode;
  logic [psc_secded_pkg::CODE_W-1:0] queue_rcode;
  queue_entry_t queue_rdata;
  logic queue_corrected;
  logic queue_uncorrectable;
  logic read_q;
  logic read_root_q;
  logic [NODE_EDGES-1:0] root_full_q;
  peel_entry_t read_entry;

  if ($bits(queue_entry_t) != psc_secded_pkg::DATA_W) begin : g_width_check
    $error("peeling queue entry of %0d bits does not fill the %0d data bits of the code",
           $bits(queue_entry_t), psc_secded_pkg::DATA_W);
  end

  // Pack an appended entry into a register, so that its encoding starts at a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid_q <= 1'b0;
    end else begin
      append_valid_q <= search_queue_append_i && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_queue_append_i) begin
      append_index_q <= search_queue_append_index_i;
      append_data_q  <= pack_entry(search_queue_append_entry_i);
    end
  end

  psc_secded_enc u_encoder (
      .data_i(append_data_q),
      .code_o(append_code)
  );

  assign queue_search_busy_o = append_valid_q;

  // Appends first, then the toggle of a parent entry, then reads. A toggle writes back the word
  // it read with the parity bit flipped, leaving any corrected error in place.
  always_comb begin
    queue_req = 1'b0;
    queue_we = 1'b0;
    queue_addr = search_queue_pop_index_i;
    queue_wcode = append_code;
    if (append_valid_q) begin
      queue_req  = 1'b1;
      queue_we   = 1'b1;
      queue_addr = append_index_q;
    end else if (walk_queue_toggle_read_i) begin
      queue_req  = 1'b1;
      queue_addr = walk_queue_toggle_index_i;
    end else if (walk_queue_toggle_write_i) begin
      queue_req = 1'b1;
      queue_we = 1'b1;
      queue_addr = walk_queue_toggle_index_i;
      queue_wcode = queue_rcode ^ ParityFlip;
    end else if (search_queue_pop_i) begin
      queue_req = 1'b1;
    end else if (walk_queue_read_i) begin
      queue_req  = 1'b1;
      queue_addr = walk_queue_read_index_i;
    end
  end

  psc_ram_sp #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(psc_secded_pkg::CODE_W)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .req_i  (queue_req),
      .we_i   (queue_we),
      .addr_i (queue_addr),
      .wdata_i(queue_wcode),
      .rdata_o(queue_rcode)
  );

  psc_secded_dec u_decoder (
      .code_i         (queue_rcode),
      .data_o         (queue_rdata),
      .corrected_o    (queue_corrected),
      .uncorrectable_o(queue_uncorrectable)
  );

  // Keep the root's growth bits, which the entry has no room for
  always_ff @(posedge clk_i) begin
    if (search_queue_append_i && (search_queue_append_index_i == '0)) begin
      root_full_q <= search_queue_append_entry_i.full;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_root_q <= 1'b0;
      queue_ecc_corrected_o <= 1'b0;
      queue_ecc_uncorrectable_o <= 1'b0;
    end else begin
      read_q <= queue_req && !queue_we && !abort_i;
      if (queue_req && !queue_we) begin
        read_root_q <= (queue_addr == '0);
      end
      queue_ecc_corrected_o <= read_q && queue_corrected && !queue_uncorrectable;
      queue_ecc_uncorrectable_o <= read_q && queue_uncorrectable;
    end
  end

  // Unpack the read entry; the root's parent edge and growth come from registers
  always_comb begin
    read_entry = unpack_entry(queue_rdata);
    if (read_root_q) begin
      read_entry.parent_edge = search_queue_root_edge_i;
      read_entry.full = root_full_q;
    end
  end

  assign queue_entry_o = read_entry;
  assign queue_uncorrectable_o = queue_uncorrectable;

endmodule
