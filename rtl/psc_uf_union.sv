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
  localparam int unsigned LinkOps = 2;
  localparam int unsigned Slots = 2;

  // A record is taken while unions of the two records before it may still wait for a decision
  localparam int unsigned RecordIdW = 2;

  typedef enum logic [1:0] {
    FIND_IDLE,
    FIND_U,
    FIND_V
  } find_state_e;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FINDING,
    SLOT_CORRECTED,
    SLOT_DECIDED
  } slot_state_e;

  // Effect of the last decided union on the roots that later finds may have read before its writes
  typedef enum logic [1:0] {
    EFFECT_NONE,
    EFFECT_LINK,
    EFFECT_ATTACH
  } effect_e;

  typedef struct packed {
    effect_e kind;
    node_addr_t child;
    node_addr_t parent;
    node_addr_t parent_size;
    node_addr_t child_size;
    logic parity;
    logic boundary;
  } effect_t;

  fused_t [FUSED_DEPTH-1:0] fifo_q;
  logic [FusedPtrW-1:0] fifo_head_q;
  logic [FusedPtrW-1:0] fifo_tail_q;
  logic [FUSED_SPACE_W-1:0] fifo_count_q;
  logic fifo_pop;

  // Record walker and find issue
  find_state_e find_state_q;
  logic record_valid_q;
  fused_t record_q;
  logic [NODE_EDGES-1:0] remaining_q;
  logic [EDGE_IDX_W-1:0] edge_q;
  logic attach_edge_q;
  logic hint_valid_q;
  node_addr_t hint_q;
  logic alloc_q;
  logic [RecordIdW-1:0] record_id_q;

  // Unions in flight, decided and issued in the order of their finds
  slot_state_e [Slots-1:0] slot_state_q;
  logic [Slots-1:0] slot_attach_q;
  logic [Slots-1:0][RecordIdW-1:0] slot_record_q;
  found_t [Slots-1:0] found_u_q;
  found_t [Slots-1:0] found_v_q;
  logic [Slots-1:0] found_u_valid_q;
  logic [Slots-1:0] found_v_valid_q;
  uf_op_t [Slots-1:0][LinkOps-1:0] link_op_q;
  logic [Slots-1:0][LinkOps-1:0] link_valid_q;
  logic decide_ptr_q;
  logic issue_ptr_q;
  effect_t effect_q;

  node_addr_t start_u;
  uf_op_t find_op;
  logic find_grant;
  logic link_pending;
  logic [$clog2(LinkOps)-1:0] issue_index;
  logic issue_grant;
  logic issue_last;
  logic [NODE_EDGES-1:0] remaining_next;
  logic edge_done;

  // Fused-edge buffer
  assign fifo_pop = !record_valid_q && (fifo_count_q != '0);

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

  // Finds start at the list node, or at its root once an earlier edge of the record was decided
  assign start_u = hint_valid_q ? hint_q : record_q.node;

  always_comb begin
    find_op = '0;
    find_op.kind = UOP_FIND_UNION;
    find_op.slot = alloc_q;
    if (find_state_q == FIND_V) begin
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

  // Apply the last decided union to a root that a find may have read before that union's writes.
  // A root that became the child is replaced by the parent; a parent whose size is still the old
  // one takes the child's size, parity and boundary. Both tests fail on a word read after the
  // writes, so the correction holds for any find issued after the union before the last.
  function automatic found_t corrected(input found_t found, input effect_t effect);
    corrected = found;
    if ((effect.kind == EFFECT_LINK) && ((found.root == effect.child)
        || ((found.root == effect.parent) && (found.word.link == effect.parent_size)))) begin
      corrected.root = effect.parent;
      corrected.word.link = effect.parent_size + effect.child_size;
      corrected.word.parity = effect.parity;
      corrected.word.boundary = effect.boundary;
      corrected.fresh = 1'b0;
    end
    if ((effect.kind == EFFECT_ATTACH) && (found.root == effect.parent)) begin
      corrected.word.boundary = 1'b1;
      corrected.fresh = 1'b0;
    end
  endfunction

  // Union by size of the slot to decide; the lower address wins a tie
  found_t decide_u;
  found_t decide_v;
  uf_op_t [LinkOps-1:0] decide_op;
  logic [LinkOps-1:0] decide_valid;
  logic signed [2:0] decide_delta;
  logic decide_wake;
  node_addr_t decide_root;
  effect_t decide_effect;
  logic decide_attach;
  logic decide_now;
  logic correct_now;

  assign decide_u = found_u_q[decide_ptr_q];
  assign decide_v = found_v_q[decide_ptr_q];
  assign decide_attach = slot_attach_q[decide_ptr_q];
  assign correct_now = (slot_state_q[decide_ptr_q] == SLOT_FINDING)
      && found_u_valid_q[decide_ptr_q] && (decide_attach || found_v_valid_q[decide_ptr_q]);
  assign decide_now = slot_state_q[decide_ptr_q] == SLOT_CORRECTED;

  always_comb begin
    logic parent_u;
    node_addr_t parent_root;
    logic parent_fresh;
    node_addr_t parent_size;
    logic parent_parity;
    logic parent_boundary;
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
    decide_root = decide_u.root;
    decide_effect = '0;
    decide_effect.kind = EFFECT_NONE;
    odd_u = is_odd(decide_u.word.parity, decide_u.word.boundary);
    odd_v = is_odd(decide_v.word.parity, decide_v.word.boundary);
    odd_joined = is_odd(
      decide_u.word.parity ^ decide_v.word.parity,
      decide_u.word.boundary || decide_v.word.boundary
    );
    parent_u = (decide_u.word.link > decide_v.word.link)
        || ((decide_u.word.link == decide_v.word.link) && (decide_u.root < decide_v.root));
    parent_root = parent_u ? decide_u.root : decide_v.root;
    parent_fresh = parent_u ? decide_u.fresh : decide_v.fresh;
    parent_size = parent_u ? decide_u.word.link : decide_v.word.link;
    parent_parity = parent_u ? decide_u.word.parity : decide_v.word.parity;
    parent_boundary = parent_u ? decide_u.word.boundary : decide_v.word.boundary;
    child_root = parent_u ? decide_v.root : decide_u.root;
    child_size = parent_u ? decide_v.word.link : decide_u.word.link;
    child_parity = parent_u ? decide_v.word.parity : decide_u.word.parity;
    child_boundary = parent_u ? decide_v.word.boundary : decide_u.word.boundary;
    child_fresh = parent_u ? decide_v.fresh : decide_u.fresh;

    if (decide_attach) begin
      decide_valid[0] = !decide_u.word.boundary;
      decide_op[0].kind = UOP_ATTACH;
      decide_op[0].addr = decide_u.root;
      decide_delta = odd_u ? -3'sd1 : 3'sd0;
      decide_effect.kind = decide_u.word.boundary ? EFFECT_NONE : EFFECT_ATTACH;
      decide_effect.parent = decide_u.root;
    end else if (decide_u.root != decide_v.root) begin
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
      decide_effect = '{
          kind: EFFECT_LINK,
          child: child_root,
          parent: parent_root,
          parent_size: parent_size,
          child_size: child_size,
          parity: parent_parity ^ child_parity,
          boundary: parent_boundary || child_boundary
      };

      // Singletons are never parked, so only a larger even part needs its nodes woken
      decide_wake = odd_joined && (odd_u ? (decide_v.word.link != NODE_ADDR_W'(1))
          : (decide_u.word.link != NODE_ADDR_W'(1)));
    end
  end

  // Link operations go out in union order, before the finds of a new union
  assign link_pending = (slot_state_q[issue_ptr_q] == SLOT_DECIDED);

  always_comb begin
    issue_index = '0;
    for (int i = LinkOps - 1; i >= 0; i--) begin
      if (link_valid_q[issue_ptr_q][i]) begin
        issue_index = $clog2(LinkOps)'(i);
      end
    end
  end

  assign issue_grant = link_pending && (link_valid_q[issue_ptr_q] != '0) && op_grant_i;
  assign issue_last = link_pending && ((link_valid_q[issue_ptr_q] == '0) || (issue_grant
      && ((link_valid_q[issue_ptr_q] & ~(LinkOps'(1) << issue_index)) == '0)));

  always_comb begin
    op_valid_o = 1'b0;
    op_o = find_op;
    if (link_pending && (link_valid_q[issue_ptr_q] != '0)) begin
      op_valid_o = 1'b1;
      op_o = link_op_q[issue_ptr_q][issue_index];
    end else if ((find_state_q == FIND_U) || (find_state_q == FIND_V)) begin
      op_valid_o = 1'b1;
    end
  end

  assign find_grant = op_grant_i && !(link_pending && (link_valid_q[issue_ptr_q] != '0));
  assign remaining_next = remaining_q & ~(NODE_EDGES'(1) << edge_q);
  assign edge_done = find_grant && ((find_state_q == FIND_V)
      || ((find_state_q == FIND_U) && attach_edge_q));

  // Walk the fused edges of one record: a new union starts its finds once its slot is free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      find_state_q <= FIND_IDLE;
      record_valid_q <= 1'b0;
      record_q <= '0;
      remaining_q <= '0;
      edge_q <= '0;
      attach_edge_q <= 1'b0;
      hint_valid_q <= 1'b0;
      hint_q <= '0;
      alloc_q <= 1'b0;
      record_id_q <= '0;
    end else if (clear_i) begin
      find_state_q <= FIND_IDLE;
      record_valid_q <= 1'b0;
      hint_valid_q <= 1'b0;
      alloc_q <= 1'b0;
    end else begin
      // Later finds of the record start at the root of its last decided union
      if (decide_now && record_valid_q && (slot_record_q[decide_ptr_q] == record_id_q)) begin
        hint_q <= decide_root;
        hint_valid_q <= 1'b1;
      end
      case (find_state_q)
        FIND_IDLE: begin
          if (fifo_pop) begin
            record_valid_q <= 1'b1;
            record_q <= fifo_q[fifo_head_q];
            remaining_q <= fifo_q[fifo_head_q].mask;
            edge_q <= lowest_edge(fifo_q[fifo_head_q].mask);
            attach_edge_q <= lowest_boundary(fifo_q[fifo_head_q].mask,
                                             fifo_q[fifo_head_q].boundary);
            hint_valid_q <= 1'b0;
            record_id_q <= record_id_q + 1'b1;
          end else if (record_valid_q && (slot_state_q[alloc_q] == SLOT_FREE)) begin
            find_state_q <= FIND_U;
          end
        end
        FIND_U: begin
          if (find_grant) begin
            find_state_q <= attach_edge_q ? FIND_IDLE : FIND_V;
          end
        end
        FIND_V: begin
          if (find_grant) begin
            find_state_q <= FIND_IDLE;
          end
        end
        default: find_state_q <= FIND_IDLE;
      endcase
      if (edge_done) begin
        alloc_q <= !alloc_q;
        remaining_q <= remaining_next;
        edge_q <= lowest_edge(remaining_next);
        attach_edge_q <= lowest_boundary(remaining_next, record_q.boundary);
        if (remaining_next == '0) begin
          record_valid_q <= 1'b0;
        end
      end
    end
  end

  // Slots: found roots, correction, decision and link issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= '{default: SLOT_FREE};
      slot_attach_q <= '0;
      slot_record_q <= '0;
      found_u_q <= '0;
      found_v_q <= '0;
      found_u_valid_q <= '0;
      found_v_valid_q <= '0;
      link_op_q <= '0;
      link_valid_q <= '0;
      decide_ptr_q <= 1'b0;
      issue_ptr_q <= 1'b0;
      effect_q <= '0;
    end else if (clear_i) begin
      slot_state_q <= '{default: SLOT_FREE};
      found_u_valid_q <= '0;
      found_v_valid_q <= '0;
      link_valid_q <= '0;
      decide_ptr_q <= 1'b0;
      issue_ptr_q <= 1'b0;
      effect_q <= '0;
    end else begin
      if (find_grant && (find_state_q == FIND_U)) begin
        slot_state_q[alloc_q] <= SLOT_FINDING;
        slot_attach_q[alloc_q] <= attach_edge_q;
        slot_record_q[alloc_q] <= record_id_q;
        found_u_valid_q[alloc_q] <= 1'b0;
        found_v_valid_q[alloc_q] <= 1'b0;
      end
      if (found_valid_i) begin
        if (found_i.side) begin
          found_v_q[found_i.slot] <= found_i;
          found_v_valid_q[found_i.slot] <= 1'b1;
        end else begin
          found_u_q[found_i.slot] <= found_i;
          found_u_valid_q[found_i.slot] <= 1'b1;
        end
      end

      // Correct both roots with the union decided before, then decide in the next cycle
      if (correct_now) begin
        found_u_q[decide_ptr_q] <= corrected(decide_u, effect_q);
        found_v_q[decide_ptr_q] <= corrected(decide_v, effect_q);
        slot_state_q[decide_ptr_q] <= SLOT_CORRECTED;
      end
      if (decide_now) begin
        link_op_q[decide_ptr_q] <= decide_op;
        link_valid_q[decide_ptr_q] <= decide_valid;
        effect_q <= decide_effect;
        slot_state_q[decide_ptr_q] <= SLOT_DECIDED;
        decide_ptr_q <= !decide_ptr_q;
      end

      if (issue_grant) begin
        link_valid_q[issue_ptr_q][issue_index] <= 1'b0;
      end
      if (issue_last) begin
        slot_state_q[issue_ptr_q] <= SLOT_FREE;
        issue_ptr_q <= !issue_ptr_q;
      end
    end
  end

  assign odd_delta_valid_o = decide_now;
  assign odd_delta_o = decide_delta;
  assign wake_o = decide_now && decide_wake;
  assign idle_o = !record_valid_q && (fifo_count_q == '0) && (find_state_q == FIND_IDLE)
      && (slot_state_q[0] == SLOT_FREE) && (slot_state_q[1] == SLOT_FREE);

  logic unused_fields;
  assign unused_fields = ^{record_q.mask, decide_u.side, decide_v.side, decide_u.slot,
                           decide_v.slot, decide_u.start, decide_v.start, decide_u.hops,
                           decide_v.hops, decide_u.word.visited, decide_u.word.parent_edge,
                           decide_u.word.growth, decide_u.word.defect, decide_u.word.is_root,
                           decide_v.word.visited, decide_v.word.parent_edge, decide_v.word.growth,
                           decide_v.word.defect, decide_v.word.is_root};

endmodule
