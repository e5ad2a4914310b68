// Union unit

module psc_uf_union
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Fused edges from the pipeline, no backpressure
    input  logic                       fused_valid_i,
    input  fused_t                     fused_i,
    output logic   [FUSED_SPACE_W-1:0] fused_count_o,

    // Table operations
    output logic   op_valid_o,
    output uf_op_t op_o,
    input  logic   op_grant_i,

    // Roots found by the pipeline
    input logic   found_valid_i,
    input found_t found_i,

    // Change of the number of odd clusters
    output logic              odd_delta_valid_o,
    output logic signed [2:0] odd_delta_o,

    // An odd cluster took in an even cluster of two or more nodes
    output logic wake_o,

    output logic idle_o
);

  localparam int unsigned FusedPtrW = $clog2(FUSED_DEPTH);
  localparam int unsigned LinkOps = 4;

  typedef enum logic [2:0] {
    UNION_IDLE,
    UNION_FIND_U,
    UNION_FIND_V,
    UNION_WAIT,
    UNION_ISSUE
  } union_state_e;

  union_state_e state_q;

  fused_t [FUSED_DEPTH-1:0] fifo_q;
  logic [FusedPtrW-1:0] fifo_head_q;
  logic [FusedPtrW-1:0] fifo_tail_q;
  logic [FUSED_SPACE_W-1:0] fifo_count_q;
  logic fifo_pop;

  fused_t record_q;
  logic [NODE_EDGES-1:0] remaining_q;
  logic [EDGE_IDX_W-1:0] edge_q;
  logic attach_q;
  logic hint_valid_q;
  node_addr_t hint_q;
  found_t found_u_q;
  found_t found_v_q;
  logic found_u_valid_q;
  logic found_v_valid_q;
  uf_op_t [LinkOps-1:0] link_op_q;
  logic [LinkOps-1:0] link_valid_q;

  node_addr_t start_u;
  uf_op_t find_op;
  uf_op_t [LinkOps-1:0] decide_op;
  logic [LinkOps-1:0] decide_valid;
  logic signed [2:0] decide_delta;
  logic decide_wake;
  node_addr_t decide_root;
  logic [$clog2(LinkOps)-1:0] issue_index;

  // Fused-edge buffer
  assign fifo_pop = (state_q == UNION_IDLE) && (fifo_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else if (clear_i) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fused_valid_i) begin
        fifo_tail_q <= fifo_tail_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FUSED_SPACE_W'(fused_valid_i) - FUSED_SPACE_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fused_valid_i) begin
      fifo_q[fifo_tail_q] <= fused_i;
    end
  end

  assign fused_count_o = fifo_count_q;

  // Lowest edge of a mask, and whether it ends on a boundary
  function automatic logic [EDGE_IDX_W-1:0] lowest_edge(input logic [NODE_EDGES-1:0] mask);
    lowest_edge = '0;
    for (int e = NODE_EDGES - 1; e >= 0; e--) begin
      if (mask[e]) begin
        lowest_edge = EDGE_IDX_W'(e);
      end
    end
  endfunction

  function automatic logic lowest_boundary(input logic [NODE_EDGES-1:0] mask,
                                           input logic [NODE_EDGES-1:0] boundary);
    return |(boundary & mask & ~(mask - 1'b1));
  endfunction

  logic both_found;
  logic issue_last;
  logic [NODE_EDGES-1:0] remaining_next;

  assign both_found = found_u_valid_q && (attach_q || found_v_valid_q);
  assign issue_last = (link_valid_q == '0)
      || (op_grant_i && ((link_valid_q & ~(LinkOps'(1) << issue_index)) == '0));
  assign remaining_next = remaining_q & ~(NODE_EDGES'(1) << edge_q);

  // Finds start at the list node, or at its root once an earlier edge joined it
  assign start_u = hint_valid_q ? hint_q : record_q.node;

  always_comb begin
    find_op = '0;
    find_op.kind = UOP_FIND_UNION;
    if (state_q == UNION_FIND_V) begin
      for (int e = 0; e < NODE_EDGES; e++) begin
        if (edge_q == EDGE_IDX_W'(e)) begin
          find_op.addr = record_q.far_nodes[e];
          find_op.node = record_q.far_nodes[e];
        end
      end
      find_op.side = 1'b1;
    end else begin
      find_op.addr = start_u;
      find_op.node = start_u;
      find_op.side = 1'b0;
    end
  end

  // Union by size; the lower address wins a tie
  always_comb begin
    logic parent_u;
    node_addr_t parent_root;
    logic parent_fresh;
    node_addr_t child_root;
    node_addr_t child_size;
    logic child_parity;
    logic child_boundary;
    logic child_fresh;
    logic odd_u;
    logic odd_v;
    logic odd_joined;

    decide_op = '0;
    decide_valid = '0;
    decide_delta = '0;
    decide_wake = 1'b0;
    decide_root = found_u_q.root;
    odd_u = is_odd(found_u_q.word.parity, found_u_q.word.boundary);
    odd_v = is_odd(found_v_q.word.parity, found_v_q.word.boundary);
    odd_joined = is_odd(
      found_u_q.word.parity ^ found_v_q.word.parity,
      found_u_q.word.boundary || found_v_q.word.boundary
    );
    parent_u = (found_u_q.word.link > found_v_q.word.link)
        || ((found_u_q.word.link == found_v_q.word.link) && (found_u_q.root < found_v_q.root));
    parent_root = parent_u ? found_u_q.root : found_v_q.root;
    parent_fresh = parent_u ? found_u_q.fresh : found_v_q.fresh;
    child_root = parent_u ? found_v_q.root : found_u_q.root;
    child_size = parent_u ? found_v_q.word.link : found_u_q.word.link;
    child_parity = parent_u ? found_v_q.word.parity : found_u_q.word.parity;
    child_boundary = parent_u ? found_v_q.word.boundary : found_u_q.word.boundary;
    child_fresh = parent_u ? found_v_q.fresh : found_u_q.fresh;

    if (attach_q) begin
      decide_valid[0] = !found_u_q.word.boundary;
      decide_op[0].kind = UOP_ATTACH;
      decide_op[0].addr = found_u_q.root;
      decide_delta = odd_u ? -3'sd1 : 3'sd0;
    end else if (found_u_q.root != found_v_q.root) begin
      decide_root = parent_root;
      decide_valid[0] = 1'b1;
      decide_op[0].kind = UOP_LINK_CHILD;
      decide_op[0].addr = child_root;
      decide_op[0].value = parent_root;
      decide_op[0].push = child_fresh;
      decide_valid[1] = 1'b1;
      decide_op[1].kind = UOP_LINK_PARENT;
      decide_op[1].addr = parent_root;
      decide_op[1].value = child_size;
      decide_op[1].child_parity = child_parity;
      decide_op[1].child_boundary = child_boundary;
      decide_op[1].push = parent_fresh;
      decide_delta = 3'(odd_joined) - 3'(odd_u) - 3'(odd_v);

      // Singletons are never parked, so only a larger even part needs its nodes woken
      decide_wake = odd_joined && (odd_u ? (found_v_q.word.link != NODE_ADDR_W'(1))
          : (found_u_q.word.link != NODE_ADDR_W'(1)));
    end

    // Shorten long paths to the new root
    decide_valid[2] = (found_u_q.hops >= HOPS_W'(2));
    decide_op[2].kind = UOP_COMPRESS;
    decide_op[2].addr = found_u_q.start;
    decide_op[2].value = decide_root;
    decide_valid[3] = !attach_q && (found_v_q.hops >= HOPS_W'(2));
    decide_op[3].kind = UOP_COMPRESS;
    decide_op[3].addr = found_v_q.start;
    decide_op[3].value = decide_root;
  end

  always_comb begin
    issue_index = '0;
    for (int i = LinkOps - 1; i >= 0; i--) begin
      if (link_valid_q[i]) begin
        issue_index = $clog2(LinkOps)'(i);
      end
    end
  end

  always_comb begin
    op_valid_o = 1'b0;
    op_o = find_op;
    case (state_q)
      UNION_FIND_U, UNION_FIND_V: op_valid_o = 1'b1;
      UNION_ISSUE: begin
        op_valid_o = link_valid_q != '0;
        op_o = link_op_q[issue_index];
      end
      default: op_valid_o = 1'b0;
    endcase
  end

  // Walk the fused edges of one record. Unions run one at a time: the finds of a union are issued
  // only after the link operations of the one before, so the pipeline forwards those writes to them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UNION_IDLE;
      record_q <= '0;
      remaining_q <= '0;
      edge_q <= '0;
      attach_q <= 1'b0;
      hint_valid_q <= 1'b0;
      hint_q <= '0;
      found_u_q <= '0;
      found_v_q <= '0;
      found_u_valid_q <= 1'b0;
      found_v_valid_q <= 1'b0;
      link_op_q <= '0;
      link_valid_q <= '0;
    end else if (clear_i) begin
      state_q <= UNION_IDLE;
      found_u_valid_q <= 1'b0;
      found_v_valid_q <= 1'b0;
      link_valid_q <= '0;
    end else begin
      if (found_valid_i) begin
        if (found_i.side) begin
          found_v_q <= found_i;
          found_v_valid_q <= 1'b1;
        end else begin
          found_u_q <= found_i;
          found_u_valid_q <= 1'b1;
        end
      end
      case (state_q)
        UNION_IDLE: begin
          if (fifo_pop) begin
            record_q <= fifo_q[fifo_head_q];
            remaining_q <= fifo_q[fifo_head_q].mask;
            edge_q <= lowest_edge(fifo_q[fifo_head_q].mask);
            attach_q <= lowest_boundary(fifo_q[fifo_head_q].mask, fifo_q[fifo_head_q].boundary);
            hint_valid_q <= 1'b0;
            found_u_valid_q <= 1'b0;
            found_v_valid_q <= 1'b0;
            state_q <= UNION_FIND_U;
          end
        end
        UNION_FIND_U: begin
          if (op_grant_i) begin
            state_q <= attach_q ? UNION_WAIT : UNION_FIND_V;
          end
        end
        UNION_FIND_V: begin
          if (op_grant_i) begin
            state_q <= UNION_WAIT;
          end
        end
        UNION_WAIT: begin
          if (both_found) begin
            link_op_q <= decide_op;
            link_valid_q <= decide_valid;
            hint_q <= decide_root;
            hint_valid_q <= 1'b1;
            state_q <= UNION_ISSUE;
          end
        end
        UNION_ISSUE: begin
          if (op_grant_i) begin
            link_valid_q[issue_index] <= 1'b0;
          end
          if (issue_last) begin
            remaining_q <= remaining_next;
            if (remaining_next == '0) begin
              state_q <= UNION_IDLE;
            end else begin
              edge_q <= lowest_edge(remaining_next);
              attach_q <= lowest_boundary(remaining_next, record_q.boundary);
              found_u_valid_q <= 1'b0;
              found_v_valid_q <= 1'b0;
              state_q <= UNION_FIND_U;
            end
          end
        end
        default: state_q <= UNION_IDLE;
      endcase
    end
  end

  assign odd_delta_valid_o = (state_q == UNION_WAIT) && both_found;
  assign odd_delta_o = decide_delta;
  assign wake_o = odd_delta_valid_o && decide_wake;
  assign idle_o = (state_q == UNION_IDLE) && (fifo_count_q == '0);

  logic unused_fields;
  assign unused_fields = ^{record_q.mask, found_u_q.side, found_v_q.side, found_u_q.word.visited,
                           found_u_q.word.parent_edge, found_u_q.word.growth, found_u_q.word.defect,
                           found_u_q.word.is_root, found_v_q.word.visited,
                           found_v_q.word.parent_edge, found_v_q.word.growth, found_v_q.word.defect,
                           found_v_q.word.is_root};

endmodule
