// Union stage proof harness

module psc_formal_union
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic   clk_i,
    input logic   fused_valid_i,
    input fused_t fused_i
);

  // Reset in the first cycle only, driven here so that the solver sees it as a constant
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // Clusters form among the lowest nodes only, and every other node stays a singleton, which
  // keeps the counting of the checks small enough for the solver
  localparam int unsigned NODES = 4;

  // Union unit
  logic [FUSED_SPACE_W-1:0] fused_count;
  logic union_op_valid;
  uf_op_t union_op;
  logic union_grant;
  logic found_valid;
  found_t found;
  logic odd_delta_valid;
  logic signed [2:0] odd_delta;
  logic wake;
  logic union_idle;

  psc_uf_union u_union (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (1'b0),
      .fused_valid_i    (fused_valid_i),
      .fused_i          (fused_i),
      .fused_count_o    (fused_count),
      .op_valid_o       (union_op_valid),
      .op_o             (union_op),
      .op_grant_i       (union_grant),
      .found_valid_i    (found_valid),
      .found_i          (found),
      .odd_delta_valid_o(odd_delta_valid),
      .odd_delta_o      (odd_delta),
      .wake_o           (wake),
      .idle_o           (union_idle)
  );

  // Node table pipeline
  logic issue_valid;
  uf_op_t issue_op;
  logic port_free;
  logic direct_rsp_valid;
  node_word_t direct_rsp_data;
  logic direct_rsp_uncorrectable;
  logic result_valid;
  uf_op_t result_op;
  node_word_t result_word;
  logic push_valid;
  queue_entry_t push_entry;
  logic pipe_fused_valid;
  fused_t pipe_fused;
  logic touch_valid;
  node_addr_t touch_addr;
  logic defect_added;
  logic pipe_uncorrectable;
  logic pipe_busy;
  logic [1:0] inflight_push;
  logic [1:0] inflight_fuse;
  logic issue_hold;
  logic table_corrected;
  logic table_uncorrectable;
  node_addr_t table_ecc_addr;
  logic table_req;
  logic table_we;
  node_addr_t table_addr;
  code_word_t table_wdata;
  code_word_t table_rdata;

  psc_uf_pipe u_pipe (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .flush_i                   (1'b0),
      .issue_valid_i             (issue_valid),
      .issue_reads_i             (issue_valid && (issue_op.kind != UOP_NOP)),
      .issue_op_i                (issue_op),
      .port_free_o               (port_free),
      .direct_valid_i            (1'b0),
      .direct_we_i               (1'b0),
      .direct_addr_i             ('0),
      .direct_wdata_i            ('0),
      .direct_rsp_valid_o        (direct_rsp_valid),
      .direct_rsp_data_o         (direct_rsp_data),
      .direct_rsp_uncorrectable_o(direct_rsp_uncorrectable),
      .result_valid_o            (result_valid),
      .result_op_o               (result_op),
      .result_word_o             (result_word),
      .push_valid_o              (push_valid),
      .push_entry_o              (push_entry),
      .fused_valid_o             (pipe_fused_valid),
      .fused_o                   (pipe_fused),
      .touch_valid_o             (touch_valid),
      .touch_addr_o              (touch_addr),
      .defect_added_o            (defect_added),
      .uncorrectable_o           (pipe_uncorrectable),
      .busy_o                    (pipe_busy),
      .inflight_push_o           (inflight_push),
      .inflight_fuse_o           (inflight_fuse),
      .issue_hold_o              (issue_hold),
      .ecc_corrected_o           (table_corrected),
      .ecc_uncorrectable_o       (table_uncorrectable),
      .ecc_addr_o                (table_ecc_addr),
      .table_req_o               (table_req),
      .table_we_o                (table_we),
      .table_addr_o              (table_addr),
      .table_wdata_o             (table_wdata),
      .table_rdata_i             (table_rdata)
  );

  // Roots found by union finds, as the graph control forms them
  assign found_valid = result_valid && (result_op.kind == UOP_FIND_UNION) && result_word.is_root;

  always_comb begin
    found = '0;
    found.side = result_op.side;
    found.slot = result_op.slot;
    found.root = result_op.addr;
    found.start = result_op.node;
    found.word = result_word;
    found.hops = result_op.hops;
    found.fresh = (result_op.hops == '0) && is_fresh(
        result_word.is_root, result_word.link, result_word.defect, result_word.boundary
    );
  end

  // Issue link hops first, then the union unit, as the graph control does in a growth phase
  logic hop_valid;
  uf_op_t hop_op;

  always_comb begin
    hop_valid = 1'b0;
    hop_op = result_op;
    if (result_valid && (result_op.kind == UOP_FIND_UNION) && !result_word.is_root) begin
      hop_valid   = 1'b1;
      hop_op.addr = result_word.link;
      hop_op.hops = result_op.hops + ((result_op.hops == '1) ? HOPS_W'(0) : HOPS_W'(1));
    end
  end

  always_comb begin
    issue_valid = 1'b0;
    issue_op = union_op;
    union_grant = 1'b0;
    if (hop_valid) begin
      issue_valid = 1'b1;
      issue_op = hop_op;
    end else if (union_op_valid && port_free && !issue_hold) begin
      issue_valid = 1'b1;
      union_grant = 1'b1;
    end
  end

  // Node table as plain words, free at the start; reads answer in the next cycle
  node_word_t [NODE_COUNT-1:0] table_q;
  node_word_t read_word_q;

  always_ff @(posedge clk_i) begin
    if (table_req && table_we) begin
      table_q[table_addr] <= node_word_t'(table_wdata[WORD_W-1:0]);
    end
    if (table_req && !table_we) begin
      read_word_q <= table_q[table_addr];
    end
  end

  psc_secded_enc u_encode (
      .data_i(WORD_W'(read_word_q)),
      .code_o(table_rdata)
  );

  // Settled: no record, union, table operation or pointer write left
  logic settled;

  assign settled = union_idle && !pipe_busy && (u_pipe.side_valid_q == '0) && !u_pipe.out_valid_q;

  // Fused records name at least one edge, fit the buffer and join only the lowest nodes
  always_comb begin
    if (fused_valid_i) begin
      assume (fused_i.mask != '0);
      assume ((fused_i.boundary & ~fused_i.mask) == '0);
      assume (fused_i.node < node_addr_t'(NODES));
      assume ((FUSED_SPACE_W + 1)'(fused_count) < (FUSED_SPACE_W + 1)'(FUSED_DEPTH));
    end
    for (int e = 0; e < NODE_EDGES; e++) begin
      if (fused_valid_i && fused_i.mask[e] && !fused_i.boundary[e]) begin
        assume (fused_i.far_nodes[e] < node_addr_t'(NODES));
      end
    end
  end

endmodule
