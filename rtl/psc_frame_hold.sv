// Frame unit hold queue

module psc_frame_hold
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    parameter  tile_t       TILE   = '0,
    localparam int unsigned CountW = $clog2(FRAME_HOLD_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue ports
    input  logic                     push_i,
    input  frame_held_t              data_i,
    input  logic                     pop_i,
    output frame_held_t              data_o,
    output round_t                   last_round_o,
    output round_t                   segment_round_o,
    output logic                     empty_o,
    output logic                     full_o,
    output logic        [CountW-1:0] count_o
);

  localparam int unsigned CarryW = FRAME_PARK_ROUND_W + 1;

  typedef logic [CarryW-1:0] round_carry_t;

  frame_hold_entry_t push_entry;
  frame_hold_entry_t head_entry;
  frame_hold_entry_t [FRAME_HOLD_DEPTH-1:0] entries;
  logic [FRAME_HOLD_DEPTH-1:0] held;

  // Add the last round and the merge start round in the low bits, with their carries
  park_round_t push_first;
  park_round_t push_before;
  round_carry_t push_last;
  round_carry_t push_segment;

  assign push_first = data_i.record.first_round[FRAME_PARK_ROUND_W-1:0];
  assign push_before = push_first - park_round_t'(1);
  assign push_last = round_carry_t'(push_before) + round_carry_t'(data_i.record.commit_layers);
  assign push_segment = round_carry_t'(push_first) + round_carry_t'(data_i.record.segment_layer);

  assign push_entry = '{
          untrusted: data_i.untrusted,
          first_round: push_first,
          last_round: push_last[FRAME_PARK_ROUND_W-1:0],
          last_carry: push_last[FRAME_PARK_ROUND_W],
          final_window: data_i.record.final_window,
          cut_parity: data_i.record.cut_parity,
          segment_valid: data_i.record.segment_valid,
          segment_round: push_segment[FRAME_PARK_ROUND_W-1:0],
          segment_carry: push_segment[FRAME_PARK_ROUND_W],
          cut_parity_late: data_i.record.cut_parity_late,
          facing_parity: data_i.record.facing_parity,
          offset_parity: data_i.record.offset_parity,
          cut_high: data_i.record.cut_high,
          cut_high_late: data_i.record.cut_high_late
      };

  // Take the empty and full flags from the held marks, so that the count's adder stays off the
  // intake's ready paths
  logic count_empty;

  assign empty_o = (held == '0);
  assign full_o  = (held == '1);

  psc_reg_fifo_core #(
      .DATA_W($bits(frame_hold_entry_t)),
      .DEPTH (FRAME_HOLD_DEPTH)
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
      .replace_i('0),
      .replace_data_i('0),
      .slots_o(entries),
      .held_o(held)
  );

  // Keep the high round bits of the newest pushed record, and the same less and plus one
  localparam int unsigned HighW = ROUND_W - FRAME_PARK_ROUND_W;

  typedef logic [HighW-1:0] round_high_t;

  round_high_t newest_high_q;
  round_high_t newest_high_less_q;
  round_high_t newest_high_more_q;
  park_round_t newest_low_q;
  round_high_t push_high;

  assign push_high = data_i.record.first_round[ROUND_W-1:FRAME_PARK_ROUND_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_high_q <= '0;
      newest_high_less_q <= '0;
      newest_high_more_q <= '0;
      newest_low_q <= '0;
    end else if (push_i) begin
      newest_high_q <= push_high;
      newest_high_less_q <= push_high - round_high_t'(1);
      newest_high_more_q <= push_high + round_high_t'(1);
      newest_low_q <= push_first;
    end
  end

  // Extend the head's rounds against the newest one; low bits above the newest's belong to the
  // range of high bits before. The round before the head borrows also from a low part of zero
  logic head_wrapped;
  logic before_wrapped;
  round_high_t first_high;
  round_high_t last_high;
  round_high_t segment_high;

  assign head_wrapped = (head_entry.first_round > newest_low_q);
  assign before_wrapped = head_wrapped || (head_entry.first_round == '0);
  assign first_high = head_wrapped ? newest_high_less_q : newest_high_q;

  assign last_high = before_wrapped ?
      (head_entry.last_carry ? newest_high_q : newest_high_less_q) :
      (head_entry.last_carry ? newest_high_more_q : newest_high_q);
  assign segment_high = head_wrapped ?
      (head_entry.segment_carry ? newest_high_q : newest_high_less_q) :
      (head_entry.segment_carry ? newest_high_more_q : newest_high_q);

  assign last_round_o = {last_high, head_entry.last_round};
  assign segment_round_o = {segment_high, head_entry.segment_round};

  // Give back the layer counts from the rounds; only the checkers read them
  logic [LAYER_COUNT_W-1:0] head_layers;
  logic [LAYER_W-1:0] head_segment_layer;

  assign head_layers = LAYER_COUNT_W'(head_entry.last_round - head_entry.first_round +
      park_round_t'(1));
  assign head_segment_layer = LAYER_W'(head_entry.segment_round - head_entry.first_round);

  assign data_o = '{
          untrusted: head_entry.untrusted,
          record: '{
              tile: TILE,
              first_round: {first_high, head_entry.first_round},
              commit_layers: head_layers,
              final_window: head_entry.final_window,
              cut_parity: head_entry.cut_parity,
              segment_valid: head_entry.segment_valid,
              segment_layer: head_segment_layer,
              cut_parity_late: head_entry.cut_parity_late,
              facing_parity: head_entry.facing_parity,
              offset_parity: head_entry.offset_parity,
              cut_high: head_entry.cut_high,
              cut_high_late: head_entry.cut_high_late
          }
      };

  // Every record is the tile's own, and the held marks stand for the empty flag of the queue
  logic unused_inputs;

  assign unused_inputs = ^{data_i.record.tile, count_empty, entries};

endmodule
