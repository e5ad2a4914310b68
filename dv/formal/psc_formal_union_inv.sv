// Union stage forest checks

module psc_formal_union_inv
  import psc_pkg::*;
  import psc_uf_pkg::*;
#(
    parameter int unsigned NODES = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        started_q,
    input logic                        settled,
    input logic                        link_issue,
    input node_word_t [NODE_COUNT-1:0] table_q
);

  localparam int unsigned DepthW = $clog2(MAX_CHAIN + 1);
  localparam int unsigned SizeW = NODE_ADDR_W + 1;

  // Follow every node's parent chain for MAX_CHAIN links
  node_addr_t [MAX_CHAIN:0][NODES-1:0] chain;
  logic [NODES-1:0][DepthW-1:0] depth;
  node_addr_t [NODES-1:0] root_of;
  logic [NODES-1:0] reaches_root;
  logic [NODES-1:0] size_ok;

  for (genvar a = 0; a < NODES; a++) begin : g_chain
    assign chain[0][a] = node_addr_t'(a);
    for (genvar k = 0; k < MAX_CHAIN; k++) begin : g_link
      assign chain[k+1][a] = table_q[chain[k][a]].is_root ? chain[k][a]
          : table_q[chain[k][a]].link;
    end

    always_comb begin
      depth[a] = '0;
      for (int k = 0; k < MAX_CHAIN; k++) begin
        depth[a] = depth[a] + DepthW'(!table_q[chain[k][a]].is_root);
      end
    end

    assign root_of[a] = chain[MAX_CHAIN][a];
    assign reaches_root[a] = table_q[root_of[a]].is_root && (root_of[a] < node_addr_t'(NODES));

    // Union by size: a node at depth h sits in a cluster of at least 2^h nodes
    assign size_ok[a] = (SizeW'(1) << depth[a]) <= SizeW'(table_q[root_of[a]].link);
  end

  // Members, size and defect parity of every root
  logic [NODES-1:0][NODES-1:0] member;
  logic [NODES-1:0] root_ok;

  for (genvar r = 0; r < NODES; r++) begin : g_root
    logic [SizeW-1:0] count;
    logic parity;

    for (genvar a = 0; a < NODES; a++) begin : g_member
      assign member[r][a] = reaches_root[a] && (root_of[a] == node_addr_t'(r));
    end

    always_comb begin
      count  = '0;
      parity = 1'b0;
      for (int a = 0; a < NODES; a++) begin
        count  = count + SizeW'(member[r][a]);
        parity = parity ^ (member[r][a] && table_q[a].defect);
      end
    end

    assign root_ok[r] = !table_q[r].is_root || ((SizeW'(table_q[r].link) == count)
        && (table_q[r].parity == parity));
  end

  // Nodes outside the set are singletons
  logic [NODE_COUNT-1:0] single;

  for (genvar a = 0; a < NODE_COUNT; a++) begin : g_single
    if (a < NODES) begin : g_set
      assign single[a] = 1'b1;
    end else begin : g_other
      assign single[a] = table_q[a].is_root && (table_q[a].link == NODE_ADDR_W'(1));
    end
  end

  logic forest_ok;

  assign forest_ok = (&reaches_root) && (&size_ok) && (&root_ok) && (&single);

  // Start from any forest that meets the invariants
  always_comb begin
    if (!started_q) begin
      assume (forest_ok);
    end
  end

  // Parent chains reach a root within MAX_CHAIN links, and roots keep size and parity
  assert property (@(posedge clk_i) !rst_ni || !settled || (&reaches_root));

  assert property (@(posedge clk_i) !rst_ni || !settled || (&size_ok));

  assert property (@(posedge clk_i) !rst_ni || !settled || (&root_ok));

  assert property (@(posedge clk_i) !rst_ni || !settled || (&single));

  // Reach a settled state after a union
  logic linked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q <= 1'b0;
    end else if (link_issue) begin
      linked_q <= 1'b1;
    end
  end

  cover property (@(posedge clk_i) rst_ni && settled && linked_q);

endmodule

bind psc_formal_union psc_formal_union_inv #(
    .NODES(NODES)
) u_formal_union (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .started_q(started_q),
    .settled(settled),
    .link_issue(union_grant && (union_op.kind == UOP_LINK_PARENT)),
    .table_q(table_q)
);
