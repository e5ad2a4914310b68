// Tile decoder unit testbench

module tb_tile_decoder;
  import psc_pkg::*;
  import psc_uf_pkg::*;
  import psc_tb_decode_pkg::*;

  localparam realtime ClockPeriod = 2ns;
  localparam int unsigned ReadyWatchdogCycles = 20000;
  localparam int unsigned MaxAttempts = 3;
  localparam int unsigned PerfDefaultLimitCycles = 3000;
  localparam int unsigned RepairLimitCycles = 256;
  localparam int unsigned UpsetNotes = 4;
  localparam int unsigned AbortUpsetEvents = 2 * (UpsetNotes + 1);

  typedef enum int {
    PLAN_NONE,
    PLAN_TABLE,
    PLAN_ROW,
    PLAN_RESET,
    PLAN_ABORT,
    PLAN_SINGLE,
    PLAN_QUEUE_SINGLE,
    PLAN_QUEUE_DOUBLE,
    PLAN_TABLE_CLEAN,
    PLAN_ABORT_UPSET,
    PLAN_TOUCHED,
    PLAN_TOUCHED_DOUBLE,
    PLAN_DET_SINGLE,
    PLAN_DET_DOUBLE
  } plan_e;

  logic clk;
  logic rst_ni;

  // Decoder ports
  logic sched_dec_job_valid;
  logic dec_sched_job_ready;
  dec_job_t sched_dec_job;
  logic sched_dec_abort;
  logic dec_store_req_valid;
  logic store_dec_req_ready;
  row_req_t dec_store_req;
  logic store_dec_rsp_valid;
  row_rsp_t store_dec_rsp;
  logic dec_sched_done_valid;
  logic sched_dec_done_ready;
  dec_done_t dec_sched_done;
  logic dec_commit_valid;
  logic commit_dec_ready;
  commit_rec_t dec_commit;
  logic dec_trace_valid;
  logic trace_dec_ready;
  correction_t dec_trace;
  carry_row_t dec_carry;
  logic dec_seam_xor_valid;
  logic seam_dec_xor_ready;
  seam_xor_t dec_seam_xor;
  logic [DEC_ECC_SOURCES-1:0] dec_ecc_corrected;
  logic [DEC_ECC_SOURCES-1:0] dec_ecc_uncorrectable;
  logic dec_peer_req_valid;
  logic peer_dec_req_ready;
  peer_req_t dec_peer_req;
  logic peer_dec_rsp_valid;
  row_rsp_t peer_dec_rsp;

  // Settings
  string vector_list;
  int unsigned inject_table_windows;
  int unsigned inject_clean_windows;
  int unsigned inject_row_windows;
  int unsigned inject_queue_windows;
  int unsigned inject_queue_double_windows;
  int unsigned inject_single_windows;
  int unsigned reset_mid_windows;
  int unsigned abort_mid_windows;
  int unsigned abort_upset_windows;
  int unsigned inject_touched_windows;
  int unsigned inject_touched_double_windows;
  int unsigned inject_det_single_windows;
  int unsigned inject_det_double_windows;
  int unsigned scrub_upset_words;
  bit perf_mode;
  bit scan_every;
  int unsigned perf_min_windows;
  int unsigned perf_limit;
  int unsigned watchdog_cycles;
  int unsigned stall_percent;
  string require_cover;

  // Vectors and plans
  window_c windows[$];
  window_c current_window;
  string file_names[$];
  int unsigned file_of[$];
  plan_e plans[$];

  // Attempt state shared with the monitor
  longint unsigned cycle;
  bit attempt_active;
  longint unsigned attempt_start;
  longint unsigned attempt_done_seen;
  bit attempt_done;
  dec_done_t attempt_done_record;
  int unsigned attempt_commits;
  commit_rec_t attempt_commit_record;
  seam_xor_t attempt_crossings[$];
  int unsigned attempt_traces[int unsigned];
  carry_row_t attempt_carry_start;
  bit attempt_carry_changed;
  bit attempt_carry_nonzero_change;
  bit done_hold;
  bit scan_pending;
  int unsigned last_attempt_cycles;
  carry_row_t idle_carry;

  // Results
  int unsigned checks;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned skipped;
  int unsigned file_passed[$];
  int unsigned file_failed[$];
  int unsigned file_skipped[$];
  int unsigned perf_z[$];
  int unsigned perf_x[$];
  int unsigned perf_seen[$];
  int unsigned table_landed;
  int unsigned table_uncorrectable;
  int unsigned row_landed;
  int unsigned queue_landed;
  int unsigned queue_double_landed;
  int unsigned resets_mid;
  int unsigned aborts_issued;
  int unsigned aborts_taken;
  int unsigned retries;
  int unsigned cover_count[NUM_COVER];
  int unsigned offset_windows;
  int unsigned high_windows;
  int unsigned merge_windows;
  int unsigned crossing_words;
  int unsigned owner_reads;

  // Node table ECC: reads of upset words seen at the RAM ports, events seen at the outputs
  int unsigned ecc_event_corrected[DEC_ECC_SOURCES];
  int unsigned ecc_event_uncorrectable[DEC_ECC_SOURCES];
  int unsigned ecc_read_corrected[NUM_GRAPHS];
  int unsigned ecc_read_uncorrectable[NUM_GRAPHS];
  int unsigned ecc_both_cycles;
  int unsigned single_windows_run;
  int unsigned single_flips;
  int unsigned single_late_flips;
  int unsigned repairs;
  int unsigned writebacks;
  int unsigned compressions;
  node_addr_t flip_addrs[NUM_GRAPHS][$];
  logic [NUM_GRAPHS-1:0] flip_request;
  logic [NUM_GRAPHS-1:0] late_armed;
  node_addr_t late_address;
  int unsigned late_bit;
  logic [psc_secded_pkg::HAMMING_W-1:0][WORD_W-1:0] check_masks;

  // Restarts: time from the done record of an error or abort to the job ready, the clear pass
  // after each stop, and the attempt that follows
  bit restart_timing;
  dec_status_e restart_status;
  longint unsigned restart_offered;
  int unsigned restart_table_cycles[$];
  int unsigned restart_row_cycles[$];
  int unsigned restart_abort_cycles[$];
  int unsigned restart_engine_cycles[$];
  longint unsigned restart_engine_start;
  bit restart_engine_timing;
  int unsigned clear_short[NUM_GRAPHS];
  int unsigned clear_full[NUM_GRAPHS];
  int unsigned clear_short_cycles[$];
  bit restart_follow;
  int unsigned followups_checked;
  int unsigned followups_ok;
  int unsigned clean_landed;
  int unsigned abort_upset_taken;
  bit attempt_upset_words[NUM_GRAPHS][node_addr_t];

  // Touched-list words and idle node table words upset. A touched-list upset is judged when the
  // clear pass after it ends.
  logic [NUM_GRAPHS-1:0] touched_armed;
  bit touched_double;
  int unsigned touched_landed;
  int unsigned touched_double_landed;
  int unsigned touched_judged;
  int unsigned touched_reset;
  int unsigned touched_expect[NUM_GRAPHS];
  bit touched_overflowed[NUM_GRAPHS];
  int unsigned touched_corrected_base[NUM_GRAPHS];
  int unsigned touched_uncorrectable_base[NUM_GRAPHS];

  // Detector words upset, and reads of upset detector and touched-list words seen at the RAM ports
  logic [NUM_GRAPHS-1:0] det_armed;
  bit det_double;
  bit det_done;
  int unsigned det_single_landed;
  int unsigned det_double_landed;
  int unsigned det_read_corrected[NUM_GRAPHS];
  int unsigned det_read_uncorrectable[NUM_GRAPHS];
  int unsigned touched_read_corrected[NUM_GRAPHS];
  int unsigned touched_read_uncorrectable[NUM_GRAPHS];
  int unsigned unwritten_reads;
  int unsigned scrub_single_ok;
  int unsigned scrub_double_ok;

  // Clock
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  psc_tile_decoder dut (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .sched_dec_job_valid_i (sched_dec_job_valid),
      .sched_dec_job_ready_o (dec_sched_job_ready),
      .sched_dec_job_i       (sched_dec_job),
      .sched_dec_abort_i     (sched_dec_abort),
      .dec_store_req_valid_o (dec_store_req_valid),
      .store_dec_req_ready_i (store_dec_req_ready),
      .dec_store_req_o       (dec_store_req),
      .store_dec_rsp_valid_i (store_dec_rsp_valid),
      .store_dec_rsp_i       (store_dec_rsp),
      .dec_peer_req_valid_o  (dec_peer_req_valid),
      .peer_dec_req_ready_i  (peer_dec_req_ready),
      .dec_peer_req_o        (dec_peer_req),
      .peer_dec_rsp_valid_i  (peer_dec_rsp_valid),
      .peer_dec_rsp_i        (peer_dec_rsp),
      .dec_sched_done_valid_o(dec_sched_done_valid),
      .sched_dec_done_ready_i(sched_dec_done_ready),
      .dec_sched_done_o      (dec_sched_done),
      .dec_commit_valid_o    (dec_commit_valid),
      .commit_dec_ready_i    (commit_dec_ready),
      .dec_commit_o          (dec_commit),
      .dec_trace_valid_o     (dec_trace_valid),
      .trace_dec_ready_i     (trace_dec_ready),
      .dec_trace_o           (dec_trace),
      .dec_carry_o           (dec_carry),
      .dec_seam_xor_valid_o  (dec_seam_xor_valid),
      .seam_dec_xor_ready_i  (seam_dec_xor_ready),
      .dec_seam_xor_o        (dec_seam_xor),
      .dec_ecc_corrected_o   (dec_ecc_corrected),
      .dec_ecc_uncorrectable_o(dec_ecc_uncorrectable)
  );

  psc_row_store_model u_store (
      .clk_i                (clk),
      .rst_ni               (rst_ni),
      .dec_store_req_valid_i(dec_store_req_valid),
      .store_dec_req_ready_o(store_dec_req_ready),
      .dec_store_req_i      (dec_store_req),
      .store_dec_rsp_valid_o(store_dec_rsp_valid),
      .store_dec_rsp_o      (store_dec_rsp)
  );

  // Answer reads of the seam owner's word 15 from the window's vectors, after 1 to 4 cycles
  initial begin
    owner_reads = 0;
  end

  always @(posedge clk or negedge rst_ni) begin
    static int unsigned wait_cycles = 0;
    static bit answer_pending = 1'b0;
    static row_rsp_t answer;
    int unsigned layer;
    if (!rst_ni) begin
      peer_dec_req_ready <= 1'b0;
      peer_dec_rsp_valid <= 1'b0;
      peer_dec_rsp <= '0;
      answer_pending = 1'b0;
    end else begin
      if (dec_peer_req_valid === 1'b1 && peer_dec_req_ready) begin
        owner_reads++;
        layer = int'(SLOT_W'(dec_peer_req.slot - current_window.first_round[SLOT_W-1:0]));
        answer = '{uncorrectable: 1'b0, data: '0};
        if (answer_pending) begin
          fail("owner word read while one is outstanding");
        end else if (!current_window.owner_seam.exists(layer)) begin
          fail($sformatf("%s: owner word read of slot %0d, layer %0d, which is no split round of a partner",
                         current_window.name(), dec_peer_req.slot, layer));
        end else begin
          if (dec_peer_req.tile !== current_window.owner_tile[layer]) begin
            fail($sformatf("%s: owner word read of tile %0d, expected %0d", current_window.name(),
                           dec_peer_req.tile, current_window.owner_tile[layer]));
          end
          answer.data = current_window.owner_seam[layer];
        end
        answer_pending = 1'b1;
        wait_cycles = $urandom_range(3);
      end
      if (answer_pending && wait_cycles == 0) begin
        peer_dec_rsp_valid <= 1'b1;
        peer_dec_rsp <= answer;
        answer_pending = 1'b0;
      end else begin
        peer_dec_rsp_valid <= 1'b0;
        peer_dec_rsp <= row_rsp_t'({1'b0, WORD_W'($urandom)});
        if (answer_pending) begin
          wait_cycles--;
        end
      end
      peer_dec_req_ready <= ($urandom_range(99) >= stall_percent);
    end
  end

  function automatic void fail(input string text);
    errors++;
    $display("ERROR: %0t: %s", $time, text);
  endfunction

  // A code word with correct check bits
  function automatic bit clean_code(input logic [CODE_W-1:0] code);
    logic [psc_secded_pkg::HAMMING_W-1:0] hamming;
    if ($isunknown(code)) begin
      return 1'b0;
    end
    for (int unsigned k = 0; k < psc_secded_pkg::HAMMING_W; k++) begin
      hamming[k] = ^(code[WORD_W-1:0] & check_masks[k]);
    end
    return code[CODE_W-2:WORD_W] == hamming && code[CODE_W-1] == ^code[CODE_W-2:0];
  endfunction

  // Bits upset in a SECDED code word of data_width data bits, for one or two flips: 0 for a clean
  // word, 1 for odd overall parity, 2 for even parity with a nonzero syndrome
  function automatic int unsigned upset_bits(input logic [63:0] code, input int unsigned data_width);
    int unsigned hamming_width;
    int unsigned code_width;
    logic [63:0] data_mask;
    bit syndrome_zero;
    hamming_width = psc_secded_pkg::hamming_width(data_width);
    code_width = data_width + hamming_width + 1;
    data_mask = (64'd1 << data_width) - 1;
    syndrome_zero = 1'b1;
    for (int unsigned k = 0; k < hamming_width; k++) begin
      if ((^(code & 64'(psc_secded_pkg::check_mask(k)) & data_mask)) != code[data_width+k]) begin
        syndrome_zero = 1'b0;
      end
    end
    if (^(code & ((64'd1 << code_width) - 1))) begin
      return 1;
    end
    return syndrome_zero ? 0 : 2;
  endfunction

  // Upset node table words and watch each table port, after the taps' flips of the same edge. A
  // word with one flipped bit has odd overall parity, one with two flipped bits even parity.
  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_ecc_watch
    longint unsigned repair_due[node_addr_t];
    bit touched_in_clear;
    bit touched_swept;
    int unsigned touched_settle;

    always @(negedge clk) begin
      logic [CODE_W-1:0] stored;
      logic [DET_CODE_W-1:0] det_stored;
      logic [TOUCHED_CODE_W-1:0] touched_stored;
      node_word_t stored_word;
      node_addr_t address;
      int unsigned touched_entry;
      int unsigned touched_bit;
      int unsigned touched_second;
      int unsigned det_words[$];
      int unsigned det_index;
      int unsigned det_bit;
      int unsigned det_second;
      int unsigned kind;
      #(ClockPeriod / 8);
      if (rst_ni) begin
        // Flip one bit of each listed word before the engine reads it
        if (flip_request[g]) begin
          flip_request[g] = 1'b0;
          foreach (flip_addrs[g][i]) begin
            dut.u_engine.g_graph[g].u_table.g_model.flip_bit(flip_addrs[g][i], 6'($urandom_range(CODE_W - 1)));
            single_flips++;
          end
        end

        // Flip one bit of the armed word once it holds a defect, outside a write of it
        if (late_armed[g]) begin
          stored = dut.u_engine.g_graph[g].u_table.g_model.peek(late_address);
          stored_word = node_word_t'(stored[WORD_W-1:0]);
          if (clean_code(stored) && stored_word.defect &&
              !(dut.u_engine.g_graph[g].u_table.req_i && dut.u_engine.g_graph[g].u_table.we_i &&
                dut.u_engine.g_graph[g].u_table.addr_i == late_address)) begin
            dut.u_engine.g_graph[g].u_table.g_model.flip_bit(late_address, 6'(late_bit));
            late_armed[g] = 1'b0;
            single_late_flips++;
            repair_due.delete(late_address);
          end
        end

        // Flip one or two bits of the word of one touched-list entry once peeling has started, when
        // the list is complete. The clear pass corrects one flip and sweeps the table for two, or
        // sweeps without reading the list when it overflowed.
        if (touched_armed[g] && dut.u_engine.g_graph[g].u_graph.phase_q == PH_PEEL &&
            dut.u_engine.g_graph[g].u_graph.u_clear.count_q != '0) begin
          touched_entry = $urandom_range(int'(dut.u_engine.g_graph[g].u_graph.u_clear.count_q) - 1);
          touched_bit = $urandom_range(TOUCHED_CODE_W - 1);
          touched_second = (touched_bit + 1 + $urandom_range(TOUCHED_CODE_W - 2)) % TOUCHED_CODE_W;
          dut.u_engine.g_graph[g].u_graph.u_clear.u_touched.g_model.flip_bit(
              TOUCHED_WORD_ADDR_W'(touched_entry / 2), 5'(touched_bit));
          if (touched_double) begin
            dut.u_engine.g_graph[g].u_graph.u_clear.u_touched.g_model.flip_bit(
                TOUCHED_WORD_ADDR_W'(touched_entry / 2), 5'(touched_second));
            touched_double_landed++;
          end else begin
            touched_landed++;
          end
          touched_armed[g] = 1'b0;
          touched_expect[g] = touched_double ? 2 : 1;
          touched_overflowed[g] = dut.u_engine.g_graph[g].u_graph.u_clear.overflow_q;
          touched_corrected_base[g] = ecc_event_corrected[ECC_SOURCE_TOUCHED+g];
          touched_uncorrectable_base[g] = ecc_event_uncorrectable[ECC_SOURCE_TOUCHED+g];
          touched_in_clear = 1'b0;
          touched_swept = 1'b0;
          touched_settle = 0;
          $display("%0t: flipped bit %0d%s of the word of touched-list entry %0d of %0d in graph %0d", $time,
                   touched_bit, touched_double ? $sformatf(" and %0d", touched_second) : "", touched_entry,
                   dut.u_engine.g_graph[g].u_graph.u_clear.count_q, g);
        end

        // Judge the touched-list upset a few cycles after its clear pass, once its events are counted
        if (touched_expect[g] != 0) begin
          if (dut.u_engine.g_graph[g].u_graph.phase_q == PH_CLEAR) begin
            touched_in_clear = 1'b1;
            touched_swept |= dut.u_engine.g_graph[g].u_graph.u_clear.sweep_q;
          end else if (touched_in_clear) begin
            touched_settle++;
          end
          if (touched_settle == 4) begin
            check(ecc_event_corrected[ECC_SOURCE_TOUCHED+g] - touched_corrected_base[g]
                  == ((touched_overflowed[g] || touched_expect[g] == 2) ? 0 : 1)
                  && ecc_event_uncorrectable[ECC_SOURCE_TOUCHED+g] - touched_uncorrectable_base[g]
                  == ((!touched_overflowed[g] && touched_expect[g] == 2) ? 1 : 0)
                  && touched_swept == (touched_overflowed[g] || touched_expect[g] == 2),
                  $sformatf("graph %0d: %0d-bit touched-list upset, list overflow %b: %0d corrected and %0d uncorrectable events, sweep %b",
                            g, touched_expect[g], touched_overflowed[g],
                            ecc_event_corrected[ECC_SOURCE_TOUCHED+g] - touched_corrected_base[g],
                            ecc_event_uncorrectable[ECC_SOURCE_TOUCHED+g] - touched_uncorrectable_base[g],
                            touched_swept));
            touched_expect[g] = 0;
            touched_judged++;
          end
        end

        // Flip one or two bits of one nonzero detector word once the rows are in, before the
        // stream reads it
        if (det_armed[g] && dut.u_engine.g_graph[g].u_graph.phase_q == PH_DEFECTS) begin
          det_armed[g] = 1'b0;
          det_words.delete();
          for (int unsigned i = 0; i < DET_ENTRIES; i++) begin
            if (dut.u_engine.g_graph[g].u_graph.u_defects.nonzero_q[i]) begin
              det_words.push_back(i);
            end
          end
          if (det_words.size() == 0) begin
            $display("%0t: NOTE: graph %0d holds no nonzero detector word to upset", $time, g);
          end else begin
            det_index = det_words[$urandom_range(det_words.size() - 1)];
            det_bit = $urandom_range(DET_CODE_W - 1);
            det_second = (det_bit + 1 + $urandom_range(DET_CODE_W - 2)) % DET_CODE_W;
            dut.u_engine.g_graph[g].u_graph.u_defects.u_words.g_model.flip_bit(DET_INDEX_W'(det_index),
                                                                               6'(det_bit));
            if (det_double) begin
              dut.u_engine.g_graph[g].u_graph.u_defects.u_words.g_model.flip_bit(DET_INDEX_W'(det_index),
                                                                                 6'(det_second));
              det_double_landed++;
            end else begin
              det_single_landed++;
            end
            det_done = 1'b1;
            $display("%0t: flipped bit %0d%s of detector word %0d of graph %0d", $time, det_bit,
                     det_double ? $sformatf(" and %0d", det_second) : "", det_index, g);
          end
        end

        // Count the reads of upset detector and touched-list words
        if (dut.u_engine.g_graph[g].u_graph.u_defects.u_words.req_i
            && !dut.u_engine.g_graph[g].u_graph.u_defects.u_words.we_i) begin
          det_stored = dut.u_engine.g_graph[g].u_graph.u_defects.u_words.g_model.peek(
              dut.u_engine.g_graph[g].u_graph.u_defects.u_words.addr_i);
          if ($isunknown(det_stored)) begin
            unwritten_reads++;
          end else begin
            kind = upset_bits(64'(det_stored), WORD_W);
            det_read_corrected[g] += 32'(kind == 1);
            det_read_uncorrectable[g] += 32'(kind == 2);
          end
        end
        if (dut.u_engine.g_graph[g].u_graph.u_clear.u_touched.req_i
            && !dut.u_engine.g_graph[g].u_graph.u_clear.u_touched.we_i) begin
          touched_stored = dut.u_engine.g_graph[g].u_graph.u_clear.u_touched.g_model.peek(
              dut.u_engine.g_graph[g].u_graph.u_clear.u_touched.addr_i);
          if ($isunknown(touched_stored)) begin
            unwritten_reads++;
          end else begin
            kind = upset_bits(64'(touched_stored), TOUCHED_DATA_W);
            touched_read_corrected[g] += 32'(kind == 1);
            touched_read_uncorrectable[g] += 32'(kind == 2);
          end
        end

        // Count the reads of upset words and expect a corrected word to be repaired. Note each word
        // read upset in the attempt, but for a read that a stop in the same cycle flushes before
        // its check.
        if (dut.u_engine.g_graph[g].u_table.req_i && !dut.u_engine.g_graph[g].u_table.we_i) begin
          address = dut.u_engine.g_graph[g].u_table.addr_i;
          stored = dut.u_engine.g_graph[g].u_table.g_model.peek(address);
          if (!clean_code(stored) && dut.u_engine.stop !== 1'b1) begin
            attempt_upset_words[g][address] = 1'b1;
          end
          if (!clean_code(stored)) begin
            if (^stored) begin
              ecc_read_corrected[g]++;
              if (!repair_due.exists(address)) begin
                repair_due[address] = cycle + 64'(RepairLimitCycles);
              end
            end else begin
              ecc_read_uncorrectable[g]++;
            end
          end
        end
        if (dut.u_engine.g_graph[g].u_graph.u_pipe.side_write_now) begin
          if (dut.u_engine.g_graph[g].u_graph.u_pipe.out_repair_q) begin
            writebacks++;
          end else begin
            compressions++;
          end
        end

        // A stop drops the write-backs, and the clear pass after it may sweep the whole table
        if (dut.u_engine.stop === 1'b1) begin
          foreach (repair_due[a]) begin
            repair_due[a] += 64'(NODE_COUNT);
          end
        end

        // Read each waiting word again
        foreach (repair_due[a]) begin
          stored = dut.u_engine.g_graph[g].u_table.g_model.peek(a);
          if (clean_code(stored)) begin
            repairs++;
            repair_due.delete(a);
          end else if (cycle > repair_due[a]) begin
            fail($sformatf("graph %0d: corrected word %03h still holds code %h %0d cycles after its read", g, a,
                           stored, RepairLimitCycles));
            repair_due.delete(a);
          end
        end
      end else begin
        repair_due.delete();

        // A reset before the clear pass has read the upset word leaves nothing to judge
        if (touched_expect[g] != 0) begin
          $display("%0t: NOTE: reset of graph %0d before the clear pass judged its touched-list upset", $time,
                   g);
          touched_expect[g] = 0;
          touched_reset++;
        end
      end
    end
  end

  // Upset two bits of a node table word
  function automatic void flip_two(input int unsigned g, input node_addr_t address, input int unsigned bit_first,
                                   input int unsigned bit_second);
    if (g == 0) begin
      dut.u_engine.g_graph[0].u_table.g_model.flip_bit(address, 6'(bit_first));
      dut.u_engine.g_graph[0].u_table.g_model.flip_bit(address, 6'(bit_second));
    end else begin
      dut.u_engine.g_graph[1].u_table.g_model.flip_bit(address, 6'(bit_first));
      dut.u_engine.g_graph[1].u_table.g_model.flip_bit(address, 6'(bit_second));
    end
  endfunction

  // Node table access of one graph for the scrub checks
  function automatic node_addr_t scrub_next(input int unsigned g);
    return (g == 0) ? dut.u_engine.g_graph[0].u_graph.u_clear.scrub_addr_q
        : dut.u_engine.g_graph[1].u_graph.u_clear.scrub_addr_q;
  endfunction

  function automatic logic [CODE_W-1:0] table_peek(input int unsigned g, input node_addr_t address);
    return (g == 0) ? dut.u_engine.g_graph[0].u_table.g_model.peek(address)
        : dut.u_engine.g_graph[1].u_table.g_model.peek(address);
  endfunction

  // Upset one or two bits of an idle node table word a few words ahead of the scrubber, wait for
  // its scrub read and check the event and the rewritten clean word
  task automatic scrub_upset(input int unsigned g, input bit double_flip);
    node_addr_t address;
    int unsigned bit_first;
    int unsigned bit_second;
    int unsigned corrected_start;
    int unsigned uncorrectable_start;
    int unsigned waited;
    logic [CODE_W-1:0] stored;

    // Wait for the end of a sweep after a reset
    waited = 0;
    while (dec_sched_job_ready !== 1'b1 && waited < ReadyWatchdogCycles) begin
      @(posedge clk);
      waited++;
    end
    check(dec_sched_job_ready === 1'b1, $sformatf("idle graph %0d: decoder not ready within %0d cycles", g,
                                                  ReadyWatchdogCycles));
    @(negedge clk);
    #(ClockPeriod / 8);
    address = scrub_next(g) + NODE_ADDR_W'(2);
    bit_first = $urandom_range(CODE_W - 1);
    bit_second = (bit_first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
    corrected_start = ecc_event_corrected[ECC_SOURCE_TABLE+g];
    uncorrectable_start = ecc_event_uncorrectable[ECC_SOURCE_TABLE+g];
    if (double_flip) begin
      flip_two(g, address, bit_first, bit_second);
    end else if (g == 0) begin
      dut.u_engine.g_graph[0].u_table.g_model.flip_bit(address, 6'(bit_first));
    end else begin
      dut.u_engine.g_graph[1].u_table.g_model.flip_bit(address, 6'(bit_first));
    end
    $display("%0t: idle graph %0d: flipped bit %0d%s of word %03h", $time, g, bit_first,
             double_flip ? $sformatf(" and %0d", bit_second) : "", address);
    waited = 0;
    while (ecc_event_corrected[ECC_SOURCE_TABLE+g] == corrected_start
           && ecc_event_uncorrectable[ECC_SOURCE_TABLE+g] == uncorrectable_start
           && waited < 8 * (TABLE_SCRUB_INTERVAL + 4)) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    stored = table_peek(g, address);
    $display("%0t: idle graph %0d: word %03h scrubbed after %0d cycles, events %0d corrected %0d uncorrectable, code %h",
             $time, g, address, waited, ecc_event_corrected[ECC_SOURCE_TABLE+g] - corrected_start,
             ecc_event_uncorrectable[ECC_SOURCE_TABLE+g] - uncorrectable_start, stored);
    check(ecc_event_corrected[ECC_SOURCE_TABLE+g] - corrected_start == (double_flip ? 0 : 1)
          && ecc_event_uncorrectable[ECC_SOURCE_TABLE+g] - uncorrectable_start == (double_flip ? 1 : 0),
          $sformatf("idle graph %0d: %s upset of word %03h gave %0d corrected and %0d uncorrectable events", g,
                    double_flip ? "double" : "single", address,
                    ecc_event_corrected[ECC_SOURCE_TABLE+g] - corrected_start,
                    ecc_event_uncorrectable[ECC_SOURCE_TABLE+g] - uncorrectable_start));
    check(clean_code(stored) && node_word_t'(stored[WORD_W-1:0]) == CLEAN_WORD,
          $sformatf("idle graph %0d: word %03h holds code %h after its scrub", g, address, stored));
    if (clean_code(stored) && node_word_t'(stored[WORD_W-1:0]) == CLEAN_WORD) begin
      if (double_flip) begin
        scrub_double_ok++;
      end else begin
        scrub_single_ok++;
      end
    end
  endtask

  // Defect words of a window past layer 0, where no carry bit can cancel the defect, as graph and
  // address pairs
  function automatic void late_defects(input window_c w, output int unsigned graphs[$],
                                       output node_addr_t addresses[$]);
    node_addr_t list[$];
    node_t node;
    graphs.delete();
    addresses.delete();
    for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
      w.defects(g, list);
      foreach (list[i]) begin
        node = node_t'(list[i]);
        if (node.layer != '0) begin
          graphs.push_back(g);
          addresses.push_back(list[i]);
        end
      end
    end
  endfunction

  function automatic void check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      fail(text);
    end
  endfunction

  // Check that the clear pass after a stop sweeps the whole table only where the touched list or
  // the upset notes overflowed, and count its cycles
  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_clear_watch
    phase_e phase_seen;
    bit restart_clear;
    int unsigned clear_cycles;

    always @(negedge clk) begin
      phase_e phase_now;
      if (!rst_ni) begin
        phase_seen = PH_SWEEP;
        restart_clear = 1'b0;
      end else begin
        phase_now = dut.u_engine.g_graph[g].u_graph.phase_q;
        if (phase_seen == PH_STOPPED && phase_now == PH_CLEAR) begin
          restart_clear = 1'b1;
          clear_cycles = 0;
          if (dut.u_engine.g_graph[g].u_graph.u_clear.sweep_q) begin
            clear_full[g]++;
          end else begin
            clear_short[g]++;
          end
          check(dut.u_engine.g_graph[g].u_graph.u_clear.sweep_q ===
                (dut.u_engine.g_graph[g].u_graph.u_clear.overflow_q
                 || (attempt_upset_words[g].size() > UpsetNotes)),
                $sformatf("graph %0d: clear after a stop %s, touched list overflow %b, %0d upset words read", g,
                          dut.u_engine.g_graph[g].u_graph.u_clear.sweep_q ? "sweeps the table" : "takes the list",
                          dut.u_engine.g_graph[g].u_graph.u_clear.overflow_q, attempt_upset_words[g].size()));
        end
        if (restart_clear) begin
          if (phase_now == PH_CLEAR) begin
            clear_cycles++;
          end else begin
            restart_clear = 1'b0;
            if (!dut.u_engine.g_graph[g].u_graph.u_clear.sweep_q) begin
              clear_short_cycles.push_back(clear_cycles);
            end
          end
        end
        phase_seen = phase_now;
      end
    end
  end

  function automatic bit random_percent(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Watch the output ports and drive the ready inputs
  always @(posedge clk) begin
    int unsigned key;
    cycle = cycle + 1;
    if (!rst_ni) begin
      if (dec_sched_job_ready !== 1'b0 || dec_store_req_valid !== 1'b0 ||
          dec_sched_done_valid !== 1'b0 || dec_commit_valid !== 1'b0 || dec_trace_valid !== 1'b0 ||
          dec_seam_xor_valid !== 1'b0) begin
        fail($sformatf("in reset: job ready %b, store valid %b, done valid %b, commit valid %b, trace valid %b, crossing valid %b",
                       dec_sched_job_ready, dec_store_req_valid, dec_sched_done_valid, dec_commit_valid,
                       dec_trace_valid, dec_seam_xor_valid));
      end
      sched_dec_done_ready <= 1'b0;
      commit_dec_ready <= 1'b0;
      trace_dec_ready <= 1'b0;
      seam_dec_xor_ready <= 1'b0;
    end else begin
      if ($isunknown({dec_sched_job_ready, dec_store_req_valid, dec_sched_done_valid, dec_commit_valid,
                      dec_trace_valid, dec_seam_xor_valid, dec_ecc_corrected, dec_ecc_uncorrectable})) begin
        fail("unknown value on a valid, ready or event output");
      end

      // Count the ECC events of every source
      for (int unsigned e = 0; e < DEC_ECC_SOURCES; e++) begin
        ecc_event_corrected[e] += 32'(dec_ecc_corrected[e] === 1'b1);
        ecc_event_uncorrectable[e] += 32'(dec_ecc_uncorrectable[e] === 1'b1);
      end
      if (dec_ecc_corrected[ECC_SOURCE_TABLE+:NUM_GRAPHS] === '1) begin
        ecc_both_cycles++;
      end

      // Collect the crossings, which all come before the commit record
      if (dec_seam_xor_valid === 1'b1 && seam_dec_xor_ready) begin
        if (!attempt_active) begin
          fail("crossing outside a decode");
        end else if (attempt_commits != 0) begin
          fail("crossing after the commit record");
        end
        attempt_crossings.push_back(dec_seam_xor);
      end

      // Collect corrections of the attempt
      if (dec_trace_valid === 1'b1 && trace_dec_ready) begin
        key = correction_key(32'(dec_trace.graph), 32'(dec_trace.node), 32'(dec_trace.edge_idx));
        if (!attempt_active) begin
          fail($sformatf("correction %s outside a decode", correction_text(key)));
        end else if ($isunknown(dec_trace)) begin
          fail($sformatf("correction with unknown bits %h", dec_trace));
        end else if (attempt_traces.exists(key)) begin
          fail($sformatf("correction %s sent twice in one decode", correction_text(key)));
        end else begin
          attempt_traces[key] = 1;
        end
      end

      // Take the commit record
      if (dec_commit_valid === 1'b1 && commit_dec_ready) begin
        if (!attempt_active) begin
          fail("commit record outside a decode");
        end
        attempt_commits++;
        attempt_commit_record = dec_commit;
      end

      // Take the done record, which ends the attempt
      if (attempt_active && dec_sched_done_valid === 1'b1 && attempt_done_seen == 0) begin
        attempt_done_seen = cycle - attempt_start;
      end
      if (dec_sched_done_valid === 1'b1 && sched_dec_done_ready) begin
        if (!attempt_active) begin
          fail("done record outside a decode");
        end
        attempt_done_record = dec_sched_done;
        attempt_done = 1'b1;
        attempt_active = 1'b0;
      end

      // Time each restart from the offer of a done record that is not DEC_OK to the job ready, and
      // to the engine's ready, which no stall of the done record delays
      if (restart_timing) begin
        if (dec_sched_job_ready === 1'b1) begin
          restart_timing = 1'b0;
          case (restart_status)
            DEC_TABLE_UNCORRECTABLE: restart_table_cycles.push_back(32'(cycle - restart_offered));
            DEC_ROW_UNCORRECTABLE: restart_row_cycles.push_back(32'(cycle - restart_offered));
            default: restart_abort_cycles.push_back(32'(cycle - restart_offered));
          endcase
        end
      end else if (dec_sched_done_valid === 1'b1 && dec_sched_done.status != DEC_OK) begin
        restart_timing = 1'b1;
        restart_status = dec_sched_done.status;
        restart_offered = cycle;
      end
      if (restart_engine_timing) begin
        if (dut.engine_ready === 1'b1) begin
          restart_engine_timing = 1'b0;
          restart_engine_cycles.push_back(32'(cycle - restart_engine_start));
        end
      end else if (dut.status_valid === 1'b1 && dut.status != DEC_OK) begin
        restart_engine_timing = 1'b1;
        restart_engine_start = cycle;
      end

      // Follow the carry row
      if (attempt_active) begin
        if (dec_carry !== attempt_carry_start) begin
          attempt_carry_changed = 1'b1;
          if (dec_carry !== '0) begin
            attempt_carry_nonzero_change = 1'b1;
          end
        end
      end else if (!attempt_done && dec_carry !== idle_carry) begin
        fail("carry row changed while no decode ran");
        idle_carry = dec_carry;
      end

      sched_dec_done_ready <= !done_hold && !random_percent(stall_percent);
      commit_dec_ready <= !random_percent(stall_percent);
      trace_dec_ready <= !random_percent(stall_percent);
      seam_dec_xor_ready <= !random_percent(stall_percent);
    end
  end

  // Hold the inputs of a reset and wait until it ends
  task automatic apply_reset(input int unsigned reset_cycles);
    @(posedge clk);
    #(ClockPeriod / 4);
    rst_ni = 1'b0;
    sched_dec_abort = 1'b0;
    attempt_active = 1'b0;
    restart_timing = 1'b0;
    restart_engine_timing = 1'b0;
    restart_follow = 1'b0;
    idle_carry = '0;
    psc_tb_decode_pkg::inject_armed = 1'b0;
    u_store.corrupt_read(0);
    repeat (reset_cycles) @(posedge clk);
    #(ClockPeriod / 4);
    rst_ni = 1'b1;
    @(posedge clk);
    check(dec_carry === '0, $sformatf("carry row after reset is %h, expected zero", dec_carry));
    idle_carry = dec_carry;
    scan_pending = 1'b1;
  endtask

  // Offer a window to the decoder; returns 0 when the ready never came
  task automatic dispatch(input window_c w, output bit taken);
    int unsigned waited;
    sched_dec_job <= w.job();
    sched_dec_job_valid <= 1'b1;
    waited = 0;
    taken = 1'b0;
    while (waited < ReadyWatchdogCycles) begin
      @(posedge clk);
      if (rst_ni && sched_dec_job_valid && dec_sched_job_ready === 1'b1) begin
        taken = 1'b1;
        break;
      end
      waited++;
    end

    // Open the attempt at the handshake edge
    sched_dec_job_valid <= 1'b0;
    sched_dec_job <= dec_job_t'($urandom);
    attempt_active = taken;
    attempt_start = cycle;
    attempt_done_seen = 0;
    attempt_done = 1'b0;
    attempt_commits = 0;
    attempt_crossings.delete();
    attempt_traces.delete();
    attempt_carry_start = dec_carry;
    attempt_carry_changed = 1'b0;
    attempt_carry_nonzero_change = 1'b0;

    // Check that the sweep or the clear pass left one clean code word everywhere
    if (taken && (scan_pending || scan_every)) begin
      scan_pending = 1'b0;
      psc_tb_decode_pkg::scan_bad = 0;
      psc_tb_decode_pkg::scan_mixed = 0;
      psc_tb_decode_pkg::scan_words = 0;
      psc_tb_decode_pkg::scan_id++;
      @(negedge clk);
      #(ClockPeriod / 8);
      check(psc_tb_decode_pkg::scan_words == NODE_COUNT * psc_tb_decode_pkg::tap_count &&
            psc_tb_decode_pkg::tap_count > 0,
            $sformatf("node table scan read %0d words of %0d tables", psc_tb_decode_pkg::scan_words,
                      psc_tb_decode_pkg::tap_count));
      check(psc_tb_decode_pkg::scan_bad == 0,
            $sformatf("%s: %0d node table words hold no clean code word when the job is taken", w.name(),
                      psc_tb_decode_pkg::scan_bad));
      check(psc_tb_decode_pkg::scan_mixed == 0,
            $sformatf("%s: %0d node table words differ from word 0 of their table when the job is taken",
                      w.name(), psc_tb_decode_pkg::scan_mixed));
    end
  endtask

  // Compare a finished DEC_OK attempt with the window's expected values
  task automatic compare_window(input window_c w);
    logic [SEAM_DEFECT_W-1:0] crossings[int unsigned];
    int unsigned crossing_key;
    commit_rec_t expected_commit = '0;
    logic [NUM_GRAPHS-1:0] high;
    logic [NUM_GRAPHS-1:0] high_late;
    carry_row_t expected_carry;
    int unsigned missing;
    int unsigned extra;

    // Commit record
    expected_commit.tile = w.tile;
    expected_commit.first_round = w.first_round;
    expected_commit.commit_layers = LAYER_COUNT_W'(w.commit_layers);
    expected_commit.final_window = w.final_window;
    expected_commit.cut_parity = w.expect_cut;
    expected_commit.offset_parity = w.expect_offset();
    w.expect_high(w.expect_merge.segment_valid, int'(w.expect_merge.segment_layer), high, high_late);
    expected_commit.cut_high = high;
    expected_commit.cut_high_late = high_late;
    if (w.expect_merge_seen) begin
      check(w.expect_merge.offset_parity == expected_commit.offset_parity,
            $sformatf("%s: vector offset parity %b, the corrections give %b", w.name(),
                      w.expect_merge.offset_parity, expected_commit.offset_parity));
      check(w.expect_merge.cut_high == high && w.expect_merge.cut_high_late == high_late,
            $sformatf("%s: vector high cut parities %b late %b, the corrections give %b late %b",
                      w.name(), w.expect_merge.cut_high, w.expect_merge.cut_high_late, high,
                      high_late));
      expected_commit.segment_valid = w.expect_merge.segment_valid;
      expected_commit.segment_layer = w.expect_merge.segment_layer;
      expected_commit.cut_parity_late = w.expect_merge.cut_parity_late;
      expected_commit.facing_parity = w.expect_merge.facing_parity;
      expected_commit.offset_parity = w.expect_merge.offset_parity;
      expected_commit.cut_high = w.expect_merge.cut_high;
      expected_commit.cut_high_late = w.expect_merge.cut_high_late;
      merge_windows++;
    end else begin
      check(!w.has_merge(), $sformatf("%s: merged layers, but the vectors hold no merge fields",
                                      w.name()));
    end
    if (expected_commit.offset_parity != '0) begin
      offset_windows++;
    end
    if ({expected_commit.cut_high, expected_commit.cut_high_late} != '0) begin
      high_windows++;
    end

    // Crossings, XORed by merge slot and round slot
    crossings.delete();
    foreach (attempt_crossings[i]) begin
      crossing_key = 32'({attempt_crossings[i].merge_slot, attempt_crossings[i].round_slot});
      if (!crossings.exists(crossing_key)) begin
        crossings[crossing_key] = '0;
      end
      crossings[crossing_key] ^= attempt_crossings[i].defects;
    end
    foreach (w.expect_xor[k]) begin
      if (w.expect_xor[k] != '0) begin
        crossing_words++;
        check(crossings.exists(k) && (crossings[k] == w.expect_xor[k]),
              $sformatf("%s: crossings of slot %0d round %0d: %h, expected %h", w.name(), k / RING_SLOTS,
                        k % RING_SLOTS, crossings.exists(k) ? crossings[k] : '0, w.expect_xor[k]));
      end
    end
    foreach (crossings[k]) begin
      check(crossings[k] == '0 || (w.expect_xor.exists(k) && w.expect_xor[k] != '0),
            $sformatf("%s: crossings of slot %0d round %0d: %h, none expected", w.name(), k / RING_SLOTS,
                      k % RING_SLOTS, crossings[k]));
    end
    check(attempt_commits == 1, $sformatf("%s: %0d commit records, expected 1", w.name(), attempt_commits));
    if (attempt_commits > 0) begin
      check(attempt_commit_record === expected_commit,
            $sformatf("%s: commit record %p, expected %p", w.name(), attempt_commit_record,
                      expected_commit));
    end

    // Carry row for the next window
    for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
      expected_carry[g] = w.expect_carry[g];
    end
    check(dec_carry === expected_carry,
          $sformatf("%s: carry row z %h x %h, expected z %h x %h", w.name(), dec_carry[0], dec_carry[1],
                    expected_carry[0], expected_carry[1]));

    // Correction sets
    missing = 0;
    extra = 0;
    foreach (w.expect_corr[key]) begin
      if (!attempt_traces.exists(key)) begin
        $display("  missing correction %s", correction_text(key));
        missing++;
      end
    end
    foreach (attempt_traces[key]) begin
      if (!w.expect_corr.exists(key)) begin
        $display("  extra correction %s", correction_text(key));
        extra++;
      end
    end
    check(missing == 0 && extra == 0,
          $sformatf("%s: %0d corrections missing, %0d extra, of %0d expected", w.name(), missing, extra,
                    w.expect_corr.size()));
  endtask

  // Pick count distinct windows for a plan among the eligible ones
  function automatic void plan_windows(input plan_e plan, input int unsigned count);
    int unsigned candidates[$];
    int unsigned pick;
    node_addr_t list[$];
    node_addr_t other[$];
    int unsigned clean_graphs[$];
    for (int unsigned k = 0; k < windows.size(); k++) begin
      if (plans[k] != PLAN_NONE) begin
        continue;
      end
      if (plan == PLAN_TABLE || plan == PLAN_SINGLE || plan == PLAN_QUEUE_SINGLE
          || plan == PLAN_QUEUE_DOUBLE || plan == PLAN_TOUCHED || plan == PLAN_TOUCHED_DOUBLE
          || plan == PLAN_DET_SINGLE || plan == PLAN_DET_DOUBLE) begin
        windows[k].defects(0, list);
        windows[k].defects(1, other);
        if (list.size() + other.size() == 0) begin
          continue;
        end
      end
      if (plan == PLAN_TABLE_CLEAN || plan == PLAN_ABORT_UPSET) begin
        late_defects(windows[k], clean_graphs, list);
        if (list.size() == 0 || (plan == PLAN_ABORT_UPSET && list.size() <= AbortUpsetEvents)) begin
          continue;
        end
      end
      candidates.push_back(k);
    end
    if (candidates.size() < count) begin
      $display("NOTE: only %0d windows can take plan %s, %0d asked", candidates.size(), plan.name(), count);
      count = candidates.size();
    end
    for (int unsigned n = 0; n < count; n++) begin
      pick = $urandom_range(candidates.size() - 1);
      plans[candidates[pick]] = plan;
      candidates.delete(pick);
    end
  endfunction

  // Check that every required cover name exists
  function automatic void check_cover_names();
    string name;
    bit known;
    int unsigned start;
    start = 0;
    for (int unsigned c = 0; c <= require_cover.len(); c++) begin
      if (c == require_cover.len() || require_cover[c] == ",") begin
        if (c > start) begin
          name = require_cover.substr(start, c - 1);
          known = 1'b0;
          foreach (COVER_NAMES[n]) begin
            known |= (COVER_NAMES[n] == name);
          end
          check(known, $sformatf("unknown cover point %s in +require_cover", name));
        end
        start = c + 1;
      end
    end
  endfunction

  function automatic bit cover_wanted(input string name);
    string list;
    list = {",", require_cover, ","};
    for (int unsigned k = 0; k + name.len() + 2 <= list.len(); k++) begin
      if (list.substr(k, k + name.len() + 1) == {",", name, ","}) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void check_cover(input string name, input int unsigned count);
    $display("cover %s: %0d windows", name, count);
    if (cover_wanted(name)) begin
      check(count > 0, $sformatf("cover point %s was required and not reached", name));
    end
  endfunction

  // First window at or after k whose carry_in is zero, in any file
  function automatic int unsigned zero_carry_from(input int unsigned k);
    while (k < windows.size() && !windows[k].carry_in_zero()) begin
      k++;
    end
    return k;
  endfunction

  // Decode one window with its planned fault, check it and choose the next window
  task automatic run_window(input int unsigned k, output int unsigned next);
    int unsigned start;
    int unsigned attempt;
    int unsigned window_errors;
    int unsigned waited;
    int unsigned delay;
    bit taken;
    bit finished;
    bit window_ok;
    bit resync;
    bit interrupted;
    bit landed;
    plan_e plan;
    window_c w;
    node_addr_t list_z[$];
    node_addr_t list_x[$];
    node_addr_t target;
    int unsigned bit_first;
    int unsigned bit_second;
    int unsigned seen_bound;
    int unsigned late_graph;
    node_addr_t graph_list[$];
    node_t flip_node;
    int unsigned clean_graphs[$];
    node_addr_t clean_addresses[$];
    int unsigned clean_pick;
    bit clean_flipped;
    bit follow_attempt;
    int unsigned upset_events_start;

    w = windows[k];
    current_window = w;
    window_errors = errors;
    window_ok = 1'b0;
    interrupted = 1'b0;
    resync = 1'b0;
    next = k + 1;

    // Start each further file from reset
    if (k > 0 && file_of[k] != file_of[k-1]) begin
      $display("file %s: reset before its first window", file_names[file_of[k]]);
      apply_reset(3);
    end

    // Fill the store with the rows of the window
    for (int unsigned l = 0; l < w.num_layers; l++) begin
      u_store.write_row(w.slot(l), w.rows[l]);
    end
    u_store.open_window(w.first_round, w.num_layers);
    check(dec_carry === {w.carry_in[1], w.carry_in[0]},
          $sformatf("%s: carry row before dispatch z %h x %h, carry_in z %h x %h", w.name(), dec_carry[0],
                    dec_carry[1], w.carry_in[0], w.carry_in[1]));

    attempt = 0;
    finished = 1'b0;
    while (!finished) begin
      attempt++;
      plan = (attempt == 1) ? plans[k] : PLAN_NONE;
      done_hold = (plan == PLAN_RESET);
      landed = 1'b0;
      psc_tb_decode_pkg::inject_done = 1'b0;

      // Arm the fault of the window
      if (plan == PLAN_TABLE) begin
        w.defects(0, list_z);
        w.defects(1, list_x);
        list_z = {list_z, list_x};
        target = list_z[$urandom_range(list_z.size() - 1)];
        bit_first = $urandom_range(CODE_W - 1);
        bit_second = (bit_first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        psc_tb_decode_pkg::inject_address = target;
        psc_tb_decode_pkg::inject_first_bit = bit_first;
        psc_tb_decode_pkg::inject_second_bit = bit_second;
      end
      if (plan == PLAN_ROW) begin
        u_store.corrupt_read($urandom_range(1 + 2 * w.num_layers, 1));
      end
      psc_tb_decode_pkg::queue_done = 1'b0;
      psc_tb_decode_pkg::queue_corrected = 0;
      psc_tb_decode_pkg::queue_uncorrectable = 0;
      if (plan == PLAN_QUEUE_SINGLE || plan == PLAN_QUEUE_DOUBLE) begin
        psc_tb_decode_pkg::queue_double = (plan == PLAN_QUEUE_DOUBLE);
        psc_tb_decode_pkg::queue_countdown = $urandom_range(4, 1);
        psc_tb_decode_pkg::queue_first_bit = $urandom_range(CODE_W - 1);
        psc_tb_decode_pkg::queue_second_bit = (psc_tb_decode_pkg::queue_first_bit + 1
            + $urandom_range(CODE_W - 2)) % CODE_W;
      end

      // Upset one bit of every defect word past layer 0, where no carry bit can cancel it, and one
      // more bit of one defect word once it is written
      if (plan == PLAN_SINGLE) begin
        w.defects(0, list_z);
        w.defects(1, list_x);
        for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
          flip_addrs[g].delete();
          graph_list = (g == 0) ? list_z : list_x;
          foreach (graph_list[i]) begin
            flip_node = node_t'(graph_list[i]);
            if (flip_node.layer != '0) begin
              flip_addrs[g].push_back(graph_list[i]);
            end
          end
        end
        late_graph = (list_x.size() > 0 && (list_z.size() == 0 || $urandom_range(1) == 1)) ? 1 : 0;
        late_address = (late_graph == 0) ? list_z[$urandom_range(list_z.size() - 1)]
            : list_x[$urandom_range(list_x.size() - 1)];
        late_bit = $urandom_range(CODE_W - 1);
        single_windows_run++;
      end

      // Upset one bit of every defect word past layer 0, then abort once more words were read
      // upset than the upset notes hold
      if (plan == PLAN_ABORT_UPSET) begin
        late_defects(w, clean_graphs, clean_addresses);
        for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
          flip_addrs[g].delete();
        end
        foreach (clean_addresses[i]) begin
          flip_addrs[clean_graphs[i]].push_back(clean_addresses[i]);
        end
      end

      dispatch(w, taken);
      for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
        attempt_upset_words[g].delete();
      end
      follow_attempt = restart_follow;
      restart_follow = 1'b0;
      if (!taken) begin
        fail($sformatf("%s: decoder not ready within %0d cycles", w.name(), ReadyWatchdogCycles));
        resync = 1'b1;
        break;
      end
      psc_tb_decode_pkg::inject_armed = (plan == PLAN_TABLE);
      psc_tb_decode_pkg::queue_armed = (plan == PLAN_QUEUE_SINGLE || plan == PLAN_QUEUE_DOUBLE);
      if (plan == PLAN_SINGLE) begin
        flip_request = '1;
        late_armed[late_graph] = 1'b1;
      end
      if (plan == PLAN_TOUCHED || plan == PLAN_TOUCHED_DOUBLE) begin
        touched_double = (plan == PLAN_TOUCHED_DOUBLE);
        touched_armed = '1;
      end
      det_done = 1'b0;
      if (plan == PLAN_DET_SINGLE || plan == PLAN_DET_DOUBLE) begin
        w.defects(0, list_z);
        w.defects(1, list_x);
        det_double = (plan == PLAN_DET_DOUBLE);
        if (list_z.size() == 0 || (list_x.size() != 0 && $urandom_range(1) == 1)) begin
          det_armed[1] = 1'b1;
        end else begin
          det_armed[0] = 1'b1;
        end
      end
      if (plan == PLAN_ABORT_UPSET) begin
        flip_request = '1;
        upset_events_start = ecc_event_corrected[ECC_SOURCE_TABLE] + ecc_event_corrected[ECC_SOURCE_TABLE+1];
      end

      // Upset two bits of a defect word before the engine writes it: its first read finds it
      // uncorrectable, so no write puts it on the touched list
      clean_flipped = 1'b0;
      if (plan == PLAN_TABLE_CLEAN) begin
        late_defects(w, clean_graphs, clean_addresses);
        clean_pick = $urandom_range(clean_addresses.size() - 1);
        bit_first = $urandom_range(CODE_W - 1);
        bit_second = (bit_first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        flip_two(clean_graphs[clean_pick], clean_addresses[clean_pick], bit_first, bit_second);
        clean_flipped = 1'b1;
        clean_landed++;
        $display("%0t: flipped bits %0d and %0d of clean node %03h of graph %0d", $time, bit_first, bit_second,
                 clean_addresses[clean_pick], clean_graphs[clean_pick]);
      end
      $display("%0t: %s attempt %0d dispatched: d %0d, %0d layers, commit %0d, final %0d, %0d corrections expected%s",
               $time, w.name(), attempt, w.distance, w.num_layers, w.commit_layers, w.final_window,
               w.expect_corr.size(), (plan == PLAN_NONE) ? "" : {", fault ", plan.name()});

      // Interrupt the decode for reset and abort plans
      if (plan == PLAN_RESET || plan == PLAN_ABORT) begin
        delay = $urandom_range(last_attempt_cycles, 1);
        waited = 0;
        while (waited < delay && !attempt_done) begin
          @(posedge clk);
          waited++;
        end
      end
      if (plan == PLAN_RESET) begin
        next = zero_carry_from(k);
        $display("%0t: reset %0d cycles after dispatch; decoding resumes at window index %0d", $time, delay,
                 next);
        resets_mid++;
        interrupted = 1'b1;
        if (next < windows.size()) begin
          sched_dec_job <= windows[next].job();
          sched_dec_job_valid <= 1'b1;
        end
        apply_reset($urandom_range(5, 1));
        done_hold = 1'b0;
        break;
      end
      if (plan == PLAN_ABORT_UPSET) begin
        waited = 0;
        while (!attempt_done && waited < watchdog_cycles &&
               ecc_event_corrected[ECC_SOURCE_TABLE] + ecc_event_corrected[ECC_SOURCE_TABLE+1]
               < upset_events_start + AbortUpsetEvents) begin
          @(posedge clk);
          waited++;
        end
      end
      if ((plan == PLAN_ABORT || plan == PLAN_ABORT_UPSET) && !attempt_done) begin
        @(posedge clk);
        sched_dec_abort <= 1'b1;
        aborts_issued++;
        @(posedge clk);
        sched_dec_abort <= 1'b0;
      end

      // Wait for the done record, then let its edge settle
      waited = 0;
      while (!attempt_done && waited < watchdog_cycles) begin
        @(posedge clk);
        waited++;
      end
      psc_tb_decode_pkg::inject_armed = 1'b0;
      psc_tb_decode_pkg::queue_armed = 1'b0;
      flip_request = '0;
      late_armed = '0;
      touched_armed = '0;
      det_armed = '0;
      if (!attempt_done) begin
        fail($sformatf("%s: no done record within %0d cycles of dispatch", w.name(), watchdog_cycles));
        resync = 1'b1;
        break;
      end
      @(negedge clk);
      last_attempt_cycles = int'(cycle - attempt_start);
      landed = psc_tb_decode_pkg::inject_done || u_store.corrupt_done || psc_tb_decode_pkg::queue_done
          || clean_flipped || det_done;
      if (psc_tb_decode_pkg::queue_done) begin
        if (plan == PLAN_QUEUE_DOUBLE) begin
          queue_double_landed++;
        end else begin
          queue_landed++;
        end
        $display("%0t: flipped bit %0d%s of queue entry %0d in %s (word was %h); ECC events: %0d corrected, %0d uncorrectable",
                 $time, psc_tb_decode_pkg::queue_first_bit,
                 (plan == PLAN_QUEUE_DOUBLE) ? $sformatf(" and %0d", psc_tb_decode_pkg::queue_second_bit) : "",
                 psc_tb_decode_pkg::queue_address, psc_tb_decode_pkg::queue_path, psc_tb_decode_pkg::queue_word,
                 psc_tb_decode_pkg::queue_corrected, psc_tb_decode_pkg::queue_uncorrectable);
      end

      // Queue ECC events only where a queue word was upset: a single flip is corrected at least
      // once and never uncorrectable, a double flip is uncorrectable
      if (plan == PLAN_QUEUE_SINGLE && landed) begin
        check(psc_tb_decode_pkg::queue_corrected > 0 && psc_tb_decode_pkg::queue_uncorrectable == 0,
              $sformatf("%s: single queue flip gave %0d corrected and %0d uncorrectable events", w.name(),
                        psc_tb_decode_pkg::queue_corrected, psc_tb_decode_pkg::queue_uncorrectable));
      end else if (plan == PLAN_QUEUE_DOUBLE && landed) begin
        check(psc_tb_decode_pkg::queue_uncorrectable > 0 && attempt_done_record.status == DEC_TABLE_UNCORRECTABLE,
              $sformatf("%s: double queue flip gave %0d uncorrectable events and status %s", w.name(),
                        psc_tb_decode_pkg::queue_uncorrectable, attempt_done_record.status.name()));
      end else begin
        check(psc_tb_decode_pkg::queue_corrected == 0 && psc_tb_decode_pkg::queue_uncorrectable == 0,
              $sformatf("%s: %0d corrected and %0d uncorrectable queue events without a queue flip", w.name(),
                        psc_tb_decode_pkg::queue_corrected, psc_tb_decode_pkg::queue_uncorrectable));
      end
      if (psc_tb_decode_pkg::inject_done) begin
        table_landed++;
        $display("%0t: flipped bits %0d and %0d of node %03h in %s (word was %h)", $time, bit_first, bit_second,
                 psc_tb_decode_pkg::inject_address, psc_tb_decode_pkg::inject_path,
                 psc_tb_decode_pkg::inject_word);
      end
      if (u_store.corrupt_done) begin
        row_landed++;
      end
      u_store.corrupt_read(0);
      $display("%0t: %s attempt %0d done: %s, cycles z %0d x %0d", $time, w.name(), attempt,
               attempt_done_record.status.name(), attempt_done_record.cycles_z, attempt_done_record.cycles_x);

      // Check the engine cycle counts against the bench's own count
      seen_bound = int'(attempt_done_seen) + 2;
      check(32'(attempt_done_record.cycles_z) <= seen_bound && 32'(attempt_done_record.cycles_x) <= seen_bound,
            $sformatf("%s: engine cycles z %0d x %0d exceed the %0d cycles from dispatch to done", w.name(),
                      attempt_done_record.cycles_z, attempt_done_record.cycles_x, attempt_done_seen));

      // An attempt right after an error or abort, without a fault of its own, decodes its window
      if (follow_attempt && plan == PLAN_NONE) begin
        followups_checked++;
        check(attempt_done_record.status == DEC_OK,
              $sformatf("%s: attempt after a restart ended %s", w.name(), attempt_done_record.status.name()));
      end
      if (attempt_done_record.status != DEC_OK) begin
        restart_follow = 1'b1;
      end

      // Judge the status
      case (attempt_done_record.status)
        DEC_OK: begin
          compare_window(w);
          check(attempt_done_record.cycles_z != 0 && attempt_done_record.cycles_x != 0,
                $sformatf("%s: engine cycles z %0d x %0d, expected nonzero", w.name(), attempt_done_record.cycles_z,
                          attempt_done_record.cycles_x));
          if (perf_mode) begin
            perf_z.push_back(32'(attempt_done_record.cycles_z));
            perf_x.push_back(32'(attempt_done_record.cycles_x));
            perf_seen.push_back(int'(attempt_done_seen));
          end
          check(!(plan == PLAN_ROW && landed),
                $sformatf("%s: uncorrectable row word answered with DEC_OK", w.name()));
          check(plan != PLAN_TABLE_CLEAN,
                $sformatf("%s: uncorrectable defect word answered with DEC_OK", w.name()));
          check(!(plan == PLAN_DET_DOUBLE && landed),
                $sformatf("%s: uncorrectable detector word answered with DEC_OK", w.name()));
          if (follow_attempt && plan == PLAN_NONE && errors == window_errors) begin
            followups_ok++;
          end
          window_ok = 1'b1;
          finished = 1'b1;
        end
        DEC_TABLE_UNCORRECTABLE, DEC_ROW_UNCORRECTABLE: begin
          check((plan == ((attempt_done_record.status == DEC_TABLE_UNCORRECTABLE) ? PLAN_TABLE : PLAN_ROW) ||
                 ((plan == PLAN_QUEUE_DOUBLE || plan == PLAN_TABLE_CLEAN || plan == PLAN_DET_DOUBLE)
                  && attempt_done_record.status == DEC_TABLE_UNCORRECTABLE)) && landed,
                $sformatf("%s: status %s without such a fault", w.name(), attempt_done_record.status.name()));
          check(attempt_crossings.size() == 0, $sformatf("%s: crossings released with status %s",
                                                         w.name(), attempt_done_record.status.name()));
          check(attempt_commits == 0, $sformatf("%s: commit record released with status %s", w.name(),
                                                attempt_done_record.status.name()));
          check(!attempt_carry_changed && dec_carry === attempt_carry_start,
                $sformatf("%s: carry row changed during a decode that ended %s", w.name(),
                          attempt_done_record.status.name()));
          if (attempt_done_record.status == DEC_TABLE_UNCORRECTABLE) begin
            table_uncorrectable++;
          end
          retries++;
          scan_pending = 1'b1;
          if (attempt >= MaxAttempts) begin
            fail($sformatf("%s: no DEC_OK after %0d attempts", w.name(), attempt));
            finished = 1'b1;
          end
        end
        DEC_ABORTED: begin
          check(plan == PLAN_ABORT || plan == PLAN_ABORT_UPSET,
                $sformatf("%s: DEC_ABORTED without an abort", w.name()));
          if (plan == PLAN_ABORT_UPSET) begin
            abort_upset_taken++;
          end
          check(attempt_crossings.size() == 0,
                $sformatf("%s: crossings released by an aborted decode", w.name()));
          check(attempt_commits == 0, $sformatf("%s: commit record released by an aborted decode", w.name()));
          check(!attempt_carry_nonzero_change && dec_carry === '0,
                $sformatf("%s: carry row after an abort is z %h x %h, expected zero", w.name(), dec_carry[0],
                          dec_carry[1]));
          aborts_taken++;
          interrupted = 1'b1;
          scan_pending = 1'b1;
          next = zero_carry_from(k);
          $display("%0t: aborted; decoding resumes at window index %0d", $time, next);
          finished = 1'b1;
        end
        default: begin
          fail($sformatf("%s: unknown status %b", w.name(), attempt_done_record.status));
          finished = 1'b1;
        end
      endcase
      idle_carry = dec_carry;
      attempt_done = 1'b0;
    end

    // Count the window: an interrupted one is decoded again or skipped
    if (errors != window_errors || resync) begin
      failed++;
      file_failed[file_of[k]]++;
      $display("%s: FAILED", w.name());
      if (next <= k) begin
        next = k + 1;
      end
    end else if (interrupted) begin
      plans[k] = PLAN_NONE;
      for (int unsigned j = k; j < next; j++) begin
        skipped++;
        file_skipped[file_of[j]]++;
      end
    end else begin
      passed++;
      file_passed[file_of[k]]++;
    end

    // Recover from a hang or a broken carry chain at the next zero carry window
    if (errors != window_errors && next < windows.size() && (resync ||
        dec_carry !== {windows[next].carry_in[1], windows[next].carry_in[0]})) begin
      resync = 1'b1;
      start = next;
      next = zero_carry_from(next);
      for (int unsigned j = start; j < next; j++) begin
        skipped++;
        file_skipped[file_of[j]]++;
      end
      $display("resynchronizing: reset, then window index %0d", next);
      apply_reset(3);
    end
  endtask

  initial begin
    string name;
    int unsigned start;
    int unsigned read_errors;
    int unsigned k;
    int unsigned next;
    int unsigned stall_store;
    logic [NUM_COVER-1:0] cover_bits;

    // Drop the reset before the first clock edge, so the asynchronous reset acts at once
    rst_ni = 1'b1;
    sched_dec_job_valid = 1'b0;
    sched_dec_job = '0;
    sched_dec_abort = 1'b0;
    cycle = 0;
    attempt_active = 1'b0;
    attempt_done = 1'b0;
    done_hold = 1'b0;
    checks = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    skipped = 0;
    psc_tb_decode_pkg::inject_armed = 1'b0;
    psc_tb_decode_pkg::inject_done = 1'b0;
    flip_request = '0;
    late_armed = '0;
    touched_armed = '0;
    touched_double = 1'b0;
    touched_landed = 0;
    touched_double_landed = 0;
    touched_judged = 0;
    touched_reset = 0;
    touched_expect = '{default: 0};
    det_armed = '0;
    det_double = 1'b0;
    det_done = 1'b0;
    det_single_landed = 0;
    det_double_landed = 0;
    det_read_corrected = '{default: 0};
    det_read_uncorrectable = '{default: 0};
    touched_read_corrected = '{default: 0};
    touched_read_uncorrectable = '{default: 0};
    unwritten_reads = 0;
    scrub_single_ok = 0;
    scrub_double_ok = 0;
    late_address = '0;
    late_bit = 0;
    restart_timing = 1'b0;
    restart_engine_timing = 1'b0;
    restart_follow = 1'b0;
    followups_checked = 0;
    followups_ok = 0;
    clean_landed = 0;
    abort_upset_taken = 0;
    clear_short = '{default: 0};
    clear_full = '{default: 0};
    for (int unsigned m = 0; m < psc_secded_pkg::HAMMING_W; m++) begin
      check_masks[m] = psc_secded_pkg::check_mask(m);
    end

    // Read the options
    if (!$value$plusargs("vectors=%s", vector_list)) begin
      vector_list = "";
    end
    if (!$value$plusargs("inject_table=%d", inject_table_windows)) begin
      inject_table_windows = 0;
    end
    if (!$value$plusargs("inject_clean=%d", inject_clean_windows)) begin
      inject_clean_windows = 0;
    end
    if (!$value$plusargs("inject_row=%d", inject_row_windows)) begin
      inject_row_windows = 0;
    end
    if (!$value$plusargs("inject_queue=%d", inject_queue_windows)) begin
      inject_queue_windows = 0;
    end
    if (!$value$plusargs("inject_queue_double=%d", inject_queue_double_windows)) begin
      inject_queue_double_windows = 0;
    end
    $display("options: inject_queue %0d, inject_queue_double %0d", inject_queue_windows,
             inject_queue_double_windows);
    if (!$value$plusargs("inject_single=%d", inject_single_windows)) begin
      inject_single_windows = 0;
    end
    if (!$value$plusargs("reset_mid=%d", reset_mid_windows)) begin
      reset_mid_windows = 0;
    end
    if (!$value$plusargs("abort_upset=%d", abort_upset_windows)) begin
      abort_upset_windows = 0;
    end
    if (!$value$plusargs("abort_mid=%d", abort_mid_windows)) begin
      abort_mid_windows = 0;
    end
    if (!$value$plusargs("inject_touched=%d", inject_touched_windows)) begin
      inject_touched_windows = 0;
    end
    if (!$value$plusargs("inject_touched_double=%d", inject_touched_double_windows)) begin
      inject_touched_double_windows = 0;
    end
    if (!$value$plusargs("inject_det_single=%d", inject_det_single_windows)) begin
      inject_det_single_windows = 0;
    end
    if (!$value$plusargs("inject_det_double=%d", inject_det_double_windows)) begin
      inject_det_double_windows = 0;
    end
    if (!$value$plusargs("scrub_upsets=%d", scrub_upset_words)) begin
      scrub_upset_words = 0;
    end
    $display("options: inject_touched %0d, inject_touched_double %0d, inject_det_single %0d, inject_det_double %0d, scrub_upsets %0d",
             inject_touched_windows, inject_touched_double_windows, inject_det_single_windows,
             inject_det_double_windows, scrub_upset_words);
    perf_mode = $test$plusargs("perf");
    scan_every = !$test$plusargs("no_table_scan");
    if (!$value$plusargs("perf_min_windows=%d", perf_min_windows)) begin
      perf_min_windows = 1000;
    end
    if (!$value$plusargs("perf_limit=%d", perf_limit)) begin
      perf_limit = PerfDefaultLimitCycles;
    end
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = 100000;
    end
    if (!$value$plusargs("stall=%d", stall_percent)) begin
      stall_percent = perf_mode ? 0 : 25;
    end
    stall_store = stall_percent;
    if (!$value$plusargs("table_match=%s", psc_tb_decode_pkg::table_match)) begin
      psc_tb_decode_pkg::table_match = "u_engine";
    end
    if (!$value$plusargs("require_cover=%s", require_cover)) begin
      require_cover = "";
    end
    u_store.stall_percent = stall_store;
    #(ClockPeriod / 4);
    rst_ni = 1'b0;
    $display("options: vectors %s, inject_table %0d, inject_clean %0d, inject_row %0d, inject_single %0d, reset_mid %0d, abort_mid %0d, abort_upset %0d, perf %0d, table scan %0d, stall %0d %%, watchdog %0d cycles",
             vector_list, inject_table_windows, inject_clean_windows, inject_row_windows, inject_single_windows,
             reset_mid_windows, abort_mid_windows, abort_upset_windows, perf_mode, scan_every, stall_percent,
             watchdog_cycles);

    // Read every vector file of the comma-separated list
    read_errors = 0;
    start = 0;
    for (int unsigned c = 0; c <= vector_list.len(); c++) begin
      if (c == vector_list.len() || vector_list[c] == ",") begin
        if (c > start) begin
          name = vector_list.substr(start, c - 1);
          next = windows.size();
          read_errors += read_vectors(name, windows);
          $display("read %0d windows from %s", windows.size() - next, name);
          file_names.push_back(name);
          file_passed.push_back(0);
          file_failed.push_back(0);
          file_skipped.push_back(0);
          for (int unsigned j = next; j < windows.size(); j++) begin
            file_of.push_back(file_names.size() - 1);
            plans.push_back(PLAN_NONE);

            // Check the carry chain of the file
            check(windows[j].carry_in[0] === ((j == next) ? '0 : windows[j-1].expect_carry[0]) &&
                  windows[j].carry_in[1] === ((j == next) ? '0 : windows[j-1].expect_carry[1]),
                  $sformatf("%s: carry_in differs from the expect_carry of the window before", windows[j].name()));
          end
        end
        start = c + 1;
      end
    end
    check(read_errors == 0, $sformatf("%0d errors in the vector files", read_errors));
    check(windows.size() > 0, "no window to decode (give +vectors=FILE[,FILE])");

    // Choose the windows that take faults
    plan_windows(PLAN_TABLE, inject_table_windows);
    plan_windows(PLAN_ROW, inject_row_windows);
    plan_windows(PLAN_SINGLE, inject_single_windows);
    plan_windows(PLAN_RESET, reset_mid_windows);
    plan_windows(PLAN_ABORT, abort_mid_windows);
    plan_windows(PLAN_QUEUE_SINGLE, inject_queue_windows);
    plan_windows(PLAN_QUEUE_DOUBLE, inject_queue_double_windows);
    plan_windows(PLAN_TABLE_CLEAN, inject_clean_windows);
    plan_windows(PLAN_ABORT_UPSET, abort_upset_windows);
    plan_windows(PLAN_TOUCHED, inject_touched_windows);
    plan_windows(PLAN_TOUCHED_DOUBLE, inject_touched_double_windows);
    plan_windows(PLAN_DET_SINGLE, inject_det_single_windows);
    plan_windows(PLAN_DET_DOUBLE, inject_det_double_windows);
    offset_windows = 0;
    high_windows = 0;
    merge_windows = 0;
    crossing_words = 0;
    foreach (cover_count[c]) begin
      cover_count[c] = 0;
    end
    foreach (windows[j]) begin
      cover_bits = windows[j].cover_points();
      foreach (cover_count[c]) begin
        cover_count[c] += 32'(cover_bits[c]);
      end
    end

    // Leave the first reset and run every window in order
    apply_reset(5);
    check(psc_tb_decode_pkg::tap_count == NUM_GRAPHS,
          $sformatf("%0d node table RAMs found, expected %0d", psc_tb_decode_pkg::tap_count, NUM_GRAPHS));
    foreach (psc_tb_decode_pkg::tap_paths[t]) begin
      $display("node table RAM %s", psc_tb_decode_pkg::tap_paths[t]);
    end
    k = 0;
    last_attempt_cycles = 200;
    while (k < windows.size() && read_errors == 0) begin
      run_window(k, next);
      k = next;
    end

    // Upset idle words ahead of the scrubber, single and double in turn, each graph in turn
    for (int unsigned n = 0; n < scrub_upset_words; n++) begin
      scrub_upset(n % NUM_GRAPHS, 1'((n / NUM_GRAPHS) % 2));
    end
    // Close the run
    repeat (10) @(posedge clk);
    check(!attempt_active, "a decode was still running at the end");

    $display("---- results");
    foreach (file_names[f]) begin
      $display("file %s: %0d passed, %0d failed, %0d skipped", file_names[f], file_passed[f], file_failed[f],
               file_skipped[f]);
    end
    $display("store: %0d reads, %0d of empty words, at most %0d outstanding", u_store.reads, u_store.empty_reads,
             u_store.max_outstanding_seen);
    errors += u_store.errors;
    check_cover_names();
    foreach (cover_count[c]) begin
      check_cover(COVER_NAMES[c], cover_count[c]);
    end
    $display("windows with an offset parity: %0d, with a high cut parity: %0d", offset_windows,
             high_windows);
    $display("owner word reads answered: %0d", owner_reads);
    $display("windows with merge fields: %0d, crossing words compared: %0d", merge_windows,
             crossing_words);
    if (require_cover != "") begin
      check(offset_windows > 0, "no window compared a nonzero offset parity");
      check(high_windows > 0, "no window compared a nonzero high cut parity");
    end
    if (inject_table_windows > 0) begin
      $display("table faults: %0d planned, %0d landed, %0d DEC_TABLE_UNCORRECTABLE", inject_table_windows,
               table_landed, table_uncorrectable);
      check(table_uncorrectable > 0, "no table fault ended in DEC_TABLE_UNCORRECTABLE");
    end
    $display("decodes repeated after an uncorrectable word: %0d", retries);
    if (inject_clean_windows > 0) begin
      $display("clean word faults: %0d planned, %0d landed", inject_clean_windows, clean_landed);
      check(clean_landed > 0, "no clean word fault landed");
    end

    // Restart cost, the path of each clear after a stop and the attempts that followed
    $display("restart, done record to job ready: table %0d mean %0.1f max %0d; row %0d mean %0.1f max %0d; abort %0d mean %0.1f max %0d cycles",
             restart_table_cycles.size(), mean(restart_table_cycles), maximum(restart_table_cycles),
             restart_row_cycles.size(), mean(restart_row_cycles), maximum(restart_row_cycles),
             restart_abort_cycles.size(), mean(restart_abort_cycles), maximum(restart_abort_cycles));
    $display("restart, engine stop to engine ready: %0d mean %0.1f max %0d cycles", restart_engine_cycles.size(),
             mean(restart_engine_cycles), maximum(restart_engine_cycles));
    $display("clears after a stop: z %0d short %0d full, x %0d short %0d full; short clear %0d passes mean %0.1f max %0d cycles",
             clear_short[0], clear_full[0], clear_short[1], clear_full[1], clear_short_cycles.size(),
             mean(clear_short_cycles), maximum(clear_short_cycles));
    $display("attempts right after a restart: %0d checked, %0d decoded right", followups_checked, followups_ok);
    if (retries + aborts_taken > 0) begin
      check(clear_short[0] + clear_short[1] > 0, "no clear after a stop took the short path");
      check(followups_checked > 0, "no attempt after a restart was checked");
      check(followups_ok == followups_checked,
            $sformatf("%0d of %0d attempts after a restart decoded right", followups_ok, followups_checked));
    end

    // Every read of an upset node table word raised one event of its table's source, the peeling
    // queues' sources carried the events that their taps saw, and no other source reported anything
    for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
      $display("graph %0d node table: %0d corrected and %0d uncorrectable reads, %0d and %0d events", g,
               ecc_read_corrected[g], ecc_read_uncorrectable[g], ecc_event_corrected[ECC_SOURCE_TABLE+g],
               ecc_event_uncorrectable[ECC_SOURCE_TABLE+g]);
      check(ecc_event_corrected[ECC_SOURCE_TABLE+g] == ecc_read_corrected[g],
            $sformatf("graph %0d: %0d corrected events for %0d reads of words with one upset bit", g,
                      ecc_event_corrected[ECC_SOURCE_TABLE+g], ecc_read_corrected[g]));
      check(ecc_event_uncorrectable[ECC_SOURCE_TABLE+g] == ecc_read_uncorrectable[g],
            $sformatf("graph %0d: %0d uncorrectable events for %0d reads of words with two upset bits", g,
                      ecc_event_uncorrectable[ECC_SOURCE_TABLE+g], ecc_read_uncorrectable[g]));
    end
    check(ecc_event_corrected[ECC_SOURCE_PEEL] + ecc_event_corrected[ECC_SOURCE_PEEL+1]
          == psc_tb_decode_pkg::queue_corrected_total
          && ecc_event_uncorrectable[ECC_SOURCE_PEEL] + ecc_event_uncorrectable[ECC_SOURCE_PEEL+1]
          == psc_tb_decode_pkg::queue_uncorrectable_total,
          $sformatf("peeling queue sources: %0d corrected and %0d uncorrectable events, the queues raised %0d and %0d",
                    ecc_event_corrected[ECC_SOURCE_PEEL] + ecc_event_corrected[ECC_SOURCE_PEEL+1],
                    ecc_event_uncorrectable[ECC_SOURCE_PEEL] + ecc_event_uncorrectable[ECC_SOURCE_PEEL+1],
                    psc_tb_decode_pkg::queue_corrected_total, psc_tb_decode_pkg::queue_uncorrectable_total));
    // Every read of an upset detector or touched-list word raised one event of its own source
    for (int unsigned g = 0; g < NUM_GRAPHS; g++) begin
      $display("graph %0d detector words: %0d corrected and %0d uncorrectable reads, %0d and %0d events", g,
               det_read_corrected[g], det_read_uncorrectable[g], ecc_event_corrected[ECC_SOURCE_DEFECTS+g],
               ecc_event_uncorrectable[ECC_SOURCE_DEFECTS+g]);
      $display("graph %0d touched list: %0d corrected and %0d uncorrectable reads, %0d and %0d events", g,
               touched_read_corrected[g], touched_read_uncorrectable[g], ecc_event_corrected[ECC_SOURCE_TOUCHED+g],
               ecc_event_uncorrectable[ECC_SOURCE_TOUCHED+g]);
      check(ecc_event_corrected[ECC_SOURCE_DEFECTS+g] == det_read_corrected[g]
            && ecc_event_uncorrectable[ECC_SOURCE_DEFECTS+g] == det_read_uncorrectable[g],
            $sformatf("graph %0d: detector word events differ from the reads of upset words", g));
      check(ecc_event_corrected[ECC_SOURCE_TOUCHED+g] == touched_read_corrected[g]
            && ecc_event_uncorrectable[ECC_SOURCE_TOUCHED+g] == touched_read_uncorrectable[g],
            $sformatf("graph %0d: touched-list events differ from the reads of upset words", g));
    end
    check(unwritten_reads == 0,
          $sformatf("%0d reads of detector or touched-list words that were never written", unwritten_reads));
    for (int unsigned e = ECC_SOURCE_LIST; e < ECC_SOURCE_DEFECTS; e++) begin
      check(ecc_event_corrected[e] == 0 && ecc_event_uncorrectable[e] == 0,
            $sformatf("ECC source %0d reported %0d corrected and %0d uncorrectable events without an upset", e,
                      ecc_event_corrected[e], ecc_event_uncorrectable[e]));
    end
    $display("path compression writes: %0d", compressions);
    if (require_cover != "") begin
      check(compressions > 0, "no find was compressed");
    end
    if (inject_single_windows > 0) begin
      $display("single-bit upsets: %0d windows, %0d words at dispatch, %0d later; %0d cycles with events of both tables, %0d words repaired, %0d write-backs",
               single_windows_run, single_flips, single_late_flips, ecc_both_cycles, repairs, writebacks);
      check(single_windows_run > 0 && single_late_flips > 0, "no single-bit upset landed");
      check(ecc_both_cycles > 0, "no cycle with corrected events of both node tables");
      check(writebacks > 0, "no corrected word was written back");
      check(repairs > 0, "no corrected word was repaired");
    end
    if (inject_row_windows > 0) begin
      $display("row faults: %0d planned, %0d landed", inject_row_windows, row_landed);
      check(row_landed > 0, "no row fault landed");
    end
    if (inject_queue_windows > 0) begin
      $display("queue single flips: %0d planned, %0d landed", inject_queue_windows, queue_landed);
      check(queue_landed > 0, "no single queue flip landed");
    end
    if (inject_queue_double_windows > 0) begin
      $display("queue double flips: %0d planned, %0d landed", inject_queue_double_windows,
               queue_double_landed);
      check(queue_double_landed > 0, "no double queue flip landed");
    end
    if (reset_mid_windows > 0) begin
      $display("resets during a decode: %0d", resets_mid);
      check(resets_mid > 0, "no reset during a decode");
    end
    if (abort_mid_windows > 0) begin
      $display("aborts: %0d issued, %0d ended DEC_ABORTED", aborts_issued, aborts_taken);
      check(aborts_issued > 0, "no abort issued");
    end
    if (inject_touched_windows + inject_touched_double_windows > 0) begin
      $display("touched-list upsets: %0d and %0d windows planned, %0d single and %0d double landed, %0d judged, %0d cut by a reset",
               inject_touched_windows, inject_touched_double_windows, touched_landed, touched_double_landed,
               touched_judged, touched_reset);
      check(touched_judged + touched_reset == touched_landed + touched_double_landed,
            "a touched-list upset was not judged after its clear pass");
      check(touched_judged > 0, "no touched-list upset was judged after its clear pass");
    end
    if (inject_touched_windows > 0) begin
      check(touched_landed > 0, "no single touched-list upset landed");
    end
    if (inject_touched_double_windows > 0) begin
      check(touched_double_landed > 0, "no double touched-list upset landed");
    end
    if (inject_det_single_windows + inject_det_double_windows > 0) begin
      $display("detector word upsets: %0d and %0d windows planned, %0d single and %0d double landed",
               inject_det_single_windows, inject_det_double_windows, det_single_landed, det_double_landed);
    end
    if (inject_det_single_windows > 0) begin
      check(det_single_landed > 0, "no single detector word upset landed");
    end
    if (inject_det_double_windows > 0) begin
      check(det_double_landed > 0, "no double detector word upset landed");
    end
    if (scrub_upset_words > 0) begin
      $display("idle word upsets: %0d, scrubbed clean: %0d single, %0d double", scrub_upset_words,
               scrub_single_ok, scrub_double_ok);
      check(scrub_single_ok + scrub_double_ok == scrub_upset_words,
            $sformatf("%0d of %0d idle word upsets scrubbed clean", scrub_single_ok + scrub_double_ok,
                      scrub_upset_words));
    end
    if (abort_upset_windows > 0) begin
      $display("aborts after more upset words than notes: %0d planned, %0d ended DEC_ABORTED",
               abort_upset_windows, abort_upset_taken);
      check(abort_upset_taken > 0, "no abort after upset words ended DEC_ABORTED");
      check(clear_full[0] + clear_full[1] > 0, "no clear after a stop swept the whole table");
    end
    if (perf_mode) begin
      $display("engine cycles per graph, %0d windows: z mean %0.1f p99 %0d max %0d; x mean %0.1f p99 %0d max %0d",
               perf_z.size(), mean(perf_z), percentile(perf_z, 99), maximum(perf_z), mean(perf_x),
               percentile(perf_x, 99), maximum(perf_x));
      $display("engine cycles per graph, both graphs: mean %0.1f p99 %0d max %0d (limit: p99 below %0d)",
               mean({perf_z, perf_x}), percentile({perf_z, perf_x}, 99), maximum({perf_z, perf_x}),
               perf_limit);
      $display("dispatch to done seen by the bench: mean %0.1f p99 %0d max %0d", mean(perf_seen),
               percentile(perf_seen, 99), maximum(perf_seen));
      check(perf_z.size() >= perf_min_windows, $sformatf("perf: %0d windows measured, at least %0d needed",
                                                         perf_z.size(), perf_min_windows));
      check(percentile({perf_z, perf_x}, 99) < perf_limit && percentile(perf_z, 99) < perf_limit &&
            percentile(perf_x, 99) < perf_limit,
            $sformatf("perf: p99 engine cycles reach the limit of %0d", perf_limit));
    end
    check(passed > 0, "no window compared");
    $display("skipped %0d windows (reset or abort restarts at a zero carry window)", skipped);
    $display("%0d passed, %0d failed", passed, failed);
    if (errors == 0 && failed == 0 && passed > 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
      $fatal(1, "tile decoder test failed");
    end
  end

endmodule
