// Link receiver unit testbench

module tb_link_rx;
  import psc_pkg::*;
  import psc_frontend_pkg::*;
  import psc_link_rx_model_pkg::*;

  localparam int unsigned ReplayQueueDepth = 16;
  localparam realtime ClockPeriod = 2ns;
  localparam int unsigned InitCycles = 40;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned AbortResponseCycles = 10;
  localparam int unsigned ProgressRounds = 50;
  localparam longint DefaultWatchdogCycles = 3_000_000;

  logic clk;
  logic rst_n;
  logic init_done;

  // Syndrome stream
  logic syn_tvalid;
  logic syn_tready;
  logic [SYN_DATA_W-1:0] syn_tdata;
  logic syn_tlast;

  // Replay stream
  logic replay_tvalid;
  logic replay_tready;
  logic [REPLAY_W-1:0] replay_tdata;

  // Registers
  logic csr_start;
  logic [15:0] csr_round_period;
  logic [3:0] csr_miss_rounds;
  logic [3:0] csr_retry_rounds;
  logic [7:0] csr_replay_deadline;
  logic [3:0] csr_ahead_rounds;

  // Timer
  round_t link_round;
  logic link_round_tick;
  logic link_running;

  // Layout and release
  logic [NUM_TILES-1:0] layout_live;
  round_t [NUM_TILES-1:0] layout_alloc_round;
  logic [NUM_TILES-1:0] layout_measure_valid;
  round_t [NUM_TILES-1:0] layout_measure_round;
  link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_later;
  round_t [NUM_TILES-1:0] build_released;
  round_t [NUM_TILES-1:0] sched_released;
  round_t [NUM_TILES-1:0] link_released;
  logic [NUM_TILES-1:0] sched_abort;
  round_t [NUM_TILES-1:0] sched_abort_round;

  // Settings as the block sees them
  typedef struct packed {
    logic init_done;
    logic start;
    logic [15:0] round_period;
    logic [3:0] miss_rounds;
    logic [3:0] retry_rounds;
    logic [7:0] replay_deadline;
    logic [3:0] ahead_rounds;
    logic [NUM_TILES-1:0] live;
    round_t [NUM_TILES-1:0] alloc_round;
    logic [NUM_TILES-1:0] measure_valid;
    round_t [NUM_TILES-1:0] measure_round;
    link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] later;
  } drive_t;
  drive_t drive_q;

  // Raw log
  logic [NUM_TILES-1:0] write_valid;
  logic [NUM_TILES-1:0] write_ready;
  logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] write_addr;
  logic [NUM_TILES-1:0][WORD_W-1:0] write_data;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] build_valid;
  logic [NUM_TILES-1:0][RING_SLOTS-1:0] build_erased;

  // Counter events
  logic pkt_good;
  logic pkt_crc;
  logic pkt_stray;
  logic pkt_duplicate;
  logic pkt_late;
  logic replay_request;
  logic replay_drop;
  logic round_erased;

  // Bench state
  longint cycle;
  frontend_c frontend;
  link_model_c model;
  sample_t sample;
  packet_c tx_packet;
  int unsigned tx_beat;

  // Stimulus settings
  int unsigned replay_ready_ppt;
  int unsigned store_ready_ppt;
  int unsigned valid_gap_ppt;
  bit replay_service;
  bit stream_enable;
  int unsigned release_lag;
  bit build_freeze;
  bit sched_freeze;
  bit abort_response;
  int unsigned abort_wait[NUM_TILES];
  bit require_ready;
  longint ready_from_cycle;
  longint verbose_from;
  longint verbose_to;

  // Test bookkeeping
  string test_name;
  int tb_errors;
  int tb_checks;
  longint watchdog_cycle;
  bit watchdog_fired;
  int passed;
  int failed;
  int stop_after_failed;
  int total_checks;
  replay_req_t replay_words[$];
  longint replay_word_cycles[$];
  bit abort_seen[NUM_TILES];
  round_t abort_seen_round[NUM_TILES];

  psc_link_rx #(
      .REPLAY_QUEUE_DEPTH(ReplayQueueDepth)
  ) u_dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .init_done_i                 (drive_q.init_done),
      .syn_tvalid_i                (syn_tvalid),
      .syn_tready_o                (syn_tready),
      .syn_tdata_i                 (syn_tdata),
      .syn_tlast_i                 (syn_tlast),
      .replay_tvalid_o             (replay_tvalid),
      .replay_tready_i             (replay_tready),
      .replay_tdata_o              (replay_tdata),
      .csr_link_start_i            (drive_q.start),
      .csr_link_round_period_i     (drive_q.round_period),
      .csr_link_miss_rounds_i      (drive_q.miss_rounds),
      .csr_link_retry_rounds_i     (drive_q.retry_rounds),
      .csr_link_replay_deadline_i  (drive_q.replay_deadline),
      .csr_link_ahead_rounds_i     (drive_q.ahead_rounds),
      .link_round_o                (link_round),
      .link_round_tick_o           (link_round_tick),
      .link_running_o              (link_running),
      .layout_link_live_i          (drive_q.live),
      .layout_link_alloc_round_i   (drive_q.alloc_round),
      .layout_link_measure_valid_i (drive_q.measure_valid),
      .layout_link_measure_round_i (drive_q.measure_round),
      .layout_link_later_i         (drive_q.later),
      .build_link_released_round_i (build_released),
      .sched_link_released_round_i (sched_released),
      .link_sched_abort_o          (sched_abort),
      .link_sched_abort_round_o    (sched_abort_round),
      .link_store_write_valid_o    (write_valid),
      .store_link_write_ready_i    (write_ready),
      .link_store_write_addr_o     (write_addr),
      .link_store_write_data_o     (write_data),
      .link_build_valid_o          (build_valid),
      .link_build_erased_o         (build_erased),
      .link_build_held_o           (),
      .link_build_released_round_o (link_released),
      .link_health_pkt_good_o      (pkt_good),
      .link_health_pkt_crc_o       (pkt_crc),
      .link_health_pkt_stray_o     (pkt_stray),
      .link_health_pkt_duplicate_o (pkt_duplicate),
      .link_health_pkt_late_o      (pkt_late),
      .link_health_replay_request_o(replay_request),
      .link_health_replay_drop_o   (replay_drop),
      .link_health_round_erased_o  (round_erased)
  );

  bind psc_link_rx psc_link_rx_tb_checker u_tb_checker (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .init_done_i                 (init_done_i),
      .syn_tvalid_i                (syn_tvalid_i),
      .syn_tready_o                (syn_tready_o),
      .syn_tdata_i                 (syn_tdata_i),
      .syn_tlast_i                 (syn_tlast_i),
      .replay_tvalid_o             (replay_tvalid_o),
      .replay_tready_i             (replay_tready_i),
      .replay_tdata_o              (replay_tdata_o),
      .csr_link_start_i            (csr_link_start_i),
      .link_round_o                (link_round_o),
      .link_round_tick_o           (link_round_tick_o),
      .link_running_o              (link_running_o),
      .link_store_write_valid_o    (link_store_write_valid_o),
      .link_store_write_addr_o     (link_store_write_addr_o),
      .link_build_valid_o          (link_build_valid_o),
      .link_build_erased_o         (link_build_erased_o),
      .link_health_pkt_good_o      (link_health_pkt_good_o),
      .link_health_pkt_crc_o       (link_health_pkt_crc_o),
      .link_health_pkt_stray_o     (link_health_pkt_stray_o),
      .link_health_pkt_duplicate_o (link_health_pkt_duplicate_o),
      .link_health_pkt_late_o      (link_health_pkt_late_o),
      .link_health_replay_request_o(link_health_replay_request_o),
      .link_health_replay_drop_o   (link_health_replay_drop_o),
      .link_health_round_erased_o  (link_health_round_erased_o)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Register the settings at the rising edge
  // The test thread writes the settings at the falling edge. A flop between them and the block
  // keeps the block's combinational logic out of the simulator's active region, where Verilator
  // would evaluate it again at every resume of the test thread.
  always @(posedge clk) begin
    drive_q <= '{
        init_done: init_done,
        start: csr_start,
        round_period: csr_round_period,
        miss_rounds: csr_miss_rounds,
        retry_rounds: csr_retry_rounds,
        replay_deadline: csr_replay_deadline,
        ahead_rounds: csr_ahead_rounds,
        live: layout_live,
        alloc_round: layout_alloc_round,
        measure_valid: layout_measure_valid,
        measure_round: layout_measure_round,
        later: layout_later
    };
  end

  // Round arithmetic modulo 2^24
  function automatic bit newer(input round_t a, input round_t b);
    return link_model_c::newer(a, b);
  endfunction

  function automatic bit reached(input round_t r, input round_t x);
    return link_model_c::reached(r, x);
  endfunction

  // Tile live in a round as the layout inputs state it
  function automatic bit chip_live(input int unsigned tile, input round_t round);
    if (drive_q.later[tile][0].valid && reached(drive_q.later[tile][0].alloc_round, round)) begin
      return 1'b1;
    end
    if (!drive_q.live[tile] || !reached(drive_q.alloc_round[tile], round)) begin
      return 1'b0;
    end
    return !drive_q.measure_valid[tile] || reached(round, drive_q.measure_round[tile]);
  endfunction

  function automatic void tb_check(input bit condition, input string message);
    tb_checks++;
    if (!condition) begin
      tb_errors++;
      $display("ERROR cycle %0d [%s]: %s", cycle, test_name, message);
    end
  endfunction

  // Feed the model with everything seen at this edge
  always @(posedge clk) begin
    sample.cycle = cycle;
    sample.in_reset = !rst_n;
    sample.init_done = drive_q.init_done;
    sample.syn_fire = syn_tvalid && syn_tready;
    sample.syn_data = syn_tdata;
    sample.syn_last = syn_tlast;
    sample.syn_ready = syn_tready;
    sample.replay_fire = replay_tvalid && replay_tready;
    sample.replay_data = replay_tdata;
    sample.round = link_round;
    sample.tick = link_round_tick;
    sample.running = link_running;
    sample.period = int'(drive_q.round_period);
    sample.miss_rounds = int'(drive_q.miss_rounds);
    sample.retry_rounds = int'(drive_q.retry_rounds);
    sample.replay_deadline = int'(drive_q.replay_deadline);
    sample.ahead_rounds = int'(drive_q.ahead_rounds);
    for (int t = 0; t < NUM_TILES; t++) begin
      sample.live[t] = drive_q.live[t];
      sample.alloc_round[t] = drive_q.alloc_round[t];
      sample.measure_valid[t] = drive_q.measure_valid[t];
      sample.measure_round[t] = drive_q.measure_round[t];
      sample.later[t] = drive_q.later[t];
      sample.released[t] = newer(sched_released[t], build_released[t]) ? build_released[t] :
          sched_released[t];
      sample.abort[t] = sched_abort[t];
      sample.abort_round[t] = sched_abort_round[t];
      sample.write_fire[t] = write_valid[t] && write_ready[t];
      sample.write_valid[t] = write_valid[t];
      sample.write_ready[t] = write_ready[t];
      sample.write_addr[t] = write_addr[t];
      sample.write_data[t] = write_data[t];
      sample.build_valid[t] = build_valid[t];
      sample.build_erased[t] = build_erased[t];
    end
    sample.pkt_good = pkt_good;
    sample.pkt_crc = pkt_crc;
    sample.pkt_stray = pkt_stray;
    sample.pkt_duplicate = pkt_duplicate;
    sample.pkt_late = pkt_late;
    sample.replay_request = replay_request;
    sample.replay_drop = replay_drop;
    sample.round_erased = round_erased;
    model.verbose = cycle >= verbose_from && cycle <= verbose_to;
    model.step(sample);

    // A correct stream is never stalled after the sweep
    if (rst_n && require_ready && drive_q.init_done && cycle >= ready_from_cycle) begin
      tb_checks++;
      if (!syn_tready) begin
        tb_check(1'b0, "syn_tready_o low on a correct stream");
      end
    end

    // Progress
    if (rst_n && link_round != model.prev_round && int'(link_round) % ProgressRounds == 0
        && link_round != 0) begin
      $display("[%s] cycle %0d: round %0d, %0d checks, %0d errors", test_name, cycle, link_round,
               model.checks + tb_checks, model.errors + tb_errors);
    end

    // Watchdog
    if (watchdog_cycle > 0 && cycle >= watchdog_cycle && !watchdog_fired) begin
      watchdog_fired = 1'b1;
      tb_check(1'b0, $sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // Drive the syndrome stream from the front end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_tvalid <= 1'b0;
      syn_tlast  <= 1'b0;
      tx_packet = null;
      tx_beat   = 0;
    end else begin
      if (syn_tvalid && syn_tready) begin
        tx_beat++;
        if (tx_beat == tx_packet.total_beats()) begin
          frontend.packet_left(tx_packet);
          tx_packet = null;
          tx_beat   = 0;
        end
      end
      if (stream_enable) begin
        frontend.tick(cycle);
      end
      if (tx_packet == null && stream_enable) begin
        tx_packet = frontend.next_packet(cycle);
        tx_beat   = 0;
      end

      // Hold a beat until it is taken, and insert gaps between beats
      if (syn_tvalid && !syn_tready) begin
        // keep the beat
      end else if (tx_packet != null && tx_packet.beat_allowed(
              tx_beat, cycle
          ) && $urandom_range(
              999
          ) >= valid_gap_ppt) begin
        syn_tvalid <= 1'b1;
        syn_tdata  <= tx_packet.beat_data(tx_beat);
        syn_tlast  <= tx_packet.beat_last(tx_beat);
      end else begin
        syn_tvalid <= 1'b0;
        syn_tlast  <= 1'b0;
        syn_tdata  <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // Replay port, store port and release pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_tready <= 1'b0;
      write_ready   <= '0;
      for (int t = 0; t < NUM_TILES; t++) begin
        build_released[t] <= '1;
        sched_released[t] <= '1;
        abort_wait[t] = 0;
      end
    end else begin
      if (replay_tvalid && replay_tready) begin
        replay_words.push_back(replay_tdata);
        replay_word_cycles.push_back(cycle);
        if (replay_service) begin
          frontend.request(cycle, replay_tdata);
        end
      end
      replay_tready <= ($urandom_range(999) < replay_ready_ppt);
      for (int t = 0; t < NUM_TILES; t++) begin
        round_t next;
        write_ready[t] <= ($urandom_range(999) < store_ready_ppt);

        // Builder consumes resolved rounds in order
        next = build_released[t] + 1;
        if (!build_freeze && reached(
                next, link_round - round_t'(release_lag)
            ) && (!chip_live(
                t, next
            ) || build_valid[t][next[SLOT_W-1:0]] || build_erased[t][next[SLOT_W-1:0]])) begin
          build_released[t] <= next;
        end

        // Scheduler follows the builder, or aborts when asked
        if (sched_abort[t]) begin
          if (!abort_seen[t]) begin
            abort_seen[t] = 1'b1;
            abort_seen_round[t] = sched_abort_round[t];
          end
          abort_wait[t]++;
          if (abort_response && abort_wait[t] >= AbortResponseCycles && newer(
                  sched_abort_round[t], sched_released[t]
              )) begin
            sched_released[t] <= sched_abort_round[t];
            abort_wait[t] = 0;
          end
        end else begin
          abort_wait[t] = 0;
        end
        if (!sched_freeze) begin
          sched_released[t] <= build_released[t];
        end
      end
    end
  end

  // Wait a number of cycles
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until the current round reaches a value and the model has seen it
  task automatic wait_round(input round_t round);
    while (!reached(
        round, link_round
    ) && !watchdog_fired) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // Defaults of every test
  task automatic defaults();
    csr_start = 1'b0;
    csr_round_period = ROUND_PERIOD_RESET;
    csr_miss_rounds = MISS_ROUNDS_RESET;
    csr_retry_rounds = RETRY_ROUNDS_RESET;
    csr_replay_deadline = REPLAY_DEADLINE_RESET;
    csr_ahead_rounds = AHEAD_ROUNDS_RESET;
    layout_live = '0;
    layout_measure_valid = '0;
    layout_later = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      layout_alloc_round[t]   = '0;
      layout_measure_round[t] = '0;
    end
    replay_ready_ppt = 1000;
    store_ready_ppt = 1000;
    valid_gap_ppt = 0;
    replay_service = 1'b1;
    stream_enable = 1'b0;
    release_lag = 8;
    build_freeze = 1'b0;
    sched_freeze = 1'b0;
    abort_response = 1'b1;
    require_ready = 1'b0;
    ready_from_cycle = 0;
    frontend = new();
  endtask

  // Reset the block and end the sweep
  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    stream_enable = 1'b0;
    wait_cycles(ResetCycles);
    rst_n = 1'b1;
    wait_cycles(InitCycles);
    init_done = 1'b1;
    @(negedge clk);
  endtask

  // Begin a test case
  task automatic begin_test(input string name, input longint watchdog);
    test_name = name;
    $display("[%s] start", name);
    tb_errors = 0;
    tb_checks = 0;
    watchdog_fired = 1'b0;
    replay_words.delete();
    replay_word_cycles.delete();
    for (int t = 0; t < NUM_TILES; t++) begin
      abort_seen[t] = 1'b0;
      abort_seen_round[t] = '0;
    end
    defaults();
    model.clear_stats();
    reset_block();
    watchdog_cycle = cycle + watchdog;
  endtask

  // Allocate tiles from round alloc to round measure with random distances
  task automatic allocate(input logic [NUM_TILES-1:0] tiles, input round_t alloc,
                          input round_t measure, input bit with_measure);
    for (int t = 0; t < NUM_TILES; t++) begin
      if (tiles[t]) begin
        int unsigned distance;
        distance = 3 + 2 * $urandom_range(5);
        layout_live[t] = 1'b1;
        layout_alloc_round[t] = alloc;
        layout_measure_valid[t] = with_measure;
        layout_measure_round[t] = measure;
        frontend.distance[t] = distance;
        frontend.alloc_round[t] = alloc;
        frontend.measure_valid[t] = with_measure;
        frontend.measure_round[t] = measure;
      end
    end
  endtask

  // Start the timer and the stream of rounds first to last
  task automatic start_stream(input round_t first, input round_t last, input int unsigned offset);
    csr_start = 1'b1;
    frontend.first_round = first;
    frontend.next_round = first;
    frontend.last_round = last;
    frontend.start_cycle = cycle + longint'(offset);
    stream_enable = 1'b1;
  endtask

  // Wait until the stream has been sent and every reaction has ended
  task automatic drain(input round_t last);
    int unsigned quiet;
    while (!frontend.done() && !watchdog_fired) begin
      @(negedge clk);
    end
    wait_round(last + round_t'(csr_replay_deadline) + 2);
    replay_ready_ppt = 1000;
    quiet = 0;
    while (quiet < 2 * IssueWindow && !watchdog_fired) begin
      bit settled;
      @(negedge clk);
      settled = model.idle() && !replay_tvalid && tx_packet == null;
      if (settled && frontend.outgoing.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // End a test case and count it
  task automatic end_test();
    int checks;
    int errors;
    model.final_checks();
    checks = model.checks + tb_checks;
    errors = model.errors + tb_errors;
    total_checks += checks;
    $display("[%s] %s", test_name, model.summary());
    $display("[%s] front end: %0d faults, %0d requests seen, %0d ignored, %0d lost, %0d replays",
             test_name, frontend.faults_injected, frontend.requests_seen,
             frontend.requests_ignored, frontend.requests_lost, frontend.replays_sent);
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("[%s] PASS, %0d checks", test_name, checks);
    end else begin
      failed++;
      if (checks == 0) begin
        $display("[%s] FAIL, no check was made", test_name);
      end else begin
        $display("[%s] FAIL, %0d errors in %0d checks", test_name, errors, checks);
      end
    end
    watchdog_cycle = 0;
    stream_enable  = 1'b0;
  endtask

  // Count the verdicts of one kind in the log
  function automatic int unsigned count_verdicts(input verdict_e verdict);
    return model.verdict_count[verdict];
  endfunction

  // Count replay words for one tile-round
  function automatic int unsigned count_words(input int unsigned tile, input round_t round);
    int unsigned count;
    count = 0;
    foreach (replay_words[i]) begin
      if (int'(replay_words[i].tile) == tile && replay_words[i].round == round) begin
        count++;
      end
    end
    return count;
  endfunction

  // Reference CRC values
  task automatic test_crc_reference();
    byte unsigned text[$];
    packet_bits_t bits;
    payload_t payload;
    test_name = "crc_reference";
    $display("[%s] start", test_name);
    tb_errors = 0;
    tb_checks = 0;
    model.clear_stats();
    text = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    tb_check(crc32_bytes(text) == 32'hCBF4_3926, $sformatf(
             "crc32(\"123456789\") = %h, expected cbf43926", crc32_bytes(text)));

    // Example packet of the interface specification
    payload = '0;
    payload[PAY_STAB_Z_LSB+PKT_STAB_STRIDE*1+0] = 1'b1;
    bits = build_packet_bits(4'd2, PKT_SYNDROME, 1'b0, 16'h0123, payload);
    tb_check(bits[127:0] == 128'h00000000000000400000000001230012, $sformatf(
             "example beat 0 %h", bits[127:0]));
    tb_check(bits[511:384] == 128'hd1422785000000000000000000000000, $sformatf(
             "example beat 3 %h", bits[511:384]));
    tb_check(crc_good(bits), "example packet CRC");
    end_test();
  endtask

  // Stream of 8 tiles with the given faults, drained at the end
  task automatic run_stream(input int unsigned rounds, input real period_cycles,
                            input int unsigned jitter);
    round_t last;
    last = round_t'(rounds - 1);
    allocate('1, '0, last, 1'b1);
    frontend.period_cycles = period_cycles;
    frontend.jitter_cycles = jitter;
    start_stream('0, last, 100);
    drain(last);
  endtask

  task automatic test_clean();
    begin_test("clean", DefaultWatchdogCycles);
    require_ready = 1'b1;
    ready_from_cycle = cycle + 2;
    run_stream(200, 480.0, 0);
    require_ready = 1'b0;
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    tb_check(count_verdicts(VERDICT_GOOD) == 200 * NUM_TILES, $sformatf(
             "%0d good packets, expected %0d", count_verdicts(VERDICT_GOOD), 200 * NUM_TILES));
    tb_check(count_verdicts(VERDICT_LATE) == 0 && count_verdicts(VERDICT_CRC
             ) == 0 && count_verdicts(VERDICT_STRAY) == 0, "drops on a clean stream");
    tb_check(model.requests_issued == 0 && replay_words.size() == 0, $sformatf(
             "%0d replay requests on a clean stream", model.requests_issued));
    end_test();
  endtask

  task automatic test_corrupt();
    begin_test("corrupt", DefaultWatchdogCycles);
    frontend.corrupt_ppt = 10;
    run_stream(200, 480.0, 0);
    tb_check(count_verdicts(VERDICT_CRC) > 0, "no corrupted packet was sent");
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    end_test();
  endtask

  task automatic test_lost();
    begin_test("lost", DefaultWatchdogCycles);
    frontend.lose_ppt = 30;
    run_stream(200, 480.0, 0);
    tb_check(frontend.faults_injected > 0, "no packet was lost");
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    tb_check(count_verdicts(VERDICT_GOOD) == 200 * NUM_TILES, $sformatf(
             "%0d good packets, expected %0d", count_verdicts(VERDICT_GOOD), 200 * NUM_TILES));
    end_test();
  endtask

  task automatic test_replay_deadline();
    begin_test("replay_deadline", DefaultWatchdogCycles);
    frontend.lose_ppt = 20;
    frontend.replay_delay_min = 7 * 480;
    frontend.replay_delay_max = 7 * 480 + 200;
    release_lag = 12;
    run_stream(120, 480.0, 0);
    tb_check(model.erasures > 0, "no round erased");
    tb_check(count_verdicts(VERDICT_LATE) > 0, "no late copy dropped");
    end_test();
  endtask

  task automatic test_duplicate();
    begin_test("duplicate", DefaultWatchdogCycles);
    frontend.duplicate_ppt = 50;
    frontend.delay_ppt = 50;
    frontend.delay_min = 1;
    frontend.delay_max = 400;
    run_stream(200, 480.0, 0);
    tb_check(count_verdicts(VERDICT_DUPLICATE) > 0, "no duplicate dropped");
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    end_test();
  endtask

  task automatic test_reorder();
    begin_test("reorder", DefaultWatchdogCycles);
    frontend.delay_ppt = 100;
    frontend.delay_min = 1;
    frontend.delay_max = 900;
    frontend.jitter_cycles = 60;
    run_stream(150, 480.0, 60);
    end_test();
  endtask

  // Stray tiles, kinds, tile states and rounds outside the window
  task automatic test_stray();
    round_t last;
    begin_test("stray", DefaultWatchdogCycles);
    last = 119;
    allocate(8'h0F, '0, last, 1'b1);
    allocate(8'h10, 40, 90, 1'b1);
    allocate(8'h20, 20, 60, 1'b1);

    // Front end believes other live ranges
    frontend.alloc_round[4] = 30;
    frontend.measure_round[5] = 70;
    frontend.distance[6] = 5;
    frontend.alloc_round[6] = 10;
    frontend.measure_valid[6] = 1'b1;
    frontend.measure_round[6] = 30;
    start_stream('0, last, 100);
    for (int unsigned r = 2; r < 110; r += 3) begin
      packet_c  packet;
      payload_t payload;
      round_t   cur;
      wait_round(round_t'(r));
      wait_cycles($urandom_range(400, 100));
      cur = link_round;
      payload = random_syndrome_payload(3);
      case (r % 8)
        0: packet = new(4'(8 + $urandom_range(7)), PKT_SYNDROME, 1'b0, cur, payload);
        1: packet = new(4'd0, 4'($urandom_range(15, 3)), 1'b0, cur, payload);
        2: packet = new(4'd1, 4'd0, 1'b0, cur - 1, payload);
        3: packet = new(4'd7, PKT_SYNDROME, 1'b0, cur + 1, payload);
        4: packet = new(4'd2, PKT_READOUT, 1'b0, cur - 3, payload);
        5: packet = new(4'd3, PKT_SYNDROME, 1'b0, cur + round_t'(3 + $urandom_range(20)), payload);
        6: packet = new(4'd7, PKT_SYNDROME, 1'b0, cur + round_t'(3 + $urandom_range(20)), payload);
        default:
        packet = new(4'd0, PKT_SYNDROME, 1'b0, cur - round_t'(7 + $urandom_range(30)), payload);
      endcase
      packet.release_cycle = cycle;
      frontend.enqueue(packet);
    end
    drain(last);
    tb_check(count_verdicts(VERDICT_STRAY) > 20, $sformatf(
             "only %0d stray packets", count_verdicts(VERDICT_STRAY)));
    tb_check(count_verdicts(VERDICT_LATE) >= 5, $sformatf(
             "only %0d late packets", count_verdicts(VERDICT_LATE)));
    end_test();
  endtask

  // Replay queue full for a long stretch
  task automatic test_queue_full();
    begin_test("queue_full", DefaultWatchdogCycles);
    frontend.lose_ppt = 80;
    allocate('1, '0, 99, 1'b1);
    start_stream('0, 99, 100);
    wait_round(20);
    replay_ready_ppt = 0;
    wait_round(45);
    replay_ready_ppt = 1000;
    drain(99);
    tb_check(model.requests_dropped > 0, "no request dropped");
    tb_check(model.erasures > 0, "no round erased");
    end_test();
  endtask

  // Chip clock fast and slow against the stream, 8 tiles
  task automatic test_drift(input string name, input real period_cycles);
    begin_test(name, DefaultWatchdogCycles);
    run_stream(200, period_cycles, 20);
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    tb_check(count_verdicts(VERDICT_LATE) == 0, $sformatf(
             "%0d packets dropped as late", count_verdicts(VERDICT_LATE)));
    tb_check(count_verdicts(VERDICT_GOOD) == 200 * NUM_TILES, $sformatf(
             "%0d good packets, expected %0d", count_verdicts(VERDICT_GOOD), 200 * NUM_TILES));
    end_test();
  endtask

  // T1: one tile, free-running against a drifting stream with jitter
  task automatic test_t1(input string name, input real period_cycles);
    round_t last;
    begin_test(name, 4 * 2000 * 500);
    last = 1999;
    allocate(8'h01, '0, last, 1'b1);
    frontend.period_cycles = period_cycles;
    frontend.jitter_cycles = 40;
    start_stream('0, last, 100);
    drain(last);
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    tb_check(count_verdicts(VERDICT_LATE) == 0, $sformatf(
             "%0d packets dropped as late", count_verdicts(VERDICT_LATE)));
    foreach (model.verdict_log[i]) begin
      if (model.verdict_log[i].verdict == VERDICT_GOOD && !model.verdict_log[i].replay) begin
        round_t r;
        r = model.verdict_log[i].round;
        tb_check(model.verdict_log[i].cur_at_end == r || model.verdict_log[i].cur_at_end == r + 1,
                 $sformatf(
                 "packet %0h accepted at current round %0h", r, model.verdict_log[i].cur_at_end));
      end
    end
    end_test();
  endtask

  // T1 as planned: no request after the first rounds, with either chip clock
  task automatic test_t1_no_requests();
    round_t last;
    int unsigned late_requests;
    begin_test("t1_no_requests", 2 * 300 * 600);
    last = 299;
    for (int run = 0; run < 2; run++) begin
      if (run == 1) begin
        defaults();
        reset_block();
      end
      allocate(8'h01, '0, last, 1'b1);
      frontend.period_cycles = (run == 0) ? 470.0 : 490.0;
      frontend.jitter_cycles = 40;
      start_stream('0, last, 100);
      drain(last);
      late_requests = 0;
      foreach (replay_words[i]) begin
        if (replay_words[i].round >= 10) begin
          late_requests++;
        end
      end
      tb_check(
          late_requests == 0, $sformatf(
          "front end period %0d: %0d requests after round 10", (run == 0) ? 470 : 490, late_requests
          ));
      replay_words.delete();
    end
    end_test();
  endtask

  // Count the first transmissions from a round on that end out of step with the timer
  function automatic int unsigned count_misaligned(input round_t first);
    int unsigned count;
    count = 0;
    foreach (model.verdict_log[i]) begin
      verdict_log_t entry;
      entry = model.verdict_log[i];
      if (!entry.replay && entry.tile == 0 && !newer(
              first, entry.round
          ) && entry.cur_at_end != entry.round && entry.cur_at_end != entry.round + 1) begin
        count++;
      end
    end
    return count;
  endfunction

  // Count the replay words from a round on
  function automatic int unsigned count_words_from(input round_t first);
    int unsigned count;
    count = 0;
    foreach (replay_words[i]) begin
      if (!newer(first, replay_words[i].round)) begin
        count++;
      end
    end
    return count;
  endfunction

  // End cycle of the last first transmission of a round
  function automatic longint last_first_end(input round_t round);
    longint found;
    found = -1;
    foreach (model.verdict_log[i]) begin
      if (!model.verdict_log[i].replay && model.verdict_log[i].tile == 0 &&
          model.verdict_log[i].round == round) begin
        found = model.verdict_log[i].end_cycle;
      end
    end
    return found;
  endfunction

  // T2: the fast chip runs two or more rounds ahead over a gap, then waits for the stream
  task automatic test_t2(input string name, input int unsigned gap_rounds);
    round_t last;
    round_t resume;
    round_t aligned_from;
    int unsigned behind;
    begin_test(name, 8_000_000);
    resume = round_t'(100 + gap_rounds);
    last   = resume + 249;
    allocate(8'h01, '0, last, 1'b1);
    frontend.period_cycles = 490.0;
    frontend.jitter_cycles = 0;
    frontend.gap_enable = 1'b1;
    frontend.gap_first = 100;
    frontend.gap_last = resume - 1;
    start_stream('0, last, 100);
    drain(last);

    // The first packets after the gap end two or more rounds behind the timer
    behind = 0;
    foreach (model.verdict_log[i]) begin
      if (!model.verdict_log[i].replay && !newer(
              resume, model.verdict_log[i].round
          ) && newer(
              model.verdict_log[i].cur_at_end, model.verdict_log[i].round + 1
          )) begin
        behind++;
      end
    end
    tb_check(behind > 0, "no packet ended two rounds behind the timer after the gap");
    $display("[%s] %0d first transmissions ended with r + 1 older than the current round",
             test_name, behind);

    // Find the first round from which the stream and the timer agree again
    aligned_from = resume;
    while (count_misaligned(
        aligned_from
    ) != 0 && aligned_from < last) begin
      aligned_from++;
    end
    $display("[%s] aligned again from round %0d", test_name, aligned_from);
    tb_check(!newer(aligned_from, resume + 6), $sformatf(
             "timer aligned only from round %0d", aligned_from));

    // Only the gap is erased, and nothing after the gap is dropped or requested once aligned
    tb_check(model.erasures == gap_rounds, $sformatf(
             "%0d rounds erased, expected %0d", model.erasures, gap_rounds));
    tb_check(count_verdicts(VERDICT_GOOD) == 350, $sformatf(
             "%0d good packets, expected 350", count_verdicts(VERDICT_GOOD)));
    tb_check(count_verdicts(VERDICT_LATE) == 0 && count_verdicts(VERDICT_STRAY) == 0, $sformatf(
             "%0d late and %0d stray packets",
             count_verdicts(
                 VERDICT_LATE
             ),
             count_verdicts(
                 VERDICT_STRAY
             )
             ));
    tb_check(count_words_from(aligned_from) == 0, $sformatf(
             "%0d requests once aligned", count_words_from(aligned_from)));
    end_test();
  endtask

  // T2 with a slow chip: the timer falls behind the receive window and jumps forward
  task automatic test_t2_slow();
    round_t last;
    int unsigned ahead_drops;
    begin_test("t2_gap_slow", 6_000_000);
    last = 399;
    allocate(8'h01, '0, last, 1'b1);
    frontend.period_cycles = 470.0;
    frontend.jitter_cycles = 0;
    frontend.gap_enable = 1'b1;
    frontend.gap_first = 100;
    frontend.gap_last = 299;
    start_stream('0, last, 100);
    drain(last);

    // The first packet after the gap lies beyond the window; it is dropped but moves the timer
    ahead_drops = 0;
    foreach (model.verdict_log[i]) begin
      verdict_log_t entry;
      entry = model.verdict_log[i];
      if (!entry.replay && entry.round == 300) begin
        tb_check(entry.verdict == VERDICT_LATE && newer(
                 entry.round, entry.cur_at_end + round_t'(csr_ahead_rounds)), $sformatf(
                 "first packet after the gap ended at current round %0h with verdict %s",
                 entry.cur_at_end,
                 link_model_c::verdict_name(
                     entry.verdict
                 )
                 ));
        ahead_drops++;
      end
    end
    tb_check(ahead_drops == 1, $sformatf("%0d first transmissions of round 300", ahead_drops));
    tb_check(count_misaligned(301) == 0, $sformatf(
             "%0d packets out of step after the jump", count_misaligned(301)));

    // Its replay fills the round; only the gap is erased
    tb_check(model.verdicts_of(0, 300, VERDICT_GOOD) == 1, "round 300 not filled by its replay");
    tb_check(model.erasures == 200, $sformatf("%0d rounds erased, expected 200", model.erasures));
    tb_check(count_verdicts(VERDICT_GOOD) == 200, $sformatf(
             "%0d good packets, expected 200", count_verdicts(VERDICT_GOOD)));
    tb_check(count_verdicts(VERDICT_LATE) == 1, $sformatf(
             "%0d late packets, expected 1", count_verdicts(VERDICT_LATE)));
    tb_check(count_words_from(301) == 0, $sformatf(
             "%0d requests after round 300", count_words_from(301)));
    end_test();
  endtask

  // T2 with stale packets: old first transmissions and replays never pull the timer back
  task automatic test_t2_stale();
    packet_c packet;
    longint  expected;
    longint  end_cycle;
    begin_test("t2_stale", DefaultWatchdogCycles);
    allocate(8'h01, '0, 80, 1'b1);
    frontend.gap_enable = 1'b1;
    frontend.gap_first  = 20;
    frontend.gap_last   = 39;
    start_stream('0, 80, 100);

    // One free tick: a stale first transmission and one beyond the window leave the timer alone
    wait_round(21);
    wait_cycles(100);
    expected = model.next_tick();
    packet = new(4'd0, PKT_SYNDROME, 1'b0, 16, random_syndrome_payload(0));
    packet.release_cycle = cycle;
    frontend.enqueue(packet);
    packet = new(4'd0, PKT_SYNDROME, 1'b0, 25, random_syndrome_payload(0));
    packet.release_cycle = cycle;
    frontend.enqueue(packet);
    wait_round(22);
    tb_check(expected > 0 && model.last_change_cycle == expected, $sformatf(
             "tick after stale packets at %0d, expected %0d", model.last_change_cycle, expected));
    tb_check(model.verdicts_of(0, 25, VERDICT_LATE) == 1, "packet beyond the window not late");

    // Coasting: a replay of an old round leaves the timer alone
    wait_round(23);
    wait_cycles(100);
    expected = model.next_tick();
    packet = new(4'd0, PKT_SYNDROME, 1'b1, 17, random_syndrome_payload(0));
    packet.release_cycle = cycle;
    frontend.enqueue(packet);
    wait_round(24);
    tb_check(expected > 0 && model.last_change_cycle == expected, $sformatf(
             "tick after a replay at %0d, expected %0d", model.last_change_cycle, expected));

    // Coasting: a first transmission of round 21 makes the timer wait two periods for round 24
    wait_cycles(100);
    packet = new(4'd0, PKT_SYNDROME, 1'b0, 21, random_syndrome_payload(0));
    packet.release_cycle = cycle;
    frontend.enqueue(packet);
    wait_round(25);
    end_cycle = last_first_end(21);
    expected  = end_cycle + longint'(model.learned_delay) + 3 * longint'(csr_round_period);
    tb_check(end_cycle > 0 && model.learned_delay > 0 && model.last_change_cycle == expected,
             $sformatf("tick after a hold at %0d, expected %0d", model.last_change_cycle, expected
             ));
    drain(80);

    // Round 21 of the gap is filled by the packet that held the timer
    tb_check(model.verdicts_of(0, 21, VERDICT_GOOD) == 1, "round 21 not filled");
    tb_check(model.erasures == 19, $sformatf("%0d rounds erased, expected 19", model.erasures));
    tb_check(count_verdicts(VERDICT_GOOD) == 62, $sformatf(
             "%0d good packets, expected 62", count_verdicts(VERDICT_GOOD)));
    tb_check(count_misaligned(41) == 0, $sformatf(
             "%0d packets out of step after the gap", count_misaligned(41)));
    end_test();
  endtask

  // T3: a replay overtakes the first transmission, which still anchors
  task automatic test_t3();
    round_t r;
    longint original_end;
    longint expected_tick;
    plan_t  hold;
    begin_test("t3_overtake", DefaultWatchdogCycles);

    // With MISS_ROUNDS 2 the replay comes after the last round in which the original can anchor
    csr_miss_rounds = 4'd1;
    r = 20;
    allocate(8'h01, '0, 40, 1'b1);
    frontend.replay_delay_min = 20;
    frontend.replay_delay_max = 20;
    hold = '{
        lose: 1'b0,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 300,
        hold: 0,
        lose_replays: 1'b0
    };
    frontend.plan[frontend_c::key(0, r)] = hold;
    frontend.gap_enable = 1'b1;
    frontend.gap_first = r + 1;
    frontend.gap_last = r + 3;
    start_stream('0, 40, 100);

    // Wait for the replay and then the original
    while (model.verdicts_of(
        0, r, VERDICT_DUPLICATE
    ) == 0 && !watchdog_fired) begin
      @(negedge clk);
    end
    tb_check(model.verdicts_of(0, r, VERDICT_GOOD) == 1, "replay did not fill the round");
    original_end = -1;
    foreach (model.verdict_log[i]) begin
      verdict_log_t entry;
      entry = model.verdict_log[i];
      if (entry.tile == 0 && entry.round == r && entry.verdict == VERDICT_DUPLICATE
          && !entry.replay) begin
        original_end = model.verdict_log[i].end_cycle;
        tb_check(model.verdict_log[i].cur_at_end == r + 1, $sformatf(
                 "original ended at current round %0h", model.verdict_log[i].cur_at_end));
      end
    end
    tb_check(original_end >= 0, "original was not dropped as a duplicate");

    // A second original for the same current round does not anchor again
    begin
      packet_c copy;
      copy = new(
          4'd0,
          frontend.history_kind[frontend_c::key(
              0, r
          )],
          1'b0,
          r,
          frontend.history[frontend_c::key(
              0, r
          )]
      );
      copy.release_cycle = cycle;
      frontend.enqueue(copy);
    end

    // The next tick comes one period after the anchor
    wait_round(r + 2);
    expected_tick = original_end + longint'(model.learned_delay) + longint'(csr_round_period);
    tb_check(model.learned_delay > 0 && model.last_change_cycle == expected_tick, $sformatf(
             "tick at cycle %0d, expected %0d (anchor delay %0d)",
             model.last_change_cycle,
             expected_tick,
             model.learned_delay
             ));
    drain(40);
    end_test();
  endtask

  // T4: a request for a round not yet sent is ignored, the round arrives later
  task automatic test_t4();
    round_t r;
    plan_t  hold;
    begin_test("t4_unsent", DefaultWatchdogCycles);
    r = 15;
    allocate(8'h03, '0, 40, 1'b1);
    hold = '{
        lose: 1'b0,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 0,
        hold: 0,
        lose_replays: 1'b0
    };
    hold.hold = longint'(csr_miss_rounds) * 480 + 240;
    frontend.plan[frontend_c::key(0, r)] = hold;
    start_stream('0, 40, 100);
    drain(40);
    tb_check(count_words(0, r) > 0, "no request for the held round");
    tb_check(frontend.requests_ignored > 0, "front end ignored no request");
    tb_check(model.verdicts_of(0, r, VERDICT_GOOD) == 1, "held round not received once");
    tb_check(model.state_of(0, r) != SLOT_ERASED, "held round erased");
    end_test();
  endtask

  // T5: erasure and packets ahead while the builder lags
  task automatic test_t5();
    round_t r;
    plan_t  lost;
    begin_test("t5_ring", DefaultWatchdogCycles);
    r = 30;
    allocate(8'h01, '0, 60, 1'b1);
    release_lag = 40;
    store_ready_ppt = 300;
    lost = '{
        lose: 1'b1,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 0,
        hold: 0,
        lose_replays: 1'b1
    };
    frontend.plan[frontend_c::key(0, r)] = lost;
    frontend.gap_enable = 1'b1;
    frontend.gap_first = r + 6;
    frontend.gap_last = r + 8;
    start_stream('0, 60, 100);

    // Send r + 6 to r + 8 together once the deadline of r has come
    wait_round(r + 6);
    for (int k = 6; k <= 8; k++) begin
      packet_c packet;
      packet = frontend.make_first(0, r + round_t'(k));
      packet.first_transmission = 1'b1;
      packet.release_cycle = cycle;
      frontend.enqueue(packet);
    end
    drain(60);
    tb_check(model.state_of(0, r) == SLOT_ERASED, "missing round not erased");
    tb_check(!abort_seen[0], "ring abort requested");
    end_test();
  endtask

  // T6: a packet whose header comes just before the deadline
  task automatic test_t6(input string name, input bit good_crc);
    round_t  r;
    plan_t   lost;
    longint  boundary;
    packet_c packet;
    begin_test(name, DefaultWatchdogCycles);
    r = 20;
    allocate(8'h01, '0, 60, 1'b1);
    lost = '{
        lose: 1'b1,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 0,
        hold: 0,
        lose_replays: 1'b1
    };
    frontend.plan[frontend_c::key(0, r)] = lost;
    frontend.gap_enable = 1'b1;
    frontend.gap_first = r + 5;
    frontend.gap_last = r + 8;
    start_stream('0, 60, 100);

    // Place the header two edges before the tick to r + 6
    wait_round(r + 5);
    wait_cycles(20);
    boundary = model.next_tick();
    tb_check(boundary > cycle + 10, $sformatf("tick to r + 6 not predictable (%0d)", boundary));
    packet = new(
        4'd0,
        frontend.history_kind[frontend_c::key(
            0, r
        )],
        1'b0,
        r,
        frontend.history[frontend_c::key(
            0, r
        )]
    );
    if (!good_crc) begin
      packet.bits[PKT_CRC_LSB] = ~packet.bits[PKT_CRC_LSB];
    end
    packet.release_cycle = boundary - 3;
    packet.beat_cycle[0] = boundary - 3;
    packet.beat_cycle[1] = boundary + 2;
    packet.beat_cycle[2] = boundary + 2;
    packet.beat_cycle[3] = boundary + 2;
    frontend.enqueue(packet);
    wait_round(r + 7);
    if (good_crc) begin
      tb_check(model.verdicts_of(0, r, VERDICT_GOOD) == 1, "packet at the deadline not accepted");
      tb_check(model.state_of(0, r) == SLOT_VALID, "round at the deadline not valid");
    end else begin
      tb_check(model.verdicts_of(0, r, VERDICT_CRC) == 1, "bad packet not counted");
      tb_check(model.state_of(0, r) == SLOT_ERASED, "round not erased after the bad CRC");
    end
    drain(60);
    end_test();
  endtask

  // The receive window uses the round of the cycle of the first beat
  task automatic test_window_first_beat();
    round_t  cur;
    longint  boundary;
    packet_c packet;
    begin_test("window_first_beat", DefaultWatchdogCycles);
    allocate(8'h01, '0, 60, 1'b1);
    frontend.gap_enable = 1'b1;
    frontend.gap_first  = 20;
    frontend.gap_last   = 60;
    start_stream('0, 60, 100);

    // First beat before the tick to cur + 1, last beat after it
    wait_round(21);
    wait_cycles(20);
    cur = link_round;
    boundary = model.next_tick();
    tb_check(boundary > cycle + 10, $sformatf("next tick not predictable (%0d)", boundary));
    packet = frontend.make_first(0, cur + 3);
    packet.first_transmission = 1'b1;
    packet.release_cycle = boundary - 3;
    packet.beat_cycle[0] = boundary - 3;
    packet.beat_cycle[1] = boundary + 2;
    packet.beat_cycle[2] = boundary + 2;
    packet.beat_cycle[3] = boundary + 2;
    frontend.enqueue(packet);
    wait_round(cur + 2);
    wait_cycles(20);
    tb_check(model.verdicts_of(0, cur + 3, VERDICT_LATE) == 1,
             "packet outside the window at its first beat not dropped as late");
    tb_check(model.verdicts_of(0, cur + 3, VERDICT_GOOD) == 0,
             "packet outside the window at its first beat accepted");
    drain(60);
    end_test();
  endtask

  // T7: a copy of a released round is late, and its slot serves round r + 64
  task automatic test_t7();
    round_t  r;
    packet_c packet;
    begin_test("t7_release", DefaultWatchdogCycles);
    r = 20;
    allocate(8'h01, '0, 99, 1'b1);
    release_lag = 0;
    start_stream('0, 99, 100);
    wait_round(r + 3);
    tb_check(reached(r, build_released[0]) && reached(r, sched_released[0]),
             "round r not released");
    packet = new(
        4'd0,
        frontend.history_kind[frontend_c::key(
            0, r
        )],
        1'b0,
        r,
        frontend.history[frontend_c::key(
            0, r
        )]
    );
    packet.release_cycle = cycle + 100;
    frontend.enqueue(packet);
    drain(99);
    tb_check(model.verdicts_of(0, r, VERDICT_LATE) == 1, "copy of a released round not late");
    tb_check(model.verdicts_of(0, r + 64, VERDICT_GOOD) == 1, "round r + 64 not accepted");
    end_test();
  endtask

  // T8: a full replay queue drops the requests of a round, which is still erased
  task automatic test_t8();
    round_t r;
    plan_t lost;
    int unsigned drops_before;
    int unsigned request_ages;
    begin_test("t8_full_queue", DefaultWatchdogCycles);
    r = 30;
    allocate('1, '0, 60, 1'b1);
    replay_ready_ppt = 0;
    release_lag = 12;

    // Fill the queue with the requests of lost rounds of other tiles
    lost = '{
        lose: 1'b1,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 0,
        hold: 0,
        lose_replays: 1'b0
    };
    for (int t = 1; t < NUM_TILES; t++) begin
      for (int k = 0; k < 3; k++) begin
        frontend.plan[frontend_c::key(t, 20+round_t'(k))] = lost;
      end
    end
    lost.lose_replays = 1'b1;
    frontend.plan[frontend_c::key(0, r)] = lost;
    start_stream('0, 60, 100);

    // Count the request ages of the register values
    request_ages = 0;
    for (
        int age = int'(csr_miss_rounds);
        age < int'(csr_replay_deadline);
        age += int'(csr_retry_rounds)
    ) begin
      request_ages++;
    end
    wait_round(r + 1);
    tb_check(model.request_pulses - model.words_out >= ReplayQueueDepth, $sformatf(
             "replay queue holds %0d before round r is due", model.request_pulses - model.words_out
             ));
    drops_before = model.drop_pulses;
    wait_round(r + 6);
    tb_check(model.drop_pulses - drops_before == request_ages, $sformatf(
             "%0d drops for round r, expected %0d", model.drop_pulses - drops_before, request_ages
             ));
    wait_cycles(2 * IssueWindow);
    tb_check(model.state_of(0, r) == SLOT_ERASED, "round r not erased");
    replay_ready_ppt = 1000;
    drain(60);
    tb_check(count_words(0, r) == 0, "request for round r left a full queue");
    end_test();
  endtask

  // T9: copies after an erasure are late and do not anchor
  task automatic test_t9();
    round_t r;
    plan_t  lost;
    begin_test("t9_late_after_erase", DefaultWatchdogCycles);
    r = 20;
    allocate(8'h01, '0, 60, 1'b1);
    release_lag = 12;
    lost = '{
        lose: 1'b1,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 0,
        hold: 0,
        lose_replays: 1'b1
    };
    frontend.plan[frontend_c::key(0, r)] = lost;
    start_stream('0, 60, 100);
    wait_round(r + 6);
    wait_cycles(150);
    for (int k = 0; k < 2; k++) begin
      packet_c packet;
      packet = new(
          4'd0,
          frontend.history_kind[frontend_c::key(
              0, r
          )],
          1'(k),
          r,
          frontend.history[frontend_c::key(
              0, r
          )]
      );
      packet.release_cycle = cycle;
      frontend.enqueue(packet);
    end
    drain(60);
    tb_check(model.state_of(0, r) == SLOT_ERASED, "round r not erased");
    tb_check(model.verdicts_of(0, r, VERDICT_LATE) == 2, $sformatf(
             "%0d late copies of round r", model.verdicts_of(0, r, VERDICT_LATE)));
    end_test();
  endtask

  // T10: a packet of a free tile is stray and leaves the timer alone
  task automatic test_t10();
    packet_c packet;
    longint  tick_before;
    longint  expected;
    begin_test("t10_stray_no_anchor", DefaultWatchdogCycles);
    allocate(8'h01, '0, 40, 1'b1);
    frontend.gap_enable = 1'b1;
    frontend.gap_first  = 15;
    frontend.gap_last   = 17;
    start_stream('0, 40, 100);
    wait_round(16);
    wait_cycles(100);
    expected = model.next_tick();
    packet = new(4'd3, PKT_SYNDROME, 1'b0, link_round + 1, random_syndrome_payload(3));
    packet.release_cycle = cycle;
    frontend.enqueue(packet);
    tick_before = model.last_change_cycle;
    wait_round(link_round + 1);
    tb_check(expected > 0 && model.last_change_cycle == expected, $sformatf(
             "tick at %0d, expected %0d", model.last_change_cycle, expected));
    tb_check(model.verdict_count[VERDICT_STRAY] == 1, "free tile packet not stray");
    drain(40);
    end_test();
  endtask

  // Readout round lost, with the next patch's rounds arriving before it is erased
  task automatic test_patch_change();
    round_t measure;
    round_t last;
    plan_t lost;
    int unsigned early;
    begin_test("patch_change", DefaultWatchdogCycles);
    measure = 40;
    last = 80;
    allocate(8'h01, '0, measure, 1'b1);
    layout_later[0][0].valid = 1'b1;
    layout_later[0][0].alloc_round = measure + 1;
    frontend.next_valid[0] = 1'b1;
    frontend.next_alloc_round[0] = measure + 1;
    lost = '{
        lose: 1'b1,
        corrupt: 1'b0,
        duplicate: 1'b0,
        delay: 0,
        hold: 0,
        lose_replays: 1'b1
    };
    frontend.plan[frontend_c::key(0, measure)] = lost;
    start_stream('0, last, 100);

    // Promote the next patch once the builder has passed the readout round
    while (!reached(
        measure, build_released[0]
    ) && !watchdog_fired) begin
      @(negedge clk);
    end
    early = 0;
    for (round_t r = measure + 1; r != measure + 16; r++) begin
      early += model.verdicts_of(0, r, VERDICT_GOOD);
    end
    layout_measure_valid[0] = 1'b0;
    layout_alloc_round[0] = measure + 1;
    layout_later[0] = '0;
    drain(last);

    tb_check(early >= 2, $sformatf(
             "%0d rounds of the next patch kept before the readout round was built", early));
    tb_check(model.state_of(0, measure) == SLOT_ERASED, "readout round not erased");
    tb_check(count_verdicts(VERDICT_GOOD) == int'(last), $sformatf(
             "%0d good packets, expected %0d", count_verdicts(VERDICT_GOOD), last));
    tb_check(count_verdicts(VERDICT_STRAY) == 0, $sformatf(
             "%0d stray packets", count_verdicts(VERDICT_STRAY)));
    for (round_t r = measure + 1; r != last + 1; r++) begin
      tb_check(model.verdicts_of(0, r, VERDICT_GOOD) == 1, $sformatf("round %0d not kept", r));
    end
    end_test();
  endtask

  // Reset in the middle of a packet and in the middle of traffic
  task automatic test_reset(input string name, input bit mid_packet);
    begin_test(name, DefaultWatchdogCycles);
    frontend.lose_ppt = 30;
    allocate('1, '0, 199, 1'b1);
    start_stream('0, 199, 100);
    wait_round(30);
    if (mid_packet) begin
      while (!(syn_tvalid && tx_beat == 1) && !watchdog_fired) begin
        @(negedge clk);
      end
    end else begin
      wait_cycles($urandom_range(479));
    end
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    init_done = 1'b0;
    stream_enable = 1'b0;
    wait_cycles(ResetCycles);
    tb_check(link_round == 0 && !replay_tvalid && write_valid == '0,
             "outputs not cleared by reset");
    tb_check(build_valid == '0 && build_erased == '0, "slot states not cleared by reset");
    rst_n = 1'b1;
    wait_cycles(InitCycles);
    init_done = 1'b1;
    @(negedge clk);
    frontend.clear();
    csr_start = 1'b0;
    @(negedge clk);
    allocate('1, '0, 59, 1'b1);
    start_stream('0, 59, 100);
    drain(59);
    tb_check(count_verdicts(VERDICT_GOOD) > 0, "no packet after the reset");
    end_test();
  endtask

  // A transfer waits in the first cycle after reset until the sweep ends
  task automatic test_reset_first_cycle();
    packet_c packet;
    begin_test("reset_first_cycle", DefaultWatchdogCycles);
    allocate(8'h01, '0, 30, 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    wait_cycles(ResetCycles);
    frontend.clear();
    frontend.first_round = 0;
    frontend.next_round = 0;
    frontend.last_round = 30;
    frontend.start_cycle = cycle + 1000;
    packet = frontend.make_first(0, 0);
    packet.first_transmission = 1'b1;
    packet.release_cycle = 0;
    frontend.enqueue(packet);
    frontend.next_round = 1;
    csr_start = 1'b1;
    stream_enable = 1'b1;
    rst_n = 1'b1;
    for (int i = 0; i < InitCycles; i++) begin
      @(negedge clk);
      tb_check(!(syn_tvalid && syn_tready), "transfer accepted before init_done");
    end
    tb_check(syn_tvalid, "bench did not offer a transfer");
    init_done = 1'b1;
    drain(30);
    tb_check(model.verdicts_of(0, 0, VERDICT_GOOD) == 1, "first packet not accepted");
    end_test();
  endtask

  task automatic test_replay_backpressure();
    begin_test("replay_backpressure", DefaultWatchdogCycles);
    frontend.lose_ppt = 30;
    frontend.corrupt_ppt = 10;
    replay_ready_ppt = 300;
    run_stream(200, 480.0, 0);
    tb_check(model.erasures == 0, $sformatf("%0d rounds erased", model.erasures));
    end_test();
  endtask

  // Early and missing TLAST
  task automatic test_framing();
    begin_test("framing", DefaultWatchdogCycles);
    allocate('1, '0, 99, 1'b1);
    start_stream('0, 99, 100);
    for (int unsigned r = 3; r < 90; r += 4) begin
      packet_c packet;
      wait_round(round_t'(r));
      wait_cycles($urandom_range(300, 60));
      packet = frontend.make_first($urandom_range(7), link_round - 1);
      if (r % 8 == 3) begin
        packet.set_early_last($urandom_range(3, 1));
      end else begin
        packet.set_missing_last($urandom_range(4, 1));
      end
      packet.release_cycle = cycle;
      frontend.enqueue(packet);
    end
    drain(99);
    tb_check(count_verdicts(VERDICT_CRC) >= 20, $sformatf(
             "%0d malformed packets counted", count_verdicts(VERDICT_CRC)));
    end_test();
  endtask

  // The ring asks for an abort when the scheduler holds its rounds
  task automatic test_ring_abort();
    begin_test("ring_abort", DefaultWatchdogCycles);
    allocate(8'h01, '0, 99, 1'b1);
    sched_freeze = 1'b1;
    model.expect_no_abort = 1'b0;
    start_stream('0, 99, 100);
    drain(99);
    tb_check(abort_seen[0], "no abort request");
    tb_check(abort_seen_round[0] == 0, $sformatf(
             "first abort through round %0h, expected 0", abort_seen_round[0]));
    tb_check(count_verdicts(VERDICT_GOOD) == 100, $sformatf(
             "%0d good packets, expected 100", count_verdicts(VERDICT_GOOD)));
    end_test();
  endtask

  // Register values other than the reset values, with lost and corrupted packets
  task automatic test_csr_values();
    begin_test("csr_values", DefaultWatchdogCycles);
    csr_round_period = 16'd300;
    csr_miss_rounds = 4'd2;
    csr_retry_rounds = 4'd3;
    csr_replay_deadline = 8'd10;
    csr_ahead_rounds = 4'd3;
    frontend.lose_ppt = 30;
    frontend.corrupt_ppt = 10;
    frontend.replay_lose_ppt = 300;
    release_lag = 14;
    run_stream(150, 300.0, 20);
    tb_check(frontend.faults_injected > 0, "no fault injected");
    end_test();
  endtask

  // Zero register values act as their minimum
  task automatic test_csr_minimum();
    begin_test("csr_minimum", DefaultWatchdogCycles);
    csr_round_period = 16'd1;
    csr_miss_rounds = 4'd0;
    csr_retry_rounds = 4'd0;
    csr_replay_deadline = 8'd0;
    csr_start = 1'b1;
    wait_cycles(400);
    tb_check(link_round >= 190 && link_round <= 200, $sformatf(
             "round %0d after 400 cycles with a period of 1", link_round));
    csr_round_period = 16'd0;
    wait_cycles(200);
    csr_round_period = 16'd480;
    allocate(8'h03, link_round + 2, link_round + 60, 1'b1);
    frontend.lose_ppt = 50;
    frontend.first_round = link_round + 2;
    frontend.next_round = link_round + 2;
    frontend.last_round = link_round + 60;
    frontend.start_cycle = cycle + 480;
    frontend.period_cycles = 480.0;
    stream_enable = 1'b1;
    drain(frontend.last_round);
    tb_check(model.erasures > 0, "no round erased with a deadline of 1");
    end_test();
  endtask

  // Round numbers cross a wrap of their 16 packet bits
  task automatic test_wrap16();
    round_t last;
    begin_test("wrap16", 4_000_000);
    last = 70000;
    allocate(8'h01, '0, last, 1'b1);
    frontend.period_cycles = 16.0;
    frontend.lose_ppt = 1;
    release_lag = 8;
    start_stream('0, last, 100);
    drain(last);
    tb_check(model.verdicts_of(0, 65536, VERDICT_GOOD) == 1, "round 65536 not accepted");
    tb_check(count_verdicts(VERDICT_GOOD) + model.erasures == 70001, $sformatf(
             "%0d good packets and %0d erased rounds, expected 70001 together",
             count_verdicts(
                 VERDICT_GOOD
             ),
             model.erasures
             ));
    end_test();
  endtask

  // Every fault at once
  task automatic test_soak();
    begin_test("soak", 2 * DefaultWatchdogCycles);
    frontend.corrupt_ppt = 10;
    frontend.lose_ppt = 20;
    frontend.duplicate_ppt = 20;
    frontend.delay_ppt = 20;
    frontend.delay_min = 1;
    frontend.delay_max = 300;
    frontend.replay_lose_ppt = 100;
    frontend.replay_corrupt_ppt = 20;
    replay_ready_ppt = 700;
    store_ready_ppt = 800;
    valid_gap_ppt = 100;
    run_stream(300, 482.4, 30);
    end_test();
  endtask

  task automatic run_named(input string name);
    case (name)
      "crc_reference": test_crc_reference();
      "clean": test_clean();
      "corrupt": test_corrupt();
      "lost": test_lost();
      "replay_deadline": test_replay_deadline();
      "duplicate": test_duplicate();
      "reorder": test_reorder();
      "stray": test_stray();
      "queue_full": test_queue_full();
      "drift_fast": test_drift("drift_fast", 484.8);
      "drift_slow": test_drift("drift_slow", 475.2);
      "t1_slow_chip": test_t1("t1_slow_chip", 470.0);
      "t1_fast_chip": test_t1("t1_fast_chip", 490.0);
      "t1_no_requests": test_t1_no_requests();
      "t2_gap": test_t2("t2_gap", 100);
      "t2_gap_long": test_t2("t2_gap_long", 200);
      "t2_gap_slow": test_t2_slow();
      "t2_stale": test_t2_stale();
      "t3_overtake": test_t3();
      "t4_unsent": test_t4();
      "t5_ring": test_t5();
      "t6_header_good": test_t6("t6_header_good", 1'b1);
      "t6_header_bad": test_t6("t6_header_bad", 1'b0);
      "window_first_beat": test_window_first_beat();
      "t7_release": test_t7();
      "t8_full_queue": test_t8();
      "t9_late_after_erase": test_t9();
      "t10_stray_no_anchor": test_t10();
      "patch_change": test_patch_change();
      "reset_mid_packet": test_reset("reset_mid_packet", 1'b1);
      "reset_mid_traffic": test_reset("reset_mid_traffic", 1'b0);
      "reset_first_cycle": test_reset_first_cycle();
      "replay_backpressure": test_replay_backpressure();
      "framing": test_framing();
      "ring_abort": test_ring_abort();
      "csr_values": test_csr_values();
      "csr_minimum": test_csr_minimum();
      "wrap16": test_wrap16();
      "soak": test_soak();
      default: begin
        failed++;
        $display("ERROR: unknown test %s", name);
      end
    endcase
  endtask

  initial begin
    string tests;
    string names [$];
    string word;
    cycle = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    passed = 0;
    failed = 0;
    stop_after_failed = 0;
    total_checks = 0;
    watchdog_cycle = 0;
    watchdog_fired = 1'b0;
    test_name = "setup";
    model = new(ReplayQueueDepth);
    defaults();
    if (!$value$plusargs("verbose_from=%d", verbose_from)) begin
      verbose_from = -1;
    end
    if (!$value$plusargs("verbose_to=%d", verbose_to)) begin
      verbose_to = -1;
    end
    if (!$value$plusargs("test=%s", tests)) begin
      tests = "all";
    end
    if (tests == "all") begin
      tests = {
        "crc_reference,clean,corrupt,lost,replay_deadline,duplicate,reorder,stray,",
        "queue_full,drift_fast,drift_slow,t1_slow_chip,t1_fast_chip,t1_no_requests,t2_gap,",
        "t2_gap_long,t2_gap_slow,t2_stale,t3_overtake,",
        "t4_unsent,t5_ring,t6_header_good,t6_header_bad,t7_release,t8_full_queue,",
        "t9_late_after_erase,t10_stray_no_anchor,reset_mid_packet,reset_mid_traffic,",
        "reset_first_cycle,replay_backpressure,framing,ring_abort,csr_values,",
        "csr_minimum,wrap16,window_first_beat,soak"
      };
    end

    // Split the list at commas
    word = "";
    for (int i = 0; i < tests.len(); i++) begin
      if (tests[i] == ",") begin
        names.push_back(word);
        word = "";
      end else begin
        word = {word, tests.substr(i, i)};
      end
    end
    if (word.len() != 0) begin
      names.push_back(word);
    end

    if (!$value$plusargs("stop_after_failed=%d", stop_after_failed)) begin
      stop_after_failed = 0;
    end

    // Stop at the given number of failed cases, so a broken design ends early
    foreach (names[i]) begin
      run_named(names[i]);
      if (stop_after_failed != 0 && failed >= stop_after_failed) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "FAIL: stopped after %0d failed test cases", failed);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && total_checks > 0) begin
      $display("PASS: %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d test cases failed", failed, passed + failed);
    end
  end

endmodule
