// Adjacency of tile or seam graphs

module psc_adj_select
  import psc_pkg::*;
#(
    parameter bit SEAM_MODE = 1'b0
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       en_i,
    input  logic                                       valid_i,
    input  graph_e                                     graph_i,
    input  distance_t                                  distance_i,
    input  node_t                                      node_i,
    input  logic       [LAYER_COUNT_W-1:0]             num_layers_i,
    input  logic       [LAYER_COUNT_W-1:0]             commit_layers_i,
    input  logic                                       final_window_i,
    input  layer_tag_t                                 tag_below_i,
    input  layer_tag_t                                 tag_i,
    input  layer_tag_t                                 tag_above_i,
    input  logic       [  DATA_QUBITS-1:0]             erasure_i,
    output logic                                       valid_o,
    output logic                                       node_present_o,
    output logic       [   NODE_EDGES-1:0]             exists_o,
    output far_kind_e  [   NODE_EDGES-1:0]             far_kind_o,
    output node_t      [   NODE_EDGES-1:0]             far_node_o,
    output logic       [   NODE_EDGES-1:0]             owner_o,
    output logic       [   NODE_EDGES-1:0]             zero_weight_o,
    output logic       [   NODE_EDGES-1:0][DIST_W-1:0] qubit_row_o,
    output logic       [   NODE_EDGES-1:0][DIST_W-1:0] qubit_col_o,
    output logic       [   NODE_EDGES-1:0]             committed_o,
    output logic       [   NODE_EDGES-1:0]             cut_o,
    output logic       [   NODE_EDGES-1:0]             carry_o,
    output logic       [   NODE_EDGES-1:0]             seam_o,
    output logic       [   NODE_EDGES-1:0]             outcome_cut_o
);

  // Both generators have the same ports, so each is connected by name to this module's own
  if (SEAM_MODE) begin : g_seam
    psc_seam_adj u_adj (.*);
  end else begin : g_tile
    psc_adj_gen u_adj (.*);
  end

endmodule
