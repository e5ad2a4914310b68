// Union-find table checks

module psc_formal_uf_inv
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input phase_e     phase_q,
    input logic       table_req_o,
    input logic       table_we_o,
    input node_addr_t table_addr_o,
    input code_word_t table_wdata_o
);

  // Shadow of the fields that the checks read, built from the writes at the RAM port
  logic       [NODE_COUNT-1:0] root_q;
  logic       [NODE_COUNT-1:0] parity_q;
  logic       [NODE_COUNT-1:0] defect_q;
  node_addr_t [NODE_COUNT-1:0] link_q;
  phase_e                      phase_prev_q;
  logic                        swept_q;
  node_word_t                  write_word;

  assign write_word = node_word_t'(table_wdata_o[WORD_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
      parity_q <= '0;
      defect_q <= '0;
      link_q <= '0;
      phase_prev_q <= PH_SWEEP;
      swept_q <= 1'b0;
    end else begin
      if (table_req_o && table_we_o) begin
        root_q[table_addr_o]   <= write_word.is_root;
        parity_q[table_addr_o] <= write_word.parity;
        defect_q[table_addr_o] <= write_word.defect;
        link_q[table_addr_o]   <= write_word.link;
      end
      phase_prev_q <= phase_q;
      if ((phase_prev_q == PH_SWEEP) && (phase_q == PH_IDLE)) begin
        swept_q <= 1'b1;
      end
    end
  end

  // Check at the end of every growth step
  logic step_end;

  assign step_end = swept_q && (phase_prev_q == PH_SETTLE) && (phase_q != PH_SETTLE)
      && (phase_q != PH_STOPPED);

  // Watch one node's chain and one root, both chosen freely by the solver
  (* anyconst *) node_addr_t watch_node;
  (* anyconst *) node_addr_t watch_root;

  node_addr_t [MAX_CHAIN:0] chain;

  assign chain[0] = watch_node;

  for (genvar k = 0; k < MAX_CHAIN; k++) begin : g_step
    assign chain[k+1] = root_q[chain[k]] ? chain[k] : link_q[chain[k]];
  end

  // Parent chain reaches a root within the bound
  assert property (@(posedge clk_i) !rst_ni || !step_end || root_q[chain[MAX_CHAIN]]);

  // Find every node's root by pointer jumping, past the chain bound
  localparam int unsigned Jumps = $clog2(MAX_CHAIN + 1);

  node_addr_t [Jumps:0][NODE_COUNT-1:0] jump;
  logic [NODE_COUNT-1:0] member;

  for (genvar a = 0; a < NODE_COUNT; a++) begin : g_node
    assign jump[0][a] = root_q[a] ? node_addr_t'(a) : link_q[a];
    for (genvar j = 0; j < Jumps; j++) begin : g_jump
      assign jump[j+1][a] = jump[j][jump[j][a]];
    end
    assign member[a] = (jump[Jumps][a] == watch_root) && defect_q[a];
  end

  // Root parity is the XOR of its members' defects
  assert property (@(posedge clk_i) !rst_ni || !step_end || !root_q[watch_root]
      || (parity_q[watch_root] == ^member));

endmodule

bind psc_uf_graph psc_formal_uf_inv u_formal_uf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .phase_q(phase_q),
    .table_req_o(table_req_o),
    .table_we_o(table_we_o),
    .table_addr_o(table_addr_o),
    .table_wdata_o(table_wdata_o)
);
