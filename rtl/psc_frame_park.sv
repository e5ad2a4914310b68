// Frame unit park queue

module psc_frame_park
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    localparam int unsigned CountW = $clog2(FRAME_PARK_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue ports
    input  logic                     push_i,
    input  frame_park_t              data_i,
    input  logic                     pop_i,
    output frame_park_t              data_o,
    output round_t                   round_before_o,
    output logic                     empty_o,
    output logic        [CountW-1:0] count_o,

    // Repeated event of the tile
    input  logic        replace_valid_i,
    input  frame_park_t replace_i,
    output logic        replace_hit_o
);

  frame_park_entry_t push_entry;
  frame_park_entry_t head_entry;
  frame_park_entry_t [FRAME_PARK_DEPTH-1:0] entries;
  logic [FRAME_PARK_DEPTH-1:0] held;
  logic [FRAME_PARK_DEPTH-1:0] replace_match;
  frame_park_entry_t [FRAME_PARK_DEPTH-1:0] replace_entry;

  assign push_entry = '{
          alloc: data_i.alloc,
          round: data_i.round[FRAME_PARK_ROUND_W-1:0],
          basis: data_i.basis,
          erased: data_i.erased,
          parity: data_i.parity
      };

  // Find the held event of the same kind and round. Every parked round lies within 64 of the
  // newest, so the low bits tell them apart
  for (genvar s = 0; s < FRAME_PARK_DEPTH; s++) begin : g_match
    assign replace_match[s] = replace_valid_i && held[s] &&
        (entries[s].alloc == replace_i.alloc) &&
        (entries[s].round == replace_i.round[FRAME_PARK_ROUND_W-1:0]);

    // Keep the erased flag of an erased event, because a rebuild only erases rounds
    always_comb begin
      replace_entry[s] = entries[s];
      replace_entry[s].erased = entries[s].erased || replace_i.erased;
      replace_entry[s].parity = replace_i.parity;
    end
  end

  assign replace_hit_o = (replace_match != '0);

  // Take the empty flag from the held marks. The count then only serves the checker, so its
  // adder stays off the late push and pop of the intake
  logic count_empty;

  assign empty_o = (held == '0);

  psc_reg_fifo_core #(
      .DATA_W($bits(frame_park_entry_t)),
      .DEPTH (FRAME_PARK_DEPTH)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .push_i(push_i),
      .data_i(push_entry),
      .pop_i(pop_i),
      .data_o(head_entry),
      .empty_o(count_empty),
      .count_o(count_o),
      .replace_i(replace_match),
      .replace_data_i(replace_entry),
      .slots_o(entries),
      .held_o(held)
  );

  // Keep the high round bits of the newest pushed event, and the same less one
  localparam int unsigned HighW = ROUND_W - FRAME_PARK_ROUND_W;

  typedef logic [HighW-1:0] round_high_t;

  round_high_t newest_high_q;
  round_high_t newest_high_less_q;
  park_round_t newest_low_q;
  round_high_t push_high;

  assign push_high = data_i.round[ROUND_W-1:FRAME_PARK_ROUND_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_high_q <= '0;
      newest_high_less_q <= '0;
      newest_low_q <= '0;
    end else if (push_i) begin
      newest_high_q <= push_high;
      newest_high_less_q <= push_high - round_high_t'(1);
      newest_low_q <= data_i.round[FRAME_PARK_ROUND_W-1:0];
    end
  end

  // Extend the head's round against the newest one; low bits above the newest's belong to the
  // range of high bits before. The round before the head borrows also from a low part of zero
  park_round_t head_low;
  logic head_wrapped;
  logic before_wrapped;

  assign head_low = head_entry.round;
  assign head_wrapped = (head_low > newest_low_q);
  assign before_wrapped = head_wrapped || (head_low == '0);

  assign data_o = '{
          alloc: head_entry.alloc,
          round: {head_wrapped ? newest_high_less_q : newest_high_q, head_low},
          basis: head_entry.basis,
          erased: head_entry.erased,
          parity: head_entry.parity
      };

  assign round_before_o = {
    before_wrapped ? newest_high_less_q : newest_high_q, head_low - park_round_t'(1)
  };

  // The repeated event carries the basis of the earlier one, and the held marks stand for the
  // empty flag of the queue
  logic unused_inputs;

  assign unused_inputs = ^{
    replace_i.basis, replace_i.round[ROUND_W-1:FRAME_PARK_ROUND_W], count_empty
  };

endmodule
