// Peeling walk checker

module psc_peel_walk_checker
  import psc_pkg::*;
  import psc_peel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    search_end,
    input logic                    walk_end,
    input logic                    root_boundary,
    input logic [QUEUE_ADDR_W-1:0] tail,
    input logic                    walk_advance,
    input logic [QUEUE_ADDR_W-1:0] walk_index,
    input logic                    walk_parity,
    input logic                    walk_flip,
    input logic                    walk_root,
    input logic                    toggle_read,
    input logic [QUEUE_ADDR_W-1:0] toggle_index
);

  logic checks_off;
  logic [QUEUE_DEPTH-1:0] walked_q;
  int walk_count;

  assign checks_off = !rst_ni;

  // Each entry is walked once, so each node flips at most its own parent edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_count <= 0;
    end else begin
      if (search_end) begin
        walked_q   <= '0;
        walk_count <= 0;
      end
      if (walk_advance) begin
        assert (!walked_q[walk_index] && (walk_index < tail))
        else $error("peel: entry %0d walked twice or outside the tree", walk_index);
        walked_q[walk_index] <= 1'b1;
        walk_count <= walk_count + 1;
        if (walk_root) begin
          assert (!walk_flip || root_boundary)
          else $error("peel: root without a boundary flips");
          assert (root_boundary || !walk_parity)
          else $error("peel: cluster without a boundary has odd parity");
        end
      end
      if (walk_end) begin
        assert (walk_count == int'(tail))
        else $error("peel: walked %0d of %0d entries", walk_count, tail);
      end
    end
  end

  // A toggle reads and writes back an entry that the walk has not reached
  assert property (@(posedge clk_i) disable iff (checks_off)
      toggle_read |-> !walked_q[toggle_index])
  else $error("peel: toggle of entry %0d after the walk passed it", toggle_index);

endmodule

// Simulation only: synthesis reads the walk without its checker
`ifndef SYNTHESIS
bind psc_peel_walk psc_peel_walk_checker u_psc_peel_walk_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .search_end   (peel_walk_search_end_i),
    .walk_end     (walk_peel_end_o),
    .root_boundary(peel_walk_root_boundary_i),
    .tail         (peel_walk_tail_i),
    .walk_advance (walk_advance_w1),
    .walk_index   (walk_index_w1),
    .walk_parity  (walk_parity_w1),
    .walk_flip    (walk_flip_w1),
    .walk_root    (walk_root_w1),
    .toggle_read  (walk_queue_toggle_read_o),
    .toggle_index (walk_queue_toggle_index_o)
);
`endif
