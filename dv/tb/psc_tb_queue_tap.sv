// Peeling queue fault tap

// Bound into each peeling queue. Once armed, it counts the appends of both queues and flips one or
// two bits of the chosen append's stored word as soon as the write has landed. It reaches the
// RAM's storage by an upward name and counts the queue's ECC events.
module psc_tb_queue_tap
  import psc_peel_pkg::*;
(
    input logic                    clk_i,
    input logic                    req_i,
    input logic                    we_i,
    input logic [QUEUE_ADDR_W-1:0] addr_i,
    input logic                    ecc_corrected_i,
    input logic                    ecc_uncorrectable_i
);

  localparam int unsigned BitW = $clog2(psc_secded_pkg::CODE_W);

  bit pending;
  logic [QUEUE_ADDR_W-1:0] pending_address;

  initial begin
    pending = 1'b0;
  end

  always @(negedge clk_i) begin
    // Flip the word once its write has landed, unless it is written again in this cycle
    if (pending && !(req_i && we_i && (addr_i == pending_address))) begin
      psc_tb_decode_pkg::queue_word = u_queue_ram.g_model.peek(pending_address);
      u_queue_ram.g_model.flip_bit(pending_address, BitW'(psc_tb_decode_pkg::queue_first_bit));
      if (psc_tb_decode_pkg::queue_double) begin
        u_queue_ram.g_model.flip_bit(pending_address, BitW'(psc_tb_decode_pkg::queue_second_bit));
      end
      pending = 1'b0;
      psc_tb_decode_pkg::queue_done = 1'b1;
      psc_tb_decode_pkg::queue_address = pending_address;
      psc_tb_decode_pkg::queue_path = $sformatf("%m");
    end

    // Count the appends of the armed attempt
    if (psc_tb_decode_pkg::queue_armed && req_i && we_i) begin
      if (psc_tb_decode_pkg::queue_countdown <= 1) begin
        pending = 1'b1;
        pending_address = addr_i;
        psc_tb_decode_pkg::queue_armed = 1'b0;
      end else begin
        psc_tb_decode_pkg::queue_countdown--;
      end
    end
  end

  // Count the ECC events at the peeling unit's outputs
  always @(posedge clk_i) begin
    if (ecc_corrected_i === 1'b1) begin
      psc_tb_decode_pkg::queue_corrected++;
      psc_tb_decode_pkg::queue_corrected_total++;
    end
    if (ecc_uncorrectable_i === 1'b1) begin
      psc_tb_decode_pkg::queue_uncorrectable++;
      psc_tb_decode_pkg::queue_uncorrectable_total++;
    end
  end

endmodule

bind psc_peel_queue psc_tb_queue_tap u_tb_queue_tap (
    .clk_i              (clk_i),
    .req_i              (queue_req),
    .we_i               (queue_we),
    .addr_i             (queue_addr),
    .ecc_corrected_i    (queue_ecc_corrected_o),
    .ecc_uncorrectable_i(queue_ecc_uncorrectable_o)
);
