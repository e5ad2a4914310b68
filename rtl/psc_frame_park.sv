// Frame unit park queue

module psc_frame_park
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    localparam int unsigned PtrW   = $clog2(FRAME_PARK_DEPTH),
    localparam int unsigned CountW = $clog2(FRAME_PARK_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue ports
    input  logic                     push_i,
    input  frame_park_t              data_i,
    input  logic                     pop_i,
    output frame_park_t              data_o,
    output logic                     empty_o,
    output logic        [CountW-1:0] count_o,

    // Repeated event of the tile
    input  logic        replace_valid_i,
    input  frame_park_t replace_i,
    output logic        replace_hit_o
);

  frame_park_t [FRAME_PARK_DEPTH-1:0] slots_q;
  logic [FRAME_PARK_DEPTH-1:0] full_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == PtrW'(FRAME_PARK_DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == PtrW'(FRAME_PARK_DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // Mark the held slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else begin
      for (int s = 0; s < FRAME_PARK_DEPTH; s++) begin
        if (push_i && (write_ptr_q == PtrW'(s))) begin
          full_q[s] <= 1'b1;
        end else if (pop_i && (read_ptr_q == PtrW'(s))) begin
          full_q[s] <= 1'b0;
        end
      end
    end
  end

  // Find the held event of the same kind and round
  logic [FRAME_PARK_DEPTH-1:0] replace_match;

  for (genvar s = 0; s < FRAME_PARK_DEPTH; s++) begin : g_match
    assign replace_match[s] = replace_valid_i && full_q[s] &&
        (slots_q[s].alloc == replace_i.alloc) && (slots_q[s].round == replace_i.round);
  end

  assign replace_hit_o = (replace_match != '0);

  // Store a pushed word, or the new values of a repeated one. An erased event stays erased,
  // because a rebuild only erases rounds
  for (genvar s = 0; s < FRAME_PARK_DEPTH; s++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (push_i && (write_ptr_q == PtrW'(s))) begin
        slots_q[s] <= data_i;
      end else if (replace_match[s]) begin
        slots_q[s].erased <= slots_q[s].erased || replace_i.erased;
        slots_q[s].parity <= replace_i.parity;
      end
    end
  end

  assign data_o  = slots_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // The repeated event carries the basis of the earlier one
  logic unused_basis;

  assign unused_basis = ^replace_i.basis;

endmodule
