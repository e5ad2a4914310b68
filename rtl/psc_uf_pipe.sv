// Node table pipeline

module psc_uf_pipe
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Operation issue
    input  logic   issue_valid_i,
    input  uf_op_t issue_op_i,
    output logic   port_free_o,

    // Direct access for peel, clear and sweep
    input  logic       direct_valid_i,
    input  logic       direct_we_i,
    input  node_addr_t direct_addr_i,
    input  node_word_t direct_wdata_i,
    output logic       direct_rsp_valid_o,
    output node_word_t direct_rsp_data_o,
    output logic       direct_rsp_uncorrectable_o,

    // Results of the last stage
    output logic               result_valid_o,
    output uf_op_t             result_op_o,
    output node_word_t         result_word_o,
    output logic               push_valid_o,
    output queue_entry_t       push_entry_o,
    output logic               fused_valid_o,
    output fused_t             fused_o,
    output logic               touch_valid_o,
    output node_addr_t         touch_addr_o,
    output logic               defect_added_o,
    output logic               uncorrectable_o,
    output logic               busy_o,
    output logic         [1:0] inflight_push_o,
    output logic         [1:0] inflight_fuse_o,

    // Node table RAM
    output logic       table_req_o,
    output logic       table_we_o,
    output node_addr_t table_addr_o,
    output code_word_t table_wdata_o,
    input  code_word_t table_rdata_i
);

  typedef struct packed {
    logic   valid;
    logic   direct;
    logic   reads;
    uf_op_t op;
  } stage1_t;

  typedef struct packed {
    logic valid;
    logic direct;
    logic reads;
    uf_op_t op;
    node_word_t word;
    logic uncorrectable;
  } stage2_t;

  typedef struct packed {
    logic valid;
    uf_op_t op;
    node_word_t old_word;
    node_word_t new_word;
    logic write;
    logic push;
    queue_entry_t push_entry;
    logic fused;
    fused_t fused_record;
    logic touch;
    logic defect_added;
    logic uncorrectable;
  } stage3_t;

  stage1_t s1_q;
  stage2_t s2_q;
  stage3_t s3_q;
  stage3_t s3_d;
  code_word_t s3_code_d;
  code_word_t s3_code_q;

  logic hist_valid_q;
  node_word_t hist_word_q;
  logic forward_s3_match_q;
  logic forward_hist_match_q;

  logic write_now;
  logic issue_read;
  code_word_t direct_code;
  node_word_t decode_data;
  logic decode_corrected;
  logic decode_uncorrectable;

  node_word_t fresh_word;
  logic forward_s3;
  logic forward_hist;
  logic acc_full_q;
  logic acc_full_d;
  logic grow_kind;
  logic full_this;
  logic [NODE_EDGES-1:0] grown_full;

  // Schedule the port: stage-3 write, else direct access, else an issued read
  assign write_now   = s3_q.valid && s3_q.write;
  assign port_free_o = !write_now;
  assign issue_read  = issue_valid_i && (issue_op_i.kind != UOP_NOP) && !write_now && !flush_i;

  psc_secded_enc u_encode_direct (
      .data_i(direct_wdata_i),
      .code_o(direct_code)
  );

  always_comb begin
    table_req_o  = 1'b0;
    table_we_o   = 1'b0;
    table_addr_o = issue_op_i.addr;
    if (write_now) begin
      table_req_o  = 1'b1;
      table_we_o   = 1'b1;
      table_addr_o = s3_q.op.addr;
    end else if (direct_valid_i) begin
      table_req_o  = 1'b1;
      table_we_o   = direct_we_i;
      table_addr_o = direct_addr_i;
    end else if (issue_read) begin
      table_req_o = 1'b1;
    end
  end

  assign table_wdata_o = write_now ? s3_code_q : direct_code;

  // Stage 1: decode the read word
  psc_secded_dec u_decode (
      .code_i(table_rdata_i),
      .data_o(decode_data),
      .corrected_o(decode_corrected),
      .uncorrectable_o(decode_uncorrectable)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else if (flush_i) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= (issue_valid_i && !write_now) || (issue_valid_i && issue_op_i.kind == UOP_NOP)
          || (direct_valid_i && !direct_we_i);
      s1_q.direct <= direct_valid_i && !direct_we_i;
      s1_q.reads <= issue_read || (direct_valid_i && !direct_we_i);
      s1_q.op <= issue_op_i;
      if (direct_valid_i) begin
        s1_q.op.addr <= direct_addr_i;
        s1_q.op.kind <= UOP_NOP;
        s1_q.op.push <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else if (flush_i) begin
      s2_q <= '0;
    end else begin
      s2_q.valid <= s1_q.valid;
      s2_q.direct <= s1_q.direct;
      s2_q.reads <= s1_q.reads;
      s2_q.op <= s1_q.op;
      s2_q.word <= decode_data;
      s2_q.uncorrectable <= s1_q.reads && decode_uncorrectable;
    end
  end

  // Compare the forwarding addresses a cycle early. The stages never stall, so the next stage-2
  // address is the stage-1 address of now, and the next stage-3 and hist addresses are the stage-2
  // and stage-3 addresses of now. A flush clears the valids that gate both matches.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_s3_match_q   <= 1'b0;
      forward_hist_match_q <= 1'b0;
    end else begin
      forward_s3_match_q   <= s2_q.op.addr == s1_q.op.addr;
      forward_hist_match_q <= s3_q.op.addr == s1_q.op.addr;
    end
  end

  // Stage 2: take the newest value of the word, then change it
  assign forward_s3   = s3_q.valid && s3_q.write && forward_s3_match_q;
  assign forward_hist = hist_valid_q && forward_hist_match_q;

  always_comb begin
    if (forward_s3) begin
      fresh_word = s3_q.new_word;
    end else if (forward_hist) begin
      fresh_word = hist_word_q;
    end else begin
      fresh_word = s2_q.word;
    end
  end

  assign grow_kind = (s2_q.op.kind == UOP_GROW_OWN) || (s2_q.op.kind == UOP_GROW_FAR);

  always_comb begin
    s3_d = '0;
    s3_d.valid = s2_q.valid && !s2_q.direct;
    s3_d.op = s2_q.op;
    s3_d.old_word = fresh_word;
    s3_d.new_word = fresh_word;
    s3_d.uncorrectable = s2_q.valid && s2_q.reads && !s2_q.direct && s2_q.uncorrectable
        && !forward_s3 && !forward_hist;
    s3_d.push_entry = '{odd: 1'b0, node: s2_q.op.node};
    s3_d.fused_record = '{
        node: s2_q.op.addr,
        mask: '0,
        boundary: s2_q.op.boundary,
        far_nodes: s2_q.op.far_nodes
    };
    grown_full = '0;
    full_this = 1'b1;

    case (s2_q.op.kind)
      UOP_FIND_CLASSIFY: begin
        s3_d.push = fresh_word.is_root && !fresh_word.boundary;
        s3_d.push_entry.odd = fresh_word.parity;
      end
      UOP_DEFECT: begin
        s3_d.new_word.defect = 1'b1;
        s3_d.new_word.parity = !fresh_word.parity;
        s3_d.write = 1'b1;
        s3_d.push = 1'b1;
        s3_d.push_entry.node = s2_q.op.addr;
        s3_d.defect_added = 1'b1;
      end
      UOP_SET_FULL: begin
        for (int e = 0; e < NODE_EDGES; e++) begin
          if (s2_q.op.mask[e] && (fresh_word.growth[e] != GROWTH_FULL)) begin
            s3_d.new_word.growth[e] = GROWTH_FULL;
            grown_full[e] = 1'b1;
          end
        end
        s3_d.write = |grown_full;
        s3_d.fused = |grown_full;
        s3_d.fused_record.mask = grown_full;
      end
      UOP_GROW_OWN: begin
        for (int e = 0; e < NODE_EDGES; e++) begin
          if (s2_q.op.mask[e] && (fresh_word.growth[e] != GROWTH_FULL)) begin
            s3_d.new_word.growth[e] = fresh_word.growth[e] + 1'b1;
            s3_d.write = 1'b1;
            grown_full[e] = (fresh_word.growth[e] + 1'b1) == GROWTH_FULL;
          end
          if (s2_q.op.mask[e] && (s3_d.new_word.growth[e] != GROWTH_FULL)) begin
            full_this = 1'b0;
          end
        end
        s3_d.fused = |grown_full;
        s3_d.fused_record.mask = grown_full;
      end
      UOP_GROW_FAR: begin
        for (int e = 0; e < NODE_EDGES; e++) begin
          if (s2_q.op.edge_idx == EDGE_IDX_W'(e)) begin
            if (fresh_word.growth[e] != GROWTH_FULL) begin
              s3_d.new_word.growth[e] = fresh_word.growth[e] + 1'b1;
              s3_d.write = 1'b1;
              grown_full[0] = (fresh_word.growth[e] + 1'b1) == GROWTH_FULL;
            end
            full_this = s3_d.new_word.growth[e] == GROWTH_FULL;
          end
        end
        s3_d.fused = grown_full[0];
        s3_d.fused_record.node = s2_q.op.node;
        s3_d.fused_record.mask = NODE_EDGES'(grown_full[0]);
        s3_d.fused_record.boundary = '0;
        s3_d.fused_record.far_nodes[0] = s2_q.op.addr;
      end
      UOP_LINK_CHILD: begin
        s3_d.new_word.is_root = 1'b0;
        s3_d.new_word.link = s2_q.op.value;
        s3_d.write = 1'b1;
        s3_d.push = s2_q.op.push;
        s3_d.push_entry.node = s2_q.op.addr;
      end
      UOP_LINK_PARENT: begin
        s3_d.new_word.link = fresh_word.link + s2_q.op.value;
        s3_d.new_word.parity = fresh_word.parity ^ s2_q.op.child_parity;
        s3_d.new_word.boundary = fresh_word.boundary || s2_q.op.child_boundary;
        s3_d.write = 1'b1;
        s3_d.push = s2_q.op.push;
        s3_d.push_entry.node = s2_q.op.addr;
      end
      UOP_ATTACH: begin
        s3_d.new_word.boundary = 1'b1;
        s3_d.write = !fresh_word.boundary;
      end
      UOP_COMPRESS: begin
        s3_d.new_word.link = s2_q.op.value;
        s3_d.write = !fresh_word.is_root && (fresh_word.link != s2_q.op.value);
      end
      default: begin
        s3_d.push = s2_q.op.push;
      end
    endcase

    // Keep a list node when one of its edges is still short
    acc_full_d = (s2_q.op.first ? 1'b1 : acc_full_q) && full_this;
    if (grow_kind) begin
      s3_d.push = s2_q.op.push && !acc_full_d;
    end

    s3_d.touch = s3_d.write && (fresh_word == CLEAN_WORD);

    // Drop the effects of an op that read a word it could not correct
    if (s3_d.uncorrectable || !s3_d.valid) begin
      s3_d.write = 1'b0;
      s3_d.push = 1'b0;
      s3_d.fused = 1'b0;
      s3_d.touch = 1'b0;
      s3_d.defect_added = 1'b0;
    end
  end

  // Encode the write-back word here so that the port sees only a mux
  psc_secded_enc u_encode_s3 (
      .data_i(s3_d.new_word),
      .code_o(s3_code_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_full_q <= 1'b1;
    end else if (s2_q.valid && grow_kind) begin
      acc_full_q <= acc_full_d;
    end
  end

  // Stage 3: write back and report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else if (flush_i) begin
      s3_q <= '0;
    end else begin
      s3_q <= s3_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_code_q <= '0;
    end else if (s3_d.write) begin
      s3_code_q <= s3_code_d;
    end
  end

  // Remember the last write for reads that were issued before it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= 1'b0;
      hist_word_q  <= '0;
    end else if (flush_i) begin
      hist_valid_q <= 1'b0;
    end else begin
      hist_valid_q <= write_now;
      if (write_now) begin
        hist_word_q <= s3_q.new_word;
      end
    end
  end

  assign direct_rsp_valid_o = s2_q.valid && s2_q.direct;
  assign direct_rsp_data_o = s2_q.word;
  assign direct_rsp_uncorrectable_o = s2_q.uncorrectable;

  assign result_valid_o = s3_q.valid;
  assign result_op_o = s3_q.op;
  assign result_word_o = s3_q.old_word;
  assign push_valid_o = s3_q.push;
  assign push_entry_o = s3_q.push_entry;
  assign fused_valid_o = s3_q.fused;
  assign fused_o = s3_q.fused_record;
  assign touch_valid_o = s3_q.touch;
  assign touch_addr_o = s3_q.op.addr;
  assign defect_added_o = s3_q.defect_added;
  assign uncorrectable_o = s3_q.uncorrectable;
  assign busy_o = s1_q.valid || s2_q.valid || s3_q.valid;

  // Count operations in flight that may push a queue entry or a fused record
  assign inflight_push_o = 2'(s1_q.valid && may_push(
      s1_q.op.kind, s1_q.op.push
  )) + 2'(s2_q.valid && may_push(
      s2_q.op.kind, s2_q.op.push
  )) + 2'(s3_q.valid && may_push(
      s3_q.op.kind, s3_q.op.push
  ));
  assign inflight_fuse_o = 2'(s1_q.valid && may_fuse(
      s1_q.op.kind
  )) + 2'(s2_q.valid && may_fuse(
      s2_q.op.kind
  )) + 2'(s3_q.valid && may_fuse(
      s3_q.op.kind
  ));

  // Single-bit corrections are repaired by the next write of the word
  logic unused_corrected;
  assign unused_corrected = decode_corrected;

endmodule
