// Union-find control of one graph

module psc_uf_graph
  import psc_pkg::*;
  import psc_uf_pkg::*;
#(
    parameter graph_e GRAPH = GRAPH_Z,
    parameter bit SEAM_MODE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input  logic                        start_i,
    input  dec_job_t                    job_i,
    input  layer_tag_t [MAX_LAYERS-1:0] tags_i,
    input  logic                        stop_i,
    input  logic                        restart_i,
    output logic                        clean_o,
    output logic                        peel_ok_o,
    output logic                        error_o,
    output logic                        stopped_o,

    // Detector words and zero-weight scan
    input  logic                   det_valid_i,
    input  logic [DET_INDEX_W-1:0] det_index_i,
    input  logic [     WORD_W-1:0] det_data_i,
    input  logic                   rows_done_i,
    input  logic                   scan_valid_i,
    input  logic [    LAYER_W-1:0] scan_layer_i,
    input  logic [DATA_QUBITS-1:0] erasure_i,
    input  logic                   scan_finished_i,
    output logic                   scan_ack_o,

    // Peel unit of this graph
    output logic       peel_start_o,
    output logic       peel_abort_o,
    output logic       peel_defect_valid_o,
    input  logic       peel_defect_ready_i,
    output node_addr_t peel_defect_node_o,
    output logic       peel_defect_end_o,
    input  logic       peel_req_valid_i,
    output logic       peel_req_ready_o,
    input  logic       peel_req_we_i,
    input  node_addr_t peel_req_addr_i,
    input  node_word_t peel_req_wdata_i,
    output logic       peel_rsp_valid_o,
    output node_word_t peel_rsp_data_o,
    output logic       peel_rsp_uncorrectable_o,
    input  logic       peel_done_i,
    input  logic       peel_uncorrectable_i,

    // ECC events of the node table, the list queue, the parked queue, the detector words and the
    // touched list
    output logic [GRAPH_ECC_SOURCES-1:0] ecc_corrected_o,
    output logic [GRAPH_ECC_SOURCES-1:0] ecc_uncorrectable_o,

    // Node table RAM
    output logic       table_req_o,
    output logic       table_we_o,
    output node_addr_t table_addr_o,
    output code_word_t table_wdata_o,
    input  code_word_t table_rdata_i
);

  localparam int unsigned CountW = NODE_ADDR_W + 1;
  localparam int unsigned OddW = NODE_ADDR_W + 1;

  typedef enum logic [1:0] {
    NEXT_CHECK,
    NEXT_PASS_B
  } settle_next_e;

  phase_e phase_q;
  settle_next_e settle_next_q;
  logic settle_flushed_q;
  logic [CountW-1:0] pushes_q;
  logic [CountW-1:0] pops_left_q;
  logic [CountW-1:0] parked_count_q;
  logic [CountW-1:0] parked_left_q;
  logic wake_q;
  logic [OddW-1:0] odd_count_q;
  logic peel_ok_q;

  // Pipeline, union unit, queue and defect store
  logic issue_valid;
  logic issue_reads;
  uf_op_t issue_op;
  logic port_free;
  logic direct_valid;
  logic direct_we;
  node_addr_t direct_addr;
  node_word_t direct_wdata;
  logic direct_rsp_valid;
  node_word_t direct_rsp_data;
  logic direct_rsp_uncorrectable;
  logic result_valid;
  uf_op_t result_op;
  node_word_t result_word;
  logic push_valid;
  queue_entry_t push_entry;
  logic fused_valid;
  fused_t fused;
  logic touch_valid;
  node_addr_t touch_addr;
  logic defect_added;
  logic pipe_uncorrectable;
  logic pipe_busy;
  logic [1:0] inflight_push;
  logic [1:0] inflight_fuse;
  logic issue_hold;
  logic pipe_flush;
  logic table_corrected;
  logic table_uncorrectable;
  node_addr_t table_ecc_addr;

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

  logic queue_clear;
  logic [QUEUE_SPACE_W-1:0] push_space;
  logic [QUEUE_SPACE_W-1:0] list_space;
  logic queue_flush;
  logic queue_settled;
  logic list_settled;
  logic pop_valid;
  logic pop_ready;
  queue_entry_t pop_entry;
  logic queue_uncorrectable;
  logic queue_corrected;
  logic park_push;
  logic list_push;
  logic [QUEUE_SPACE_W-1:0] parked_space;
  logic parked_settled;
  logic parked_pop_valid;
  logic parked_pop_ready;
  queue_entry_t parked_pop_entry;
  logic parked_uncorrectable;
  logic parked_corrected;

  logic job_clear;
  logic stream_start;
  logic stream_valid;
  logic stream_ready;
  logic defects_corrected;
  logic defects_uncorrectable;
  node_addr_t stream_node;
  logic stream_end;

  assign job_clear = start_i && (phase_q == PH_IDLE);

  psc_uf_pipe u_pipe (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .flush_i                   (pipe_flush),
      .issue_valid_i             (issue_valid),
      .issue_reads_i             (issue_reads),
      .issue_op_i                (issue_op),
      .port_free_o               (port_free),
      .direct_valid_i            (direct_valid),
      .direct_we_i               (direct_we),
      .direct_addr_i             (direct_addr),
      .direct_wdata_i            (direct_wdata),
      .direct_rsp_valid_o        (direct_rsp_valid),
      .direct_rsp_data_o         (direct_rsp_data),
      .direct_rsp_uncorrectable_o(direct_rsp_uncorrectable),
      .result_valid_o            (result_valid),
      .result_op_o               (result_op),
      .result_word_o             (result_word),
      .push_valid_o              (push_valid),
      .push_entry_o              (push_entry),
      .fused_valid_o             (fused_valid),
      .fused_o                   (fused),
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
      .table_req_o               (table_req_o),
      .table_we_o                (table_we_o),
      .table_addr_o              (table_addr_o),
      .table_wdata_o             (table_wdata_o),
      .table_rdata_i             (table_rdata_i)
  );

  psc_uf_union u_union (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (queue_clear),
      .fused_valid_i    (fused_valid),
      .fused_i          (fused),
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

  // Classified nodes of even clusters without a boundary wait in the parked list
  assign park_push = push_valid && (result_op.kind == UOP_FIND_CLASSIFY) && !push_entry.odd;
  assign list_push = push_valid && !park_push;

  psc_uf_queue u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (queue_clear),
      .push_valid_i   (list_push),
      .push_entry_i   (push_entry),
      .push_space_o   (list_space),
      .flush_i        (queue_flush),
      .settled_o      (list_settled),
      .pop_valid_o    (pop_valid),
      .pop_ready_i    (pop_ready),
      .pop_entry_o    (pop_entry),
      .uncorrectable_o(queue_uncorrectable),
      .corrected_o    (queue_corrected)
  );

  psc_uf_queue u_parked (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (queue_clear),
      .push_valid_i   (park_push),
      .push_entry_i   (push_entry),
      .push_space_o   (parked_space),
      .flush_i        (queue_flush),
      .settled_o      (parked_settled),
      .pop_valid_o    (parked_pop_valid),
      .pop_ready_i    (parked_pop_ready),
      .pop_entry_o    (parked_pop_entry),
      .uncorrectable_o(parked_uncorrectable),
      .corrected_o    (parked_corrected)
  );

  assign push_space = (list_space < parked_space) ? list_space : parked_space;
  assign queue_settled = list_settled && parked_settled;

  psc_uf_defects u_defects (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (job_clear),
      .write_valid_i      (det_valid_i),
      .write_index_i      (det_index_i),
      .write_data_i       (det_data_i),
      .start_i            (stream_start),
      .stream_valid_o     (stream_valid),
      .stream_ready_i     (stream_ready),
      .stream_node_o      (stream_node),
      .stream_end_o       (stream_end),
      .ecc_corrected_o    (defects_corrected),
      .ecc_uncorrectable_o(defects_uncorrectable)
  );

  // Roots found by union finds
  assign found_valid = result_valid && (result_op.kind == UOP_FIND_UNION) && result_word.is_root;
  assign found = '{
          side: result_op.side,
          slot: result_op.slot,
          root: result_op.addr,
          start: result_op.node,
          word: result_word,
          hops: result_op.hops,
          fresh:
          (
          result_op.hops == '0
          ) &&
          is_fresh
          (
              result_word.is_root, result_word.link, result_word.defect, result_word.boundary
          )
      };

  // Follow a parent link; the pipeline points the visited nodes at the root on its own
  logic   hop_valid;
  uf_op_t hop_op;

  always_comb begin
    hop_valid = 1'b0;
    hop_op = result_op;
    if (result_valid && ((result_op.kind == UOP_FIND_CLASSIFY)
        || (result_op.kind == UOP_FIND_UNION)) && !result_word.is_root) begin
      hop_valid   = 1'b1;
      hop_op.addr = result_word.link;
      hop_op.hops = result_op.hops + ((result_op.hops == '1) ? HOPS_W'(0) : HOPS_W'(1));
    end
  end

  // Phase sources: defect stream, pass A pops and the adjacency expansion
  logic   source_valid;
  uf_op_t source_op;
  logic   source_grant;

  // Admit an operation only when its queue entry and fused record will fit
  function automatic logic credit_ok(input uf_op_e kind, input logic push, input logic [1:0] pushes,
                                     input logic [QUEUE_SPACE_W-1:0] space, input logic [1:0] fuses,
                                     input logic [FUSED_SPACE_W-1:0] fused_held);
    logic needs_push;
    logic needs_fuse;
    needs_push = may_push(kind, push);
    needs_fuse = may_fuse(kind);
    return (!needs_push || ((QUEUE_SPACE_W + 1)'(pushes) < (QUEUE_SPACE_W + 1)'(space)))
        && (!needs_fuse || ((FUSED_SPACE_W + 1)'(fuses) + (FUSED_SPACE_W + 1)'(fused_held)
        < (FUSED_SPACE_W + 1)'(FUSED_DEPTH)));
  endfunction

  logic union_ok;
  logic source_ok;
  logic source_reads;
  logic push_room;
  logic growth_phase;

  assign growth_phase = (phase_q == PH_DEFECTS) || (phase_q == PH_SCAN) || (phase_q == PH_SETTLE)
      || (phase_q == PH_PASS_A) || (phase_q == PH_PASS_B);
  // A waiting write-back holds new work back; link hops still go, so it drains between them. The
  // union unit issues finds and link operations only, which push only by their flag and never
  // fuse, so its credit test leaves the kind out of the late issue path.
  assign push_room = (QUEUE_SPACE_W + 1)'(inflight_push) < (QUEUE_SPACE_W + 1)'(push_space);
  assign union_ok = union_op_valid && port_free && !issue_hold && (!union_op.push || push_room);
  assign source_ok = source_valid && ((port_free && !issue_hold) || (source_op.kind == UOP_NOP))
      && credit_ok(
      source_op.kind, source_op.push, inflight_push, push_space, inflight_fuse, fused_count
  );

  // Issue priority: link hops, then the union unit, then the phase source. Hops and union
  // operations always read the table, so only the phase source's kind decides a read.
  assign source_reads = source_ok && (source_op.kind != UOP_NOP);
  assign issue_reads = growth_phase && (hop_valid || union_ok || source_reads);

  always_comb begin
    issue_valid = 1'b0;
    issue_op = source_op;
    union_grant = 1'b0;
    source_grant = 1'b0;
    if (growth_phase) begin
      if (hop_valid) begin
        issue_valid = 1'b1;
        issue_op = hop_op;
      end else if (union_ok) begin
        issue_valid = 1'b1;
        issue_op = union_op;
        union_grant = 1'b1;
      end else if (source_ok) begin
        issue_valid = 1'b1;
        issue_op = source_op;
        source_grant = 1'b1;
      end
    end
  end

  // Adjacency and expansion for the zero-weight scan and pass B
  logic   expand_valid;
  uf_op_t expand_op;
  logic   expand_grant;
  logic   expand_take;
  logic   expand_idle;
  logic   scan_active;

  assign expand_grant = source_grant && ((phase_q == PH_SCAN) || (phase_q == PH_PASS_B));

  psc_uf_expand #(
      .GRAPH    (GRAPH),
      .SEAM_MODE(SEAM_MODE)
  ) u_expand (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (pipe_flush),
      .phase_i      (phase_q),
      .job_i        (job_i),
      .tags_i       (tags_i),
      .erasure_i    (erasure_i),
      .scan_valid_i (scan_valid_i),
      .scan_layer_i (scan_layer_i),
      .scan_ack_o   (scan_ack_o),
      .scan_active_o(scan_active),
      .node_valid_i (pop_valid && (pops_left_q != '0)),
      .node_i       (pop_entry),
      .node_take_o  (expand_take),
      .op_valid_o   (expand_valid),
      .op_o         (expand_op),
      .op_grant_i   (expand_grant),
      .idle_o       (expand_idle)
  );

  // Operation of the phase source
  always_comb begin
    source_valid = 1'b0;
    source_op = '0;
    case (phase_q)
      PH_DEFECTS: begin
        source_valid   = stream_valid && !stream_end;
        source_op.kind = UOP_DEFECT;
        source_op.addr = stream_node;
        source_op.node = stream_node;
      end
      PH_PASS_A: begin
        source_op.kind = UOP_FIND_CLASSIFY;
        if (pops_left_q != '0) begin
          source_valid   = pop_valid;
          source_op.addr = pop_entry.node;
          source_op.node = pop_entry.node;
        end else begin
          source_valid   = parked_pop_valid && (parked_left_q != '0);
          source_op.addr = parked_pop_entry.node;
          source_op.node = parked_pop_entry.node;
        end
      end
      PH_SCAN, PH_PASS_B: begin
        source_valid = expand_valid;
        source_op = expand_op;
      end
      default: source_valid = 1'b0;
    endcase
  end

  // Queue and stream handshakes
  assign parked_pop_ready = (phase_q == PH_PASS_A) && source_grant && (pops_left_q == '0);
  assign pop_ready = ((phase_q == PH_PASS_A) && source_grant && (pops_left_q != '0))
      || ((phase_q == PH_PASS_B) && expand_take);
  assign stream_ready = ((phase_q == PH_DEFECTS) && (source_grant || stream_end))
      || ((phase_q == PH_PEEL) && peel_defect_ready_i);

  // Odd clusters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_count_q <= '0;
    end else if (job_clear) begin
      odd_count_q <= '0;
    end else begin
      odd_count_q <= odd_count_q + OddW'(defect_added)
          + (odd_delta_valid ? OddW'(signed'(odd_delta)) : OddW'(0));
    end
  end

  // Layers that an erased round fills through its zero-weight timelike edges: its own and the two
  // next to it
  logic [MAX_LAYERS-1:0] window_layers;
  logic [MAX_LAYERS-1:0] erased_layers;
  logic [MAX_LAYERS-1:0] full_layers;

  always_comb begin
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      window_layers[l] = LAYER_COUNT_W'(l) < job_i.num_layers;
      erased_layers[l] = tags_i[l].erased && window_layers[l];
    end
    full_layers = (erased_layers | (erased_layers << 1) | (erased_layers >> 1)) & window_layers;
  end

  // Touched list, upset words, clear pass, sweep and scrubber
  logic clear_write;
  logic clear_read;
  node_addr_t clear_addr;
  logic clear_done;
  logic clear_start;
  logic restart_start;
  logic touched_overflow;
  logic scrub_busy;
  logic table_upset;
  logic touched_corrected;
  logic touched_uncorrectable;

  assign table_upset = table_corrected || table_uncorrectable;

  psc_uf_clear u_clear (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_clear_i        (job_clear),
      .touch_valid_i      (touch_valid),
      .touch_addr_i       (touch_addr),
      .upset_valid_i      (table_upset),
      .upset_addr_i       (table_ecc_addr),
      .full_layers_i      (full_layers),
      .phase_i            (phase_q),
      .clear_start_i      (clear_start),
      .restart_start_i    (restart_start),
      .write_valid_o      (clear_write),
      .read_valid_o       (clear_read),
      .write_addr_o       (clear_addr),
      .done_o             (clear_done),
      .overflow_o         (touched_overflow),
      .scrub_busy_o       (scrub_busy),
      .ecc_corrected_o    (touched_corrected),
      .ecc_uncorrectable_o(touched_uncorrectable)
  );

  // Direct table access: peel, clear, sweep and scrub
  always_comb begin
    direct_valid = 1'b0;
    direct_we = 1'b1;
    direct_addr = clear_addr;
    direct_wdata = CLEAN_WORD;
    if (phase_q == PH_PEEL) begin
      direct_valid = peel_req_valid_i && peel_req_ready_o;
      direct_we = peel_req_we_i;
      direct_addr = peel_req_addr_i;
      direct_wdata = peel_req_wdata_i;
    end else if (clear_write || clear_read) begin
      direct_valid = 1'b1;
      direct_we = clear_write;
    end
  end

  assign peel_req_ready_o = (phase_q == PH_PEEL) && !issue_hold;
  assign peel_rsp_valid_o = direct_rsp_valid && (phase_q == PH_PEEL);
  assign peel_rsp_data_o = direct_rsp_data;
  assign peel_rsp_uncorrectable_o = direct_rsp_uncorrectable;
  assign peel_defect_valid_o = (phase_q == PH_PEEL) && stream_valid;
  assign peel_defect_node_o = stream_node;
  assign peel_defect_end_o = stream_end;

  // Uncorrectable words end the decode; register the flag so that the stop fans out from a flop
  logic error_now;
  logic error_q;
  assign error_now = growth_phase && (pipe_uncorrectable || queue_uncorrectable
      || parked_uncorrectable || defects_uncorrectable)
      || ((phase_q == PH_PEEL) && ((direct_rsp_valid && direct_rsp_uncorrectable)
      || (peel_done_i && peel_uncorrectable_i) || defects_uncorrectable));

  // Phase sequencing. A growth step is two passes over the list: pass A reads the parity of every
  // listed node's cluster, pass B grows the odd ones and joins on the fly. Classifying first keeps
  // growth on the clusters as they were at the start of the step although unions change them.
  logic quiet;
  logic stop_now;

  assign quiet = !pipe_busy && union_idle && expand_idle && !hop_valid;

  // Growth ends when no cluster is odd, or when no listed node is left to grow one
  logic growth_done;
  assign growth_done = (odd_count_q == '0)
      || ((pushes_q == '0) && !(wake_q && (parked_count_q != '0)));
  assign stop_now = stop_i && (phase_q != PH_SWEEP) && (phase_q != PH_STOPPED);
  assign pipe_flush = stop_now;
  assign queue_clear = job_clear || stop_now;
  assign queue_flush = (phase_q == PH_SETTLE) && quiet && !settle_flushed_q;
  assign stream_start = !stop_i && (((phase_q == PH_WAIT_ROWS) && rows_done_i)
      || ((phase_q == PH_SETTLE) && quiet && settle_flushed_q && queue_settled
      && (settle_next_q == NEXT_CHECK) && growth_done));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_SWEEP;
      settle_next_q <= NEXT_CHECK;
      settle_flushed_q <= 1'b0;
      pushes_q <= '0;
      pops_left_q <= '0;
      parked_count_q <= '0;
      parked_left_q <= '0;
      wake_q <= 1'b0;
      peel_ok_q <= 1'b0;
    end else if (stop_now) begin
      phase_q   <= PH_STOPPED;
      peel_ok_q <= 1'b0;
    end else begin
      if (list_push) begin
        pushes_q <= pushes_q + 1'b1;
      end
      if (pop_valid && pop_ready) begin
        pops_left_q <= pops_left_q - 1'b1;
      end
      parked_count_q <= parked_count_q + CountW'(park_push)
          - CountW'(parked_pop_valid && parked_pop_ready);
      if (parked_pop_valid && parked_pop_ready) begin
        parked_left_q <= parked_left_q - 1'b1;
      end
      if (wake) begin
        wake_q <= 1'b1;
      end

      case (phase_q)
        PH_SWEEP: begin
          if (clear_done) begin
            phase_q <= PH_IDLE;
          end
        end
        PH_IDLE: begin
          if (start_i) begin
            pushes_q <= '0;
            parked_count_q <= '0;
            wake_q <= 1'b0;
            peel_ok_q <= 1'b0;
            phase_q <= PH_WAIT_ROWS;
          end
        end
        PH_WAIT_ROWS: begin
          if (rows_done_i) begin
            phase_q <= PH_DEFECTS;
          end
        end
        PH_DEFECTS: begin
          if (stream_valid && stream_end) begin
            phase_q <= PH_SCAN;
          end
        end
        PH_SCAN: begin
          if (scan_finished_i && !scan_valid_i && !scan_active && expand_idle) begin
            settle_next_q <= NEXT_CHECK;
            settle_flushed_q <= 1'b0;
            phase_q <= PH_SETTLE;
          end
        end
        PH_SETTLE: begin
          if (quiet && !settle_flushed_q) begin
            settle_flushed_q <= 1'b1;
          end else if (quiet && queue_settled) begin
            pops_left_q <= pushes_q;
            pushes_q <= '0;
            if (settle_next_q == NEXT_PASS_B) begin
              phase_q <= PH_PASS_B;
            end else if (growth_done) begin
              phase_q <= PH_PEEL;
            end else begin
              parked_left_q <= wake_q ? parked_count_q : '0;
              wake_q <= 1'b0;
              phase_q <= PH_PASS_A;
            end
          end
        end
        PH_PASS_A: begin
          if ((pops_left_q == '0) && (parked_left_q == '0)) begin
            settle_next_q <= NEXT_PASS_B;
            settle_flushed_q <= 1'b0;
            phase_q <= PH_SETTLE;
          end
        end
        PH_PASS_B: begin
          if ((pops_left_q == '0) && expand_idle) begin
            settle_next_q <= NEXT_CHECK;
            settle_flushed_q <= 1'b0;
            phase_q <= PH_SETTLE;
          end
        end
        PH_PEEL: begin
          if (peel_done_i && !peel_uncorrectable_i) begin
            peel_ok_q <= 1'b1;
            phase_q   <= PH_CLEAR;
          end
        end
        PH_CLEAR: begin
          if (clear_done) begin
            phase_q <= PH_IDLE;
          end
        end
        PH_STOPPED: begin
          if (restart_i) begin
            phase_q <= PH_CLEAR;
          end
        end
        default: phase_q <= PH_STOPPED;
      endcase
    end
  end

  assign peel_start_o = stream_start && (phase_q == PH_SETTLE) && !stop_i;
  assign peel_abort_o = stop_now;
  assign clear_start = (phase_q == PH_PEEL) && peel_done_i && !peel_uncorrectable_i && !stop_now;
  assign restart_start = (phase_q == PH_STOPPED) && restart_i && !stop_now;
  assign clean_o = (phase_q == PH_IDLE) && !scrub_busy;
  assign peel_ok_o = peel_ok_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else begin
      error_q <= error_now && !stop_i;
    end
  end

  assign error_o   = error_q;
  assign stopped_o = (phase_q == PH_STOPPED);

  // ECC events, in the order of the engine's sources
  assign ecc_corrected_o = {
    touched_corrected, defects_corrected, parked_corrected, queue_corrected, table_corrected
  };
  assign ecc_uncorrectable_o = {
    touched_uncorrectable,
    defects_uncorrectable,
    parked_uncorrectable,
    queue_uncorrectable,
    table_uncorrectable
  };

  // Job fields that only the reader and the peel unit use, and the tag of parked entries
  logic unused_job;
  assign unused_job = ^{job_i.tile, job_i.first_round, parked_pop_entry.odd};

endmodule
