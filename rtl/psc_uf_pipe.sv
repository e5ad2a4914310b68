// Node table pipeline

module psc_uf_pipe
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Operation issue; issue_reads_i marks an issued operation other than UOP_NOP
    input  logic   issue_valid_i,
    input  logic   issue_reads_i,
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
    output logic               issue_hold_o,

    // Node table ECC events and the address of the read
    output logic       ecc_corrected_o,
    output logic       ecc_uncorrectable_o,
    output node_addr_t ecc_addr_o,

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
    logic   direct_write;
    logic   reads;
    uf_op_t op;
  } stage1_t;

  typedef struct packed {
    logic valid;
    logic direct;
    logic reads;
    uf_op_t op;
    node_word_t word;
    logic corrected;
    logic uncorrectable;
  } stage2_t;

  // A word to write outside the pipeline: a corrected word, or a node of a find to point at the
  // root once the find reaches it
  typedef struct packed {
    logic ready;
    logic repair;
    logic side;
    logic slot;
    node_addr_t find;
    node_addr_t addr;
    node_word_t word;
  } side_entry_t;

  // A side write waiting for the port
  typedef struct packed {
    node_addr_t addr;
    node_word_t word;
  } side_port_t;

  localparam int unsigned SideIndexW = $clog2(SIDE_DEPTH);
  localparam int unsigned PortSlots = 2;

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
  logic side_write_now;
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

  // Side writes: entries, and the next one encoded for the port
  logic [SIDE_DEPTH-1:0] side_valid_q;
  side_entry_t [SIDE_DEPTH-1:0] side_q;
  logic out_valid_q;
  logic out_repair_q;
  logic out_select_q;
  side_port_t [PortSlots-1:0] out_slot_q;
  node_addr_t out_addr;
  node_word_t out_word;
  code_word_t out_code;
  logic direct_write_hazard;

  // Schedule the port: stage-3 write, else direct access, else an issued read, else a side write
  assign write_now   = s3_q.valid && s3_q.write;
  assign port_free_o = !write_now;
  assign issue_read  = issue_reads_i && !write_now && !flush_i;
  assign side_write_now = out_valid_q && !write_now && !direct_valid_i && !issue_read && !flush_i;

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
    end else if (side_write_now) begin
      table_req_o  = 1'b1;
      table_we_o   = 1'b1;
      table_addr_o = out_addr;
    end
  end

  always_comb begin
    if (write_now) begin
      table_wdata_o = s3_code_q;
    end else if (direct_valid_i) begin
      table_wdata_o = direct_code;
    end else begin
      table_wdata_o = out_code;
    end
  end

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
      s1_q.direct_write <= direct_valid_i && direct_we_i;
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
      s2_q.corrected <= s1_q.reads && decode_corrected;
      s2_q.uncorrectable <= s1_q.reads && decode_uncorrectable;
    end
  end

  // Report every read that needed a correction or found an uncorrectable word, also of a flushed
  // operation, with its address for the clear pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o <= 1'b0;
      ecc_uncorrectable_o <= 1'b0;
      ecc_addr_o <= '0;
    end else begin
      ecc_corrected_o <= s1_q.reads && decode_corrected;
      ecc_uncorrectable_o <= s1_q.reads && decode_uncorrectable;
      if (s1_q.reads) begin
        ecc_addr_o <= s1_q.op.addr;
      end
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

  // Side writes take the table cycles that nothing else uses. A corrected word that no stage-3
  // write repairs is written back unchanged. Every node that a find visits, but for the root, is
  // held until the find reaches the root and then written with its link pointing there; a node that
  // points at the root already needs no write.
  //
  // Hazard rule: an entry holds the newest value of its word at the time of the read, and any
  // write that reaches the word later drops the entry, since that write stored a fresh code word
  // and may have changed the word. Stage-3 writes of the two cycles after the read show as a
  // forwarding match, direct writes are compared here, and later writes drop a held entry. A
  // compression that is dropped, or finds no free entry, is only lost work: any ancestor is a
  // valid link.
  logic find_kind;
  logic repair_need;
  logic compress_need;
  logic root_found;
  logic side_known;
  logic side_room;
  logic side_capture;
  logic direct_write_now;
  logic [SideIndexW-1:0] side_free;
  logic [SIDE_DEPTH-1:0] side_match;
  logic [SIDE_DEPTH-1:0] side_drop;
  logic [SIDE_DEPTH-1:0] side_root;
  logic out_drop;
  logic out_free;
  logic side_load;
  logic [SideIndexW-1:0] side_load_index;
  side_entry_t side_new;

  assign direct_write_now = direct_valid_i && direct_we_i;
  assign direct_write_hazard = (s1_q.direct_write && (s1_q.op.addr == s2_q.op.addr))
      || (direct_write_now && (direct_addr_i == s2_q.op.addr));
  assign find_kind = (s2_q.op.kind == UOP_FIND_CLASSIFY) || (s2_q.op.kind == UOP_FIND_UNION);
  assign repair_need = s2_q.valid && s2_q.corrected && !s3_d.write && !forward_s3 && !forward_hist
      && !direct_write_hazard;
  assign compress_need = s3_d.valid && !s3_d.uncorrectable && find_kind && !fresh_word.is_root;
  assign root_found = s3_d.valid && !s3_d.uncorrectable && find_kind && fresh_word.is_root;

  // Match, drop and root events of the entries, a free entry and the next one to write
  always_comb begin
    side_known = out_valid_q && (out_addr == s2_q.op.addr);
    side_room = 1'b0;
    side_free = '0;
    side_load_index = '0;
    side_load = 1'b0;
    for (int i = SIDE_DEPTH - 1; i >= 0; i--) begin
      side_match[i] = side_valid_q[i] && (side_q[i].addr == s2_q.op.addr);
      // Drop only a valid entry, so that the unreset fields of a free one never reach its valid
      // bit (a netlist started from unknown values would otherwise carry X into it)
      side_drop[i] = side_valid_q[i] && ((write_now && (s3_q.op.addr == side_q[i].addr))
          || (direct_write_now && (direct_addr_i == side_q[i].addr)));
      side_root[i] = root_found && side_valid_q[i] && !side_q[i].ready
          && (side_q[i].find == s2_q.op.node) && (side_q[i].side == s2_q.op.side)
          && (side_q[i].slot == s2_q.op.slot);
      if (side_match[i]) begin
        side_known = 1'b1;
      end
      if (!side_valid_q[i]) begin
        side_room = 1'b1;
        side_free = SideIndexW'(i);
      end
      if (side_valid_q[i] && side_q[i].ready) begin
        side_load = 1'b1;
        side_load_index = SideIndexW'(i);
      end
    end
  end

  assign side_capture = (repair_need || compress_need) && !side_known && side_room;
  assign side_new = '{
          ready: !compress_need,
          repair: repair_need,
          side: s2_q.op.side,
          slot: s2_q.op.slot,
          find: s2_q.op.node,
          addr: s2_q.op.addr,
          word: fresh_word
      };

  // Move the next ready entry to the port
  assign out_drop = out_valid_q && ((write_now && (s3_q.op.addr == out_addr))
      || (direct_write_now && (direct_addr_i == out_addr)));
  assign out_free = !out_valid_q || side_write_now || out_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
      out_valid_q  <= 1'b0;
      out_repair_q <= 1'b0;
      out_select_q <= 1'b0;
    end else if (flush_i) begin
      side_valid_q <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      for (int i = 0; i < SIDE_DEPTH; i++) begin
        if (side_drop[i]) begin
          side_valid_q[i] <= 1'b0;
        end else if (side_root[i]) begin
          side_valid_q[i] <= side_q[i].repair || (side_q[i].word.link != s2_q.op.addr);
        end
      end
      if (out_free) begin
        out_valid_q <= side_load && !side_drop[side_load_index];
        out_repair_q <= side_q[side_load_index].repair;
        if (side_load) begin
          side_valid_q[side_load_index] <= 1'b0;
          out_select_q <= !out_select_q;
        end
      end
      if (side_capture) begin
        side_valid_q[side_free] <= 1'b1;
      end
    end
  end

  // Point the entries of a find at its root, and at the new root once a union links that root
  // under another; mark a held word that a later read corrected. The free entry takes the
  // candidate word on every stage-2 operation, and only its valid bit waits for the decision,
  // which the direct port and the peel requests make late.
  logic link_child;
  assign link_child = s3_d.valid && !s3_d.uncorrectable && (s2_q.op.kind == UOP_LINK_CHILD);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SIDE_DEPTH; i++) begin
      if (side_match[i] && repair_need) begin
        side_q[i].repair <= 1'b1;
      end
      if (side_root[i]) begin
        side_q[i].ready <= 1'b1;
        side_q[i].word.link <= s2_q.op.addr;
      end else if (link_child && side_q[i].ready && (side_q[i].word.link == s2_q.op.addr)) begin
        side_q[i].word.link <= s2_q.op.value;
      end
    end
    if (side_room && s2_q.valid) begin
      side_q[side_free] <= side_new;
    end
  end

  // Copy the next ready entry into the idle port slot on every cycle, and let the port decision
  // only flip the select. The decision waits for the direct port and the issued read, which the
  // peel requests make late, so it must not reach the enables of the word and address flops.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PortSlots; i++) begin
      if (side_load && (out_select_q != 1'(i))) begin
        out_slot_q[i] <= '{
            addr: side_q[side_load_index].addr,
            word: side_q[side_load_index].word
        };
      end
    end
  end

  assign out_addr = out_slot_q[out_select_q].addr;
  assign out_word = out_slot_q[out_select_q].word;

  // Encode the side write behind its register, as the direct write is, because the entry pick
  // ahead of it leaves no time for the encoder
  psc_secded_enc u_encode_side (
      .data_i(out_word),
      .code_o(out_code)
  );

  // Hold new work and peel requests back while a corrected word waits; link hops and clear writes
  // still go, and the write-back takes the first cycle that they leave
  logic repair_waiting;

  always_comb begin
    repair_waiting = out_valid_q && out_repair_q;
    for (int i = 0; i < SIDE_DEPTH; i++) begin
      if (side_valid_q[i] && side_q[i].repair) begin
        repair_waiting = 1'b1;
      end
    end
  end

  assign issue_hold_o = repair_waiting;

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
  assign busy_o = s1_q.valid || s2_q.valid || s3_q.valid || repair_waiting;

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

endmodule
