// Register FIFO with in-place replace

module psc_reg_fifo_core #(
    parameter  int unsigned DATA_W = 8,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          push_i,
    input  logic [DATA_W-1:0]             data_i,
    input  logic                          pop_i,
    output logic [DATA_W-1:0]             data_o,
    output logic                          empty_o,
    output logic [CountW-1:0]             count_o,
    input  logic [ DEPTH-1:0]             replace_i,
    input  logic [ DEPTH-1:0][DATA_W-1:0] replace_data_i,
    output logic [ DEPTH-1:0][DATA_W-1:0] slots_o,
    output logic [ DEPTH-1:0]             held_o
);

  logic [DEPTH-1:0][DATA_W-1:0] slots_q;
  logic [DEPTH-1:0] held_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == PtrW'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == PtrW'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // Mark the held slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
    end else begin
      for (int s = 0; s < DEPTH; s++) begin
        if (push_i && (write_ptr_q == PtrW'(s))) begin
          held_q[s] <= 1'b1;
        end else if (pop_i && (read_ptr_q == PtrW'(s))) begin
          held_q[s] <= 1'b0;
        end
      end
    end
  end

  // Store a pushed word, or the new value of a replaced one
  for (genvar s = 0; s < DEPTH; s++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (push_i && (write_ptr_q == PtrW'(s))) begin
        slots_q[s] <= data_i;
      end else if (replace_i[s]) begin
        slots_q[s] <= replace_data_i[s];
      end
    end
  end

  assign data_o  = slots_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign slots_o = slots_q;
  assign held_o  = held_q;

endmodule
