// Hold queue checks

module psc_formal_hold_inv
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    localparam int unsigned PtrW   = $clog2(FRAME_HOLD_DEPTH),
    localparam int unsigned CountW = $clog2(FRAME_HOLD_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                     push_i,
    input frame_held_t                              data_i,
    input logic                                     pop_i,
    input frame_held_t                              data_o,
    input frame_hold_entry_t [FRAME_HOLD_DEPTH-1:0] slots_q,
    input logic              [FRAME_HOLD_DEPTH-1:0] held_q,
    input logic              [            PtrW-1:0] read_ptr_q,
    input logic              [            PtrW-1:0] write_ptr_q,
    input logic              [          CountW-1:0] count_q
);

  logic [NUM_GRAPHS-1:0] queue_cut_q;
  logic [NUM_GRAPHS-1:0] slot_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_cut_q <= '0;
    end else begin
      queue_cut_q <= queue_cut_q ^
          (push_i ? (data_i.record.cut_parity ^ data_i.record.cut_parity_late) : '0) ^
          (pop_i ? (data_o.record.cut_parity ^ data_o.record.cut_parity_late) : '0);
    end
  end

  always_comb begin
    slot_cut = '0;
    for (int s = 0; s < FRAME_HOLD_DEPTH; s++) begin
      if (held_q[s]) begin
        slot_cut = slot_cut ^ slots_q[s].cut_parity ^ slots_q[s].cut_parity_late;
      end
    end
  end

  assert property (@(posedge clk_i) !rst_ni || (queue_cut_q == slot_cut));

  // Pointers and marks agree
  assert property (@(posedge clk_i) !rst_ni || (count_q <= CountW'(FRAME_HOLD_DEPTH)));

  assert property (@(posedge clk_i) !rst_ni || (write_ptr_q == (read_ptr_q + PtrW'(count_q))));

  for (genvar s = 0; s < FRAME_HOLD_DEPTH; s++) begin : g_mark
    logic [PtrW-1:0] offset;

    assign offset = PtrW'(s) - read_ptr_q;

    assert property (@(posedge clk_i) !rst_ni || (held_q[s] == (CountW'(offset) < count_q)));
  end

  // The queue is pushed only with room and popped only when it holds an entry
  assert property (@(posedge clk_i) !rst_ni || !push_i || (count_q != CountW'(FRAME_HOLD_DEPTH)) ||
      pop_i);

  assert property (@(posedge clk_i) !rst_ni || !pop_i || (count_q != '0));

endmodule

bind psc_frame_hold psc_formal_hold_inv u_formal_hold (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .push_i(push_i),
    .data_i(data_i),
    .pop_i(pop_i),
    .data_o(data_o),
    .slots_q(u_fifo.slots_q),
    .held_q(u_fifo.held_q),
    .read_ptr_q(u_fifo.read_ptr_q),
    .write_ptr_q(u_fifo.write_ptr_q),
    .count_q(u_fifo.count_q)
);
