// Register FIFO

module psc_reg_fifo #(
    parameter  int unsigned DATA_W = 8,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic              pop_i,
    output logic [DATA_W-1:0] data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  logic [DEPTH-1:0][DATA_W-1:0] slots;
  logic [DEPTH-1:0] held;

  psc_reg_fifo_core #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .push_i(push_i),
      .data_i(data_i),
      .pop_i(pop_i),
      .data_o(data_o),
      .empty_o(empty_o),
      .count_o(count_o),
      .replace_i('0),
      .replace_data_i('0),
      .slots_o(slots),
      .held_o(held)
  );

  // Only the head is read
  logic unused_slots;

  assign unused_slots = ^{slots, held};

endmodule
