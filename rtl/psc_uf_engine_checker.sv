// Union-find engine checker

// Simulation only: synthesis reads the decode core without its checker
`ifndef SYNTHESIS
module psc_uf_engine_checker
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of the tile decoder
    input logic        job_valid,
    input logic        job_ready,
    input logic        store_req_valid,
    input logic        store_req_ready,
    input row_req_t    store_req,
    input logic        store_rsp_valid,
    input logic        done_valid,
    input logic        done_ready,
    input dec_done_t   done,
    input logic        commit_valid,
    input logic        commit_ready,
    input commit_rec_t commit,
    input logic        trace_valid,
    input logic        trace_ready,
    input correction_t trace,
    input carry_row_t  carry,
    input logic        seam_xor_valid,
    input logic        seam_xor_ready,
    input seam_xor_t   seam_xor,

    // Engine status and peel handshakes
    input logic                         status_valid,
    input dec_status_e                  status,
    input logic        [NUM_GRAPHS-1:0] peel_start,
    input logic        [NUM_GRAPHS-1:0] peel_abort,
    input logic        [NUM_GRAPHS-1:0] peel_done,
    input logic        [NUM_GRAPHS-1:0] peel_uncorrectable,
    input logic        [NUM_GRAPHS-1:0] peel_req_valid,
    input logic        [NUM_GRAPHS-1:0] peel_req_we,
    input node_addr_t  [NUM_GRAPHS-1:0] peel_req_addr,
    input logic        [NUM_GRAPHS-1:0] defect_valid,
    input logic        [NUM_GRAPHS-1:0] defect_ready,
    input node_addr_t  [NUM_GRAPHS-1:0] defect_node,
    input logic        [NUM_GRAPHS-1:0] defect_end,

    // Inside each graph
    input phase_e     [NUM_GRAPHS-1:0]                          phase,
    input logic       [NUM_GRAPHS-1:0]                          table_req,
    input logic       [NUM_GRAPHS-1:0]                          table_we,
    input node_addr_t [NUM_GRAPHS-1:0]                          table_addr,
    input code_word_t [NUM_GRAPHS-1:0]                          table_wdata,
    input logic       [NUM_GRAPHS-1:0]                          touch_valid,
    input node_addr_t [NUM_GRAPHS-1:0]                          touch_addr,
    input logic       [NUM_GRAPHS-1:0]                          touched_overflow,
    input logic       [NUM_GRAPHS-1:0]                          touched_req,
    input logic       [NUM_GRAPHS-1:0][TOUCHED_WORD_ADDR_W-1:0] touched_addr,
    input logic       [NUM_GRAPHS-1:0]                          touched_we,
    input logic       [NUM_GRAPHS-1:0]                          det_req,
    input logic       [NUM_GRAPHS-1:0]                          det_we,
    input logic       [NUM_GRAPHS-1:0][        DET_INDEX_W-1:0] det_addr,
    input logic       [NUM_GRAPHS-1:0]                          det_uncorrectable,
    input logic                                                 engine_stop,
    input logic       [NUM_GRAPHS-1:0]                          result_valid,
    input uf_op_t     [NUM_GRAPHS-1:0]                          result_op,
    input logic       [NUM_GRAPHS-1:0]                          issue_valid,
    input uf_op_t     [NUM_GRAPHS-1:0]                          issue_op,
    input logic       [NUM_GRAPHS-1:0]                          issue_reads,
    input logic       [NUM_GRAPHS-1:0]                          union_op_valid,
    input uf_op_t     [NUM_GRAPHS-1:0]                          union_op,
    input logic       [NUM_GRAPHS-1:0]                          port_free,
    input logic       [NUM_GRAPHS-1:0][         QUEUE_ADDR_W:0] list_words,
    input logic       [NUM_GRAPHS-1:0][         QUEUE_ADDR_W:0] parked_words,
    input logic       [NUM_GRAPHS-1:0]                          list_push,
    input logic       [NUM_GRAPHS-1:0][      QUEUE_SPACE_W-1:0] list_space,
    input logic       [NUM_GRAPHS-1:0]                          park_push,
    input logic       [NUM_GRAPHS-1:0][      QUEUE_SPACE_W-1:0] parked_space,
    input logic       [NUM_GRAPHS-1:0]                          fused_push,
    input logic       [NUM_GRAPHS-1:0][      FUSED_SPACE_W-1:0] fused_count,
    input logic       [NUM_GRAPHS-1:0][          NODE_ADDR_W:0] odd_count
);

  // Assertions start on the first edge after reset
  logic checks_q;
  logic checks_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 1'b0;
    end else begin
      checks_q <= 1'b1;
    end
  end

  assign checks_on = checks_q && rst_ni;

  // Handshakes hold until taken
  property hold_request(logic valid, logic ready, logic [63:0] data);
    @(posedge clk_i) disable iff (!checks_on) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  assert_store_hold :
  assert property (hold_request(store_req_valid, store_req_ready, 64'(store_req)));
  assert_done_hold :
  assert property (hold_request(done_valid, done_ready, 64'(done)));
  assert_commit_hold :
  assert property (hold_request(commit_valid, commit_ready, 64'(commit)));
  assert_crossing_hold :
  assert property (hold_request(seam_xor_valid, seam_xor_ready, 64'(seam_xor)));

  // A trace beat may be withdrawn only by an abort of its peel unit
  assert_trace_hold :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    trace_valid && !trace_ready && (peel_abort == '0) |=> trace_valid && $stable(
      trace
  ));

  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_stream
    assert_defect_hold :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      defect_valid[g] && !defect_ready[g] && !peel_abort[g] |=> defect_valid[g]
        && $stable(
        defect_node[g]
    ) && $stable(
        defect_end[g]
    ));

    // Defects reach the peel unit in ascending address order
    node_addr_t last_defect_q;
    logic last_defect_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_defect_valid_q <= 1'b0;
        last_defect_q <= '0;
      end else if (peel_start[g]) begin
        last_defect_valid_q <= 1'b0;
      end else if (defect_valid[g] && defect_ready[g] && !defect_end[g]) begin
        last_defect_valid_q <= 1'b1;
        last_defect_q <= defect_node[g];
      end
    end

    assert_defect_ascending :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      defect_valid[g] && !defect_end[g] && last_defect_valid_q |-> defect_node[g] > last_defect_q);
  end

  // At most eight row reads outstanding
  int outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + int'(store_req_valid && store_req_ready)
          - int'(store_rsp_valid);
    end
  end

  assert_outstanding :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    (outstanding_q >= 0) && (outstanding_q <= int'(ROW_OUTSTANDING)));

  // Release only after both graphs peeled without an uncorrectable word
  logic [NUM_GRAPHS-1:0] peel_clean_q;
  logic release_ok_q;
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peel_clean_q <= '0;
      release_ok_q <= 1'b0;
      aborted_q <= 1'b0;
    end else if (job_valid && job_ready) begin
      peel_clean_q <= '0;
      release_ok_q <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      peel_clean_q <= peel_clean_q | (peel_done & ~peel_uncorrectable);
      if (status_valid) begin
        release_ok_q <= (status == DEC_OK);
        aborted_q <= (status == DEC_ABORTED);
      end
    end
  end

  assert_ok_after_peels :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    status_valid && (status == DEC_OK) |-> (&(peel_clean_q | (peel_done & ~peel_uncorrectable))));
  assert_commit_released :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    commit_valid |-> release_ok_q && (&peel_clean_q));
  assert_crossing_released :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    seam_xor_valid |-> release_ok_q && (&peel_clean_q));

  // Every crossing of a window is taken before its commit record is offered
  logic commit_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_taken_q <= 1'b0;
    end else if (job_valid && job_ready) begin
      commit_taken_q <= 1'b0;
    end else if (commit_valid && commit_ready) begin
      commit_taken_q <= 1'b1;
    end
  end

  assert_crossing_before_commit :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    seam_xor_valid |-> !commit_valid && !commit_taken_q);
  // A job that clears the carry row does so in the cycle after it is taken. The bound ports do
  // not carry the job's clear bit, so any taken job may clear it here.
  logic job_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_taken_q <= 1'b0;
    end else begin
      job_taken_q <= job_valid && job_ready;
    end
  end

  assert_carry_released :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$stable(
      carry
  ) |-> (release_ok_q && (&peel_clean_q)) || aborted_q || (job_taken_q && (carry == '0)));

  // The reader applies the carry row only to row words, none of which arrives before the clear
  assert_no_row_at_start :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    store_rsp_valid |-> !(job_valid && job_ready) && !job_taken_q);

  // Shadow of both node tables, built from the writes at the RAM ports
  node_word_t shadow[NUM_GRAPHS][NODE_COUNT];
  bit written[NUM_GRAPHS][NODE_COUNT];
  bit touched[NUM_GRAPHS][NODE_COUNT];
  bit swept[NUM_GRAPHS];

  initial begin
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      swept[g] = 1'b0;
      for (int a = 0; a < NODE_COUNT; a++) begin
        shadow[g][a]  = CLEAN_WORD;
        written[g][a] = 1'b0;
        touched[g][a] = 1'b0;
      end
    end
  end

  // Follow parent links to the root, counting steps
  function automatic node_addr_t chain_root(input logic g, input node_addr_t start,
                                            output int steps);
    node_addr_t node;
    node  = start;
    steps = 0;
    while (!shadow[g][node].is_root && (steps <= int'(MAX_CHAIN))) begin
      node = shadow[g][node].link;
      steps++;
    end
    return node;
  endfunction

  // Every root's parity is the XOR of its members' defects, and the odd roots are counted
  function automatic void check_clusters(input logic g, input int expected_odd);
    bit parity[NODE_COUNT];
    int odd;
    node_addr_t root;
    int steps;
    for (int a = 0; a < NODE_COUNT; a++) begin
      parity[a] = 1'b0;
    end
    for (int a = 0; a < NODE_COUNT; a++) begin
      if (shadow[g][a] != CLEAN_WORD) begin
        root = chain_root(g, NODE_ADDR_W'(a), steps);
        assert (steps <= int'(MAX_CHAIN))
        else $error("graph %0d: node %03h is %0d steps from a root", g, a, steps);
        parity[root] ^= shadow[g][a].defect;
      end
    end
    odd = 0;
    for (int a = 0; a < NODE_COUNT; a++) begin
      if (shadow[g][a].is_root) begin
        assert (shadow[g][a].parity == parity[a])
        else
          $error(
              "graph %0d: root %03h parity %0b, defects give %0b",
              g,
              a,
              shadow[g][a].parity,
              parity[a]
          );
        odd += int'(is_odd(shadow[g][a].parity, shadow[g][a].boundary));
      end
    end
    assert (odd == expected_odd)
    else $error("graph %0d: %0d odd clusters, counter says %0d", g, odd, expected_odd);
  endfunction

  // Chains within the bound (bit 1) and root parities equal to their members' defects (bit 0)
  function automatic logic [1:0] cluster_check(input logic g);
    logic [1:0] checks;
    bit parity[NODE_COUNT];
    int steps;
    node_addr_t root;
    checks = 2'b11;
    for (int a = 0; a < NODE_COUNT; a++) begin
      parity[a] = 1'b0;
    end
    for (int a = 0; a < NODE_COUNT; a++) begin
      root = chain_root(g, NODE_ADDR_W'(a), steps);
      if (steps > int'(MAX_CHAIN)) begin
        checks[1] = 1'b0;
      end
      if (shadow[g][a] != CLEAN_WORD) begin
        parity[root] ^= shadow[g][a].defect;
      end
    end
    for (int a = 0; a < NODE_COUNT; a++) begin
      if (shadow[g][a].is_root && (shadow[g][a].parity != parity[a])) begin
        checks[0] = 1'b0;
      end
    end
    return checks;
  endfunction

  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_shadow
    phase_e     phase_q;
    logic       step_end;
    logic [1:0] cluster_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q <= PH_SWEEP;
      end else begin
        phase_q <= phase[g];
      end
    end

    always @(posedge clk_i or negedge rst_ni) begin
      if (rst_ni) begin
        // Start a decode with empty sets
        if ((phase_q == PH_IDLE) && (phase[g] == PH_WAIT_ROWS)) begin
          for (int a = 0; a < NODE_COUNT; a++) begin
            written[g][a] <= 1'b0;
            touched[g][a] <= 1'b0;
          end
        end

        // Peel writes only words that the engine listed
        if ((phase[g] == PH_PEEL) && peel_req_valid[g] && peel_req_we[g]) begin
          assert (touched[g][peel_req_addr[g]] || touched_overflow[g])
          else
            $error(
                "graph %0d: peel writes %03h, which is not in the touched list", g, peel_req_addr[g]
            );
        end

        // Record writes and touched-list entries
        // A write-back of a corrected word leaves the word as it was and needs no entry
        if (table_req[g] && table_we[g]) begin
          shadow[g][table_addr[g]] <= node_word_t'(table_wdata[g][WORD_W-1:0]);
          if ((phase[g] != PH_SWEEP) && (phase[g] != PH_CLEAR)
              && (node_word_t'(table_wdata[g][WORD_W-1:0]) != shadow[g][table_addr[g]])) begin
            written[g][table_addr[g]] <= 1'b1;
          end
        end
        if (touch_valid[g]) begin
          touched[g][touch_addr[g]] <= 1'b1;
        end

        // Between decodes only write-backs of corrected words and scrub rewrites reach the table
        if ((phase[g] == PH_IDLE) && table_req[g] && table_we[g]) begin
          assert (node_word_t'(table_wdata[g][WORD_W-1:0]) == shadow[g][table_addr[g]])
          else $error("graph %0d: word %03h changed between decodes", g, table_addr[g]);
        end

        // Touched list complete at the start of the clear pass, also of one after a stop
        if (((phase_q == PH_PEEL) || (phase_q == PH_STOPPED)) && (phase[g] == PH_CLEAR)
            && !touched_overflow[g]) begin
          for (int a = 0; a < NODE_COUNT; a++) begin
            assert (!written[g][a] || touched[g][a])
            else $error("graph %0d: word %03h written but not in the touched list", g, a);
          end
        end

        // Table clean after the clear pass or the sweep
        if (((phase_q == PH_CLEAR) || (phase_q == PH_SWEEP)) && (phase[g] == PH_IDLE)) begin
          swept[g] <= 1'b1;
          for (int a = 0; a < NODE_COUNT; a++) begin
            assert (shadow[g][a] == CLEAN_WORD)
            else $error("graph %0d: word %03h not clean after the clear pass", g, a);
          end
        end

        // Cluster invariants at every step boundary
        if ((phase_q == PH_SETTLE) && (phase[g] != PH_SETTLE) && (phase[g] != PH_STOPPED)
            && swept[g]) begin
          check_clusters(1'(g), int'(odd_count[g]));
        end
      end
    end

    // Parent chains and cluster parities at the end of every growth step
    assign step_end = (phase_q == PH_SETTLE) && (phase[g] != PH_SETTLE)
        && (phase[g] != PH_STOPPED) && swept[g];

    // Walk the table only at a step end. Verilator evaluates a function in a property's
    // consequent before it tests the antecedent, so it walked all 4,096 chains in every cycle.
    always_comb begin
      cluster_ok = 2'b11;
      if (step_end) begin
        cluster_ok = cluster_check(1'(g));
      end
    end

    assert_chain_bound :
    assert property (@(posedge clk_i) disable iff (!checks_on) step_end |-> cluster_ok[1]);

    assert_cluster_parity :
    assert property (@(posedge clk_i) disable iff (!checks_on) step_end |-> cluster_ok[0]);

    // Finds end within the chain bound
    assert_find_chain :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      result_valid[g] && ((result_op[g].kind == UOP_FIND_CLASSIFY)
        || (result_op[g].kind == UOP_FIND_UNION)) |-> result_op[g].hops <= HOPS_W'(MAX_CHAIN));

    // Growth ends with every cluster even
    assert_no_odd_at_peel :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      peel_start[g] |-> odd_count[g] == '0);

    // Credits keep every buffer from overflowing
    assert_list_push_room :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      list_push[g] |-> list_space[g] != '0);
    assert_parked_push_room :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      park_push[g] |-> parked_space[g] != '0);
    assert_fused_room :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      fused_push[g] |-> fused_count[g] < FUSED_SPACE_W'(FUSED_DEPTH));
    assert_queue_capacity :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      (list_words[g] <= (QUEUE_ADDR_W + 1)'(QUEUE_WORDS))
        && (parked_words[g] <= (QUEUE_ADDR_W + 1)'(QUEUE_WORDS)));

    // Tables are read only by growth, peeling and the scrubber between decodes, so every upset note
    // of a decode is taken before the clear pass reaches the notes
    assert_read_phase :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      table_req[g] && !table_we[g] |-> (phase[g] inside {PH_DEFECTS, PH_SCAN, PH_SETTLE, PH_PASS_A,
        PH_PASS_B, PH_PEEL, PH_IDLE}));

    // No job starts while a scrub read is in flight
    assert_scrub_no_start :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      table_req[g] && !table_we[g] && (phase[g] == PH_IDLE) |=> (phase[g] inside {PH_IDLE,
        PH_STOPPED}) ##1 (phase[g] inside {PH_IDLE, PH_STOPPED}));

    // A table read is issued only when no write holds the port
    assert_port_free :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      issue_valid[g] && (issue_op[g].kind != UOP_NOP) |-> port_free[g]);

    // The touched list has no power-of-two depth, so its RAM must never be reached past its last
    // word
    assert_touched_in_range :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      touched_req[g] |-> (touched_addr[g] < TOUCHED_WORD_ADDR_W'(TOUCHED_WORDS)));

    // The read flag follows the issued kind, and the union unit issues only finds and links, whose
    // credit the graph tests by the push flag alone
    assert_issue_reads :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      issue_reads[g] == (issue_valid[g] && (issue_op[g].kind != UOP_NOP)));
    assert_union_kind :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      union_op_valid[g] |-> (union_op[g].kind inside {UOP_FIND_UNION, UOP_LINK_CHILD,
        UOP_LINK_PARENT, UOP_ATTACH}));

    // An uncorrectable detector word in growth or peeling stops the decode in the next cycle,
    // unless a stop is already under way
    assert_det_uncorrectable_stops :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      det_uncorrectable[g] && !engine_stop && (phase[g] inside {PH_DEFECTS, PH_SCAN, PH_SETTLE,
        PH_PASS_A, PH_PASS_B, PH_PEEL}) |=> status_valid && (status == DEC_TABLE_UNCORRECTABLE));

    // Every detector word and touched-list word that a decode reads was written in that decode,
    // which is why neither RAM has a scrubber
    bit det_fresh[DET_ENTRIES];
    bit touched_fresh[TOUCHED_WORDS];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int a = 0; a < DET_ENTRIES; a++) begin
          det_fresh[a] <= 1'b0;
        end
        for (int a = 0; a < TOUCHED_WORDS; a++) begin
          touched_fresh[a] <= 1'b0;
        end
      end else if ((phase_q == PH_IDLE) && (phase[g] == PH_WAIT_ROWS)) begin
        for (int a = 0; a < DET_ENTRIES; a++) begin
          det_fresh[a] <= 1'b0;
        end
        for (int a = 0; a < TOUCHED_WORDS; a++) begin
          touched_fresh[a] <= 1'b0;
        end
      end else begin
        if (det_req[g] && det_we[g]) begin
          det_fresh[det_addr[g]] <= 1'b1;
        end
        if (touched_req[g] && touched_we[g]) begin
          touched_fresh[touched_addr[g]] <= 1'b1;
        end
        if (checks_on && det_req[g] && !det_we[g]) begin
          assert (det_fresh[det_addr[g]])
          else
            $error("graph %0d: detector word %0d read before this decode wrote it", g, det_addr[g]);
        end
        if (checks_on && touched_req[g] && !touched_we[g]) begin
          assert (touched_fresh[touched_addr[g]])
          else
            $error(
                "graph %0d: touched-list word %0d read before this decode wrote it",
                g,
                touched_addr[g]
            );
        end
      end
    end
  end

endmodule

`endif
