// Node table fault tap

// Bound into every RAM wrapper; only RAMs of the node table shape whose path holds the
// testbench's table pattern take part. It reaches the wrapper's storage by an upward name.
module psc_tb_table_tap
  import psc_pkg::*;
#(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 39,
    localparam int unsigned AddrW = $clog2(DEPTH),
    localparam int unsigned BitW = $clog2(WIDTH)
) (
    input logic             clk_i,
    input logic             req_i,
    input logic             we_i,
    input logic [AddrW-1:0] addr_i
);

  if (DEPTH == NODE_COUNT && WIDTH == CODE_W) begin : g_table
    logic [CODE_W-1:0] stored;
    logic [CODE_W-1:0] scanned;
    node_word_t stored_node;
    logic [psc_secded_pkg::HAMMING_W-1:0][WORD_W-1:0] masks;
    int unsigned scan_seen;
    bit selected;
    bit registered;

    initial begin
      selected = 1'b0;
      registered = 1'b0;
      for (int unsigned k = 0; k < psc_secded_pkg::HAMMING_W; k++) begin
        masks[k] = psc_secded_pkg::check_mask(k);
      end
      scan_seen = 0;
    end

    function automatic bit clean_code(input logic [CODE_W-1:0] code);
      logic [psc_secded_pkg::HAMMING_W-1:0] hamming;
      if ($isunknown(code)) begin
        return 1'b0;
      end
      for (int unsigned k = 0; k < psc_secded_pkg::HAMMING_W; k++) begin
        hamming[k] = ^(code[WORD_W-1:0] & masks[k]);
      end
      return code[CODE_W-2:WORD_W] == hamming && code[CODE_W-1] == ^code[CODE_W-2:0];
    endfunction

    // Join the node tables once the testbench has set its pattern
    always @(negedge clk_i) begin
      if (!registered && psc_tb_decode_pkg::table_match.len() > 0) begin
        registered = 1'b1;
        selected = psc_tb_decode_pkg::is_table_path($sformatf("%m"));
        if (selected) begin
          psc_tb_decode_pkg::tap_count++;
          psc_tb_decode_pkg::tap_paths.push_back($sformatf("%m"));
        end
      end
    end

    // Count the words that hold no clean code word or differ from word 0
    always @(negedge clk_i) begin
      if (selected && psc_tb_decode_pkg::scan_id != scan_seen) begin
        scan_seen = psc_tb_decode_pkg::scan_id;
        for (int unsigned a = 0; a < DEPTH; a++) begin
          scanned = g_model.peek(AddrW'(a));
          if (!clean_code(scanned)) begin
            psc_tb_decode_pkg::scan_bad++;
          end
          if (scanned !== g_model.peek('0)) begin
            psc_tb_decode_pkg::scan_mixed++;
          end
        end
        psc_tb_decode_pkg::scan_words += DEPTH;
      end
    end

    // Flip two bits of the armed word once it holds a defect
    always @(negedge clk_i) begin
      if (selected && psc_tb_decode_pkg::inject_armed) begin
        stored = g_model.peek(psc_tb_decode_pkg::inject_address);
        stored_node = node_word_t'(stored[WORD_W-1:0]);

        // Skip a cycle that writes the word, so the write cannot undo the flip
        if (stored_node.defect === 1'b1 &&
            !(req_i && we_i && addr_i == AddrW'(psc_tb_decode_pkg::inject_address))) begin
          g_model.flip_bit(psc_tb_decode_pkg::inject_address,
                           BitW'(psc_tb_decode_pkg::inject_first_bit));
          g_model.flip_bit(psc_tb_decode_pkg::inject_address,
                           BitW'(psc_tb_decode_pkg::inject_second_bit));
          psc_tb_decode_pkg::inject_armed = 1'b0;
          psc_tb_decode_pkg::inject_done = 1'b1;
          psc_tb_decode_pkg::inject_path = $sformatf("%m");
          psc_tb_decode_pkg::inject_word = stored;
        end
      end
    end
  end

endmodule

bind psc_ram_sp psc_tb_table_tap #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_table_tap (
    .clk_i (clk_i),
    .req_i (req_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);
