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
    output logic                     empty_o,
    output logic                     full_o,
    output logic        [CountW-1:0] count_o
);

  frame_hold_entry_t push_entry;
  frame_hold_entry_t head_entry;
  frame_hold_entry_t [FRAME_HOLD_DEPTH-1:0] entries;
  logic [FRAME_HOLD_DEPTH-1:0] held;

  assign push_entry = '{
          untrusted: data_i.untrusted,
          first_round: data_i.record.first_round[FRAME_PARK_ROUND_W-1:0],
          commit_layers: data_i.record.commit_layers,
          final_window: data_i.record.final_window,
          cut_parity: data_i.record.cut_parity,
          segment_valid: data_i.record.segment_valid,
          segment_layer: data_i.record.segment_layer,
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

  // Keep the high round bits of the newest pushed record, and the same less one
  localparam int unsigned HighW = ROUND_W - FRAME_PARK_ROUND_W;

  typedef logic [HighW-1:0] round_high_t;

  round_high_t newest_high_q;
  round_high_t newest_high_less_q;
  park_round_t newest_low_q;
  round_high_t push_high;

  assign push_high = data_i.record.first_round[ROUND_W-1:FRAME_PARK_ROUND_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_high_q <= '0;
      newest_high_less_q <= '0;
      newest_low_q <= '0;
    end else if (push_i) begin
      newest_high_q <= push_high;
      newest_high_less_q <= push_high - round_high_t'(1);
      newest_low_q <= data_i.record.first_round[FRAME_PARK_ROUND_W-1:0];
    end
  end

  // Extend the head's round against the newest one; low bits above the newest's belong to the
  // range of high bits before
  logic head_wrapped;

  assign head_wrapped = (head_entry.first_round > newest_low_q);

  assign data_o = '{
          untrusted: head_entry.untrusted,
          record: '{
              tile: TILE,
              first_round: {
                head_wrapped ? newest_high_less_q : newest_high_q, head_entry.first_round
              },
              commit_layers: head_entry.commit_layers,
              final_window: head_entry.final_window,
              cut_parity: head_entry.cut_parity,
              segment_valid: head_entry.segment_valid,
              segment_layer: head_entry.segment_layer,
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
