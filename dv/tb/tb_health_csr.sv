// Health and CSR unit test

`ifndef PSC_CHECK_EQ
`define PSC_CHECK_EQ(WHAT, SEEN, EXPECTED) \
  psc_tb_csr_report::expect_equal(WHAT, 64'(SEEN), 64'(EXPECTED))
`endif

module tb_health_csr
  import psc_pkg::*;
  import psc_tb_csr_regs_pkg::*;
  import psc_tb_csr_pkg::*;
#(
    parameter int unsigned SURGERY_EN = 1
);

  localparam int unsigned GridRows = 2;
  localparam int unsigned GridCols = 4;
  localparam int unsigned ClockHalf = 5;
  localparam int unsigned AccessGuard = 4000;
  localparam int unsigned NumRw = 6;

  // Design ports
  logic clk;
  logic rst_n;
  csr_in_t csr_in;
  unit_in_t unit_in;
  logic csr_awready;
  logic csr_wready;
  logic csr_bvalid;
  logic [1:0] csr_bresp;
  logic csr_arready;
  logic csr_rvalid;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [1:0] csr_rresp;
  logic [TB_FAULT_SOURCES-1:0] fault_ready;
  logic [NUM_TILES-1:0] frame_untrusted;
  logic hold_logical_clock;
  logic link_start;
  logic [15:0] link_round_period;
  logic [7:0] cmd_lead;
  logic [3:0] link_miss_rounds;
  logic [3:0] link_retry_rounds;
  logic [7:0] link_replay_deadline;
  logic [3:0] link_ahead_rounds;
  logic [7:0] sched_soft_deadline;
  logic [7:0] sched_hard_deadline;
  logic store_scrub_en;
  logic [15:0] store_scrub_interval;

  psc_health_csr #(
      .SURGERY_EN   (SURGERY_EN),
      .GRID_ROWS    (GridRows),
      .GRID_COLS    (GridCols),
      .FAULT_SOURCES(TB_FAULT_SOURCES),
      .LATE_SOURCES (TB_LATE_SOURCES)
  ) u_dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .csr_awvalid_i              (csr_in.awvalid),
      .csr_awready_o              (csr_awready),
      .csr_awaddr_i               (csr_in.awaddr),
      .csr_wvalid_i               (csr_in.wvalid),
      .csr_wready_o               (csr_wready),
      .csr_wdata_i                (csr_in.wdata),
      .csr_wstrb_i                (csr_in.wstrb),
      .csr_bvalid_o               (csr_bvalid),
      .csr_bready_i               (csr_in.bready),
      .csr_bresp_o                (csr_bresp),
      .csr_arvalid_i              (csr_in.arvalid),
      .csr_arready_o              (csr_arready),
      .csr_araddr_i               (csr_in.araddr),
      .csr_rvalid_o               (csr_rvalid),
      .csr_rready_i               (csr_in.rready),
      .csr_rdata_o                (csr_rdata),
      .csr_rresp_o                (csr_rresp),
      .init_done_i                (unit_in.init_done),
      .link_health_running_i      (unit_in.running),
      .link_health_round_i        (unit_in.round),
      .unit_health_event_i        (unit_in.events),
      .unit_health_fault_valid_i  (unit_in.fault_valid),
      .unit_health_fault_i        (unit_in.fault),
      .health_unit_fault_ready_o  (fault_ready),
      .unit_health_untrusted_set_i(unit_in.untrusted_set),
      .frame_health_alloc_i       (unit_in.alloc),
      .csr_frame_untrusted_o      (frame_untrusted),
      .sched_health_late_i        (unit_in.late),
      .hold_logical_clock_o       (hold_logical_clock),
      .dec_health_done_valid_i    (unit_in.done_valid),
      .dec_health_done_i          (unit_in.done),
      .csr_link_start_o           (link_start),
      .csr_link_round_period_o    (link_round_period),
      .csr_cmd_lead_o             (cmd_lead),
      .csr_link_miss_rounds_o     (link_miss_rounds),
      .csr_link_retry_rounds_o    (link_retry_rounds),
      .csr_link_replay_deadline_o (link_replay_deadline),
      .csr_link_ahead_rounds_o    (link_ahead_rounds),
      .csr_sched_soft_deadline_o  (sched_soft_deadline),
      .csr_sched_hard_deadline_o  (sched_hard_deadline),
      .csr_store_scrub_en_o       (store_scrub_en),
      .csr_store_scrub_interval_o (store_scrub_interval)
  );

  // Bench state
  psc_tb_csr_master master;
  psc_tb_csr_model model;
  psc_tb_fault_source sources[TB_FAULT_SOURCES];
  longint cycle;
  longint max_cycles;
  longint release_cycle;
  bit quiet;
  bit random_events;
  int event_percent;
  int done_percent;
  int flag_percent;
  string tests;
  logic arready_early;
  logic [TB_FAULT_SOURCES-1:0] fault_ready_early;

  // Directed stimulus of the next cycle, pulses clear after it
  logic [NUM_COUNTERS-1:0] next_events;
  logic [NUM_TILES-1:0] next_untrusted_set;
  logic [NUM_TILES-1:0] next_alloc;
  logic [TB_NUM_ENGINES-1:0] next_done_valid;
  dec_done_t [TB_NUM_ENGINES-1:0] next_done;
  logic [TB_LATE_SOURCES-1:0] late_level;
  logic init_done_level;
  logic running_level;
  round_t round_level;

  // Start the clock only after reset has fallen, so that no clock edge meets random flops
  initial begin
    #2;
    clk = 1'b0;
    forever #(ClockHalf) clk = ~clk;
  end

  // Manager rules of the bench itself
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_in.awvalid && !csr_awready |=> csr_in.awvalid && $stable(
      csr_in.awaddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_in.wvalid && !csr_wready |=> csr_in.wvalid && $stable(
      {csr_in.wdata, csr_in.wstrb}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_in.arvalid && !csr_arready |=> csr_in.arvalid && $stable(
      csr_in.araddr
  ));

  function automatic csr_out_t sample_csr();
    csr_out_t value;
    value.awready = csr_awready;
    value.wready  = csr_wready;
    value.bvalid  = csr_bvalid;
    value.bresp   = csr_bresp;
    value.arready = csr_arready;
    value.rvalid  = csr_rvalid;
    value.rdata   = csr_rdata;
    value.rresp   = csr_rresp;
    return value;
  endfunction

  function automatic unit_out_t sample_unit();
    unit_out_t value;
    value.fault_ready = fault_ready;
    value.untrusted = frame_untrusted;
    value.hold = hold_logical_clock;
    value.start = link_start;
    value.round_period = link_round_period;
    value.cmd_lead = cmd_lead;
    value.miss_rounds = link_miss_rounds;
    value.retry_rounds = link_retry_rounds;
    value.replay_deadline = link_replay_deadline;
    value.ahead_rounds = link_ahead_rounds;
    value.soft_deadline = sched_soft_deadline;
    value.hard_deadline = sched_hard_deadline;
    value.scrub_en = store_scrub_en;
    value.scrub_interval = store_scrub_interval;
    return value;
  endfunction

  function automatic void report_end();
    $display("%0d passed, %0d failed", psc_tb_csr_report::checks - psc_tb_csr_report::failures,
             psc_tb_csr_report::failures);
  endfunction

  function automatic bit enabled(string name);
    if (tests == "all") return 1;
    for (int i = 0; i + name.len() <= tests.len(); i++) begin
      if (tests.substr(
              i, i + name.len() - 1
          ) == name && (i == 0 || tests[i-1] == ",") &&
              (i + name.len() == tests.len() || tests[i+name.len()] == ",")) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Build the unit inputs of this cycle
  function automatic unit_in_t next_unit_inputs();
    unit_in_t value;
    value = '0;
    if (quiet || !rst_n) return value;
    value.init_done = init_done_level;
    value.running = running_level;
    value.round = round_level;
    value.events = next_events;
    value.untrusted_set = next_untrusted_set;
    value.alloc = next_alloc;
    value.late = late_level;
    value.done_valid = next_done_valid;
    value.done = next_done;
    if (random_events) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if ($urandom_range(99) < event_percent) value.events[i] = 1'b1;
      end
      for (int t = 0; t < NUM_TILES; t++) begin
        if ($urandom_range(99) < flag_percent) value.untrusted_set[t] = 1'b1;
        if ($urandom_range(99) < flag_percent) value.alloc[t] = 1'b1;
      end
      for (int e = 0; e < TB_NUM_ENGINES; e++) begin
        if ($urandom_range(99) < done_percent) begin
          value.done_valid[e] = 1'b1;
          value.done[e].status = $urandom_range(99) < 60 ? DEC_OK :
              dec_status_e'($urandom_range(3));
          value.done[e].cycles_z = $urandom_range(99) < 5 ? 16'hFFFF : 16'($urandom_range(4000));
          value.done[e].cycles_x = $urandom_range(99) < 5 ? 16'hFFFF : 16'($urandom_range(4000));
        end else begin
          value.done[e] = dec_done_t'({$urandom, $urandom});
        end
      end
    end
    return value;
  endfunction

  // Run one cycle from just after a rising edge to just after the next one
  task automatic tick();
    csr_in_t ci;
    unit_in_t ui;
    csr_out_t co;
    unit_out_t uo;
    logic source_valid;
    fault_record_t source_record;
    bit in_reset;

    ci = csr_in;
    master.drive(ci);
    ui = next_unit_inputs();
    for (int i = 0; i < TB_FAULT_SOURCES; i++) begin
      sources[i].drive(quiet || !rst_n, source_valid, source_record);
      ui.fault_valid[i] = source_valid;
      ui.fault[i] = source_record;
    end
    csr_in  = ci;
    unit_in = ui;

    #(ClockHalf + 1);
    psc_tb_csr_report::cycle = cycle;
    in_reset = !rst_n;
    co = sample_csr();
    uo = sample_unit();
    model.check_outputs(in_reset, ci, co, uo);
    if (!in_reset && cycle > release_cycle) begin
      `PSC_CHECK_EQ("arready depends on an input", co.arready, arready_early);
      `PSC_CHECK_EQ("fault ready depends on an input", uo.fault_ready, fault_ready_early);
    end
    if (!in_reset) begin
      model.step(ci, co, ui, uo);
      for (int i = 0; i < TB_FAULT_SOURCES; i++) sources[i].observe(uo.fault_ready[i]);
    end
    master.observe(ci, co, cycle);

    next_events = '0;
    next_untrusted_set = '0;
    next_alloc = '0;
    next_done_valid = '0;
    if (cycle >= max_cycles) begin
      report_end();
      $fatal(1, "FAIL: watchdog, %0d cycles", cycle);
    end

    @(posedge clk);
    #0.5;
    arready_early = csr_arready;
    fault_ready_early = fault_ready;
    #0.5;
    cycle++;
  endtask

  // Check every output against its reset value right after an asynchronous reset
  function automatic void check_reset_outputs(string what);
    csr_out_t  co;
    unit_out_t uo;
    co = sample_csr();
    uo = sample_unit();
    `PSC_CHECK_EQ({what, " awready"}, co.awready, 1'b0);
    `PSC_CHECK_EQ({what, " wready"}, co.wready, 1'b0);
    `PSC_CHECK_EQ({what, " arready"}, co.arready, 1'b0);
    `PSC_CHECK_EQ({what, " bvalid"}, co.bvalid, 1'b0);
    `PSC_CHECK_EQ({what, " rvalid"}, co.rvalid, 1'b0);
    `PSC_CHECK_EQ({what, " hold"}, uo.hold, 1'b0);
    `PSC_CHECK_EQ({what, " untrusted"}, uo.untrusted, '0);
    `PSC_CHECK_EQ({what, " start"}, uo.start, PSC_CSR_CTRL_RESET[0]);
    `PSC_CHECK_EQ({what, " scrub_en"}, uo.scrub_en, PSC_CSR_CTRL_RESET[1]);
    `PSC_CHECK_EQ({what, " round_period"}, uo.round_period, PSC_CSR_ROUND_PERIOD_RESET[15:0]);
    `PSC_CHECK_EQ({what, " cmd_lead"}, uo.cmd_lead, PSC_CSR_CMD_LEAD_RESET[7:0]);
    `PSC_CHECK_EQ({what, " link timing"}, {
                  uo.ahead_rounds, uo.replay_deadline, uo.retry_rounds, uo.miss_rounds},
                  PSC_CSR_LINK_TIMING_RESET[19:0]);
    `PSC_CHECK_EQ({what, " deadlines"}, {uo.hard_deadline, uo.soft_deadline},
                  PSC_CSR_DEADLINES_RESET[15:0]);
    `PSC_CHECK_EQ({what, " scrub_interval"}, uo.scrub_interval, PSC_CSR_SCRUB_INTERVAL_RESET[15:0]);
  endfunction

  // Assert reset in the middle of this cycle and run to the next edge
  task automatic enter_reset(bit keep_requests);
    csr_in_t ci;
    #2;
    rst_n   = 1'b0;
    quiet   = 1'b1;
    unit_in = '0;
    model.reset();
    for (int i = 0; i < TB_FAULT_SOURCES; i++) sources[i].reset();
    if (keep_requests) master.drop_responses();
    else begin
      master.flush();
      ci = csr_in;
      ci.awvalid = 1'b0;
      ci.wvalid = 1'b0;
      ci.arvalid = 1'b0;
      csr_in = ci;
    end
    #1;
    check_reset_outputs("asynchronous reset");
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // Reset for some cycles, then release it after an edge
  task automatic reset_dut(int unsigned cycles, bit keep_requests);
    enter_reset(keep_requests);
    repeat (cycles) tick();
    release_reset();
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    release_cycle = cycle;
    tick();
    quiet = 1'b0;
  endtask

  // Blocking accesses
  task automatic csr_access(input csr_req_t req, output csr_done_t done);
    int tag;
    int unsigned guard;
    tag   = master.push(req);
    guard = 0;
    while (!master.take_done(
        tag, done
    )) begin
      tick();
      guard++;
      if (guard > AccessGuard) begin
        report_end();
        $fatal(1, "FAIL: access to %03h never completed", req.addr);
      end
    end
  endtask

  task automatic csr_read(input logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    csr_req_t  req;
    csr_done_t done;
    req = '{write: 1'b0, addr: addr, data: '0, strb: '0};
    csr_access(req, done);
    data = done.rdata;
    resp = done.resp;
  endtask

  task automatic csr_write(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    csr_req_t  req;
    csr_done_t done;
    req = '{write: 1'b1, addr: addr, data: data, strb: strb};
    csr_access(req, done);
    resp = done.resp;
  endtask

  // Read and compare with an expected value and response
  task automatic read_expect(input string what, input logic [CSR_ADDR_W-1:0] addr,
                             input logic [31:0] expected, input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    csr_read(addr, data, resp);
    `PSC_CHECK_EQ({what, " data"}, data, expected);
    `PSC_CHECK_EQ({what, " resp"}, resp, expected_resp);
  endtask

  task automatic write_expect(input string what, input logic [CSR_ADDR_W-1:0] addr,
                              input logic [31:0] data, input logic [3:0] strb,
                              input logic [1:0] expected_resp);
    logic [1:0] resp;
    csr_write(addr, data, strb, resp);
    `PSC_CHECK_EQ({what, " resp"}, resp, expected_resp);
  endtask

  task automatic settle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (!master.idle()) begin
      tick();
      guard++;
      if (guard > AccessGuard) begin
        report_end();
        $fatal(1, "FAIL: register port never went idle");
      end
    end
  endtask

  function automatic void eager();
    master.max_delay = 0;
    master.ready_percent = 100;
  endfunction

  function automatic void lazy();
    master.max_delay = 4;
    master.ready_percent = 60;
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] counter_addr(int unsigned index);
    return CSR_ADDR_W'(PSC_CSR_COUNTER_BASE + PSC_CSR_COUNTER_STRIDE * index);
  endfunction

  function automatic logic [CSR_ADDR_W-1:0] with_low_bits(logic [CSR_ADDR_W-1:0] addr);
    return {addr[CSR_ADDR_W-1:2], 2'($urandom)};
  endfunction

  // Reset value of a mapped address
  function automatic logic [31:0] reset_value(logic [CSR_ADDR_W-1:0] addr);
    case (32'(addr))
      PSC_CSR_ID: return PSC_CSR_ID_RESET;
      PSC_CSR_CONFIG: return SURGERY_EN != 0 ? PSC_CSR_CONFIG_RESET_A : PSC_CSR_CONFIG_RESET_B;
      PSC_CSR_CTRL: return PSC_CSR_CTRL_RESET;
      PSC_CSR_STATUS: return PSC_CSR_STATUS_RESET;
      PSC_CSR_ROUND_PERIOD: return PSC_CSR_ROUND_PERIOD_RESET;
      PSC_CSR_CURRENT_ROUND: return PSC_CSR_CURRENT_ROUND_RESET;
      PSC_CSR_CMD_LEAD: return PSC_CSR_CMD_LEAD_RESET;
      PSC_CSR_LINK_TIMING: return PSC_CSR_LINK_TIMING_RESET;
      PSC_CSR_DEADLINES: return PSC_CSR_DEADLINES_RESET;
      PSC_CSR_SCRUB_INTERVAL: return PSC_CSR_SCRUB_INTERVAL_RESET;
      PSC_CSR_COUNTER_CLEAR: return PSC_CSR_COUNTER_CLEAR_RESET;
      PSC_CSR_FAULT_STATUS: return PSC_CSR_FAULT_STATUS_RESET;
      PSC_CSR_FAULT_DATA: return PSC_CSR_FAULT_DATA_RESET;
      PSC_CSR_UNTRUSTED: return PSC_CSR_UNTRUSTED_RESET;
      PSC_CSR_ENGINE_CYCLES_MAX: return PSC_CSR_ENGINE_CYCLES_MAX_RESET;
      default: return '0;
    endcase
  endfunction

  function automatic bit is_mapped(logic [CSR_ADDR_W-1:0] addr);
    logic [31:0] word;
    word = 32'({addr[CSR_ADDR_W-1:2], 2'b00});
    if (word >= PSC_CSR_COUNTER_BASE &&
        word < PSC_CSR_COUNTER_BASE + PSC_NUM_COUNTERS * PSC_CSR_COUNTER_STRIDE)
      return 1;
    case (word)
      PSC_CSR_ID, PSC_CSR_CONFIG, PSC_CSR_CTRL, PSC_CSR_STATUS, PSC_CSR_ROUND_PERIOD,
          PSC_CSR_CURRENT_ROUND, PSC_CSR_CMD_LEAD, PSC_CSR_LINK_TIMING, PSC_CSR_DEADLINES,
          PSC_CSR_SCRUB_INTERVAL, PSC_CSR_COUNTER_CLEAR, PSC_CSR_FAULT_STATUS,
          PSC_CSR_FAULT_DATA, PSC_CSR_UNTRUSTED, PSC_CSR_ENGINE_CYCLES_MAX:
      return 1;
      default: return 0;
    endcase
  endfunction

  // Read-write registers and their field masks
  function automatic logic [CSR_ADDR_W-1:0] rw_addr(int unsigned index);
    case (index)
      0: return PSC_CSR_CTRL[CSR_ADDR_W-1:0];
      1: return PSC_CSR_ROUND_PERIOD[CSR_ADDR_W-1:0];
      2: return PSC_CSR_CMD_LEAD[CSR_ADDR_W-1:0];
      3: return PSC_CSR_LINK_TIMING[CSR_ADDR_W-1:0];
      4: return PSC_CSR_DEADLINES[CSR_ADDR_W-1:0];
      default: return PSC_CSR_SCRUB_INTERVAL[CSR_ADDR_W-1:0];
    endcase
  endfunction

  function automatic logic [31:0] rw_mask(int unsigned index);
    case (index)
      0: return PSC_CTRL_SCRUB_EN_MASK;
      1: return PSC_ROUND_PERIOD_MASK;
      2: return PSC_CMD_LEAD_MASK;
      3:
      return PSC_LINK_TIMING_MISS_ROUNDS_MASK | PSC_LINK_TIMING_RETRY_ROUNDS_MASK |
          PSC_LINK_TIMING_REPLAY_DEADLINE_MASK | PSC_LINK_TIMING_AHEAD_ROUNDS_MASK;
      4: return PSC_DEADLINES_SOFT_DEADLINE_MASK | PSC_DEADLINES_HARD_DEADLINE_MASK;
      default: return PSC_SCRUB_INTERVAL_MASK;
    endcase
  endfunction

  // Reset values of every register
  task automatic test_reset_values();
    logic [CSR_ADDR_W-1:0] addr;
    logic [31:0] config_value;
    $display("test reset_values: start");
    reset_dut(3, 0);
    eager();
    for (int unsigned word = 0; word < 'h100; word += 4) begin
      addr = CSR_ADDR_W'(word);
      if (is_mapped(addr)) begin
        read_expect($sformatf("reset value of %03h", addr), addr, reset_value(addr), RESP_OKAY);
      end
    end

    // Decode CONFIG into its fields against the parameters
    config_value = SURGERY_EN != 0 ? PSC_CSR_CONFIG_RESET_A : PSC_CSR_CONFIG_RESET_B;
    `PSC_CHECK_EQ("CONFIG.SURGERY_EN", config_value[0], SURGERY_EN != 0);
    `PSC_CHECK_EQ("CONFIG.GRID_ROWS", config_value[7:4], GridRows);
    `PSC_CHECK_EQ("CONFIG.GRID_COLS", config_value[11:8], GridCols);
    `PSC_CHECK_EQ("CONFIG.MAX_DISTANCE", config_value[15:12], MAX_DISTANCE);
    $display("test reset_values: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Every read-write field with random strobes
  task automatic test_rw_fields();
    logic [31:0] shadow[NumRw];
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] expected;
    int unsigned index;
    $display("test rw_fields: start");
    reset_dut(2, 0);
    lazy();
    for (int unsigned i = 0; i < NumRw; i++) shadow[i] = reset_value(rw_addr(i));
    shadow[0] = PSC_CSR_CTRL_RESET;
    for (int unsigned n = 0; n < 240; n++) begin
      index = $urandom_range(NumRw - 1);
      data  = $urandom;
      strb  = 4'($urandom);
      if (n < 2 * NumRw) strb = n < NumRw ? 4'hF : 4'h0;
      if (n < 2 * NumRw) index = n % NumRw;
      write_expect($sformatf("write %03h", rw_addr(index)), with_low_bits(rw_addr(index)), data,
                   strb, RESP_OKAY);

      // Merge the written bytes by hand
      expected = shadow[index];
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) expected[8*b+:8] = data[8*b+:8];
      end
      if (index == 0) begin
        expected[PSC_CTRL_START_SHIFT] = shadow[0][PSC_CTRL_START_SHIFT] ||
            (strb[0] && data[PSC_CTRL_START_SHIFT]);
        expected &= PSC_CTRL_START_MASK | PSC_CTRL_SCRUB_EN_MASK;
      end else begin
        expected &= rw_mask(index);
      end
      shadow[index] = expected;
      read_expect($sformatf("read back %03h after %08h strobe %h", rw_addr(index), data, strb),
                  with_low_bits(rw_addr(index)), expected, RESP_OKAY);
    end
    wait_idle();
    $display("test rw_fields: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Read-only registers answer SLVERR to writes and keep their value
  task automatic test_read_only();
    logic [CSR_ADDR_W-1:0] ro_list[$];
    logic [31:0] prior;
    logic [31:0] after;
    logic [1:0] resp;
    $display("test read_only: start");
    reset_dut(2, 0);
    eager();
    ro_list = '{
        PSC_CSR_ID[11:0],
        PSC_CSR_CONFIG[11:0],
        PSC_CSR_STATUS[11:0],
        PSC_CSR_CURRENT_ROUND[11:0],
        PSC_CSR_UNTRUSTED[11:0],
        PSC_CSR_ENGINE_CYCLES_MAX[11:0],
        PSC_CSR_FAULT_DATA[11:0]
    };
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) ro_list.push_back(counter_addr(i));

    // Give every read-only register a value other than zero
    init_done_level = 1'b1;
    running_level = 1'b1;
    round_level = 24'h5A_1234;
    late_level = 16'h0100;
    for (int unsigned n = 0; n < 5; n++) begin
      next_events = 16'hFFFF >> n;
      next_untrusted_set = 8'hA5;
      next_done_valid = 10'h001;
      next_done[0] = '{status: DEC_OK, cycles_z: 16'(100 + n), cycles_x: 16'd7};
      tick();
    end
    sources[0].queue.push_back(32'h1234_5678);
    sources[0].queue.push_back(32'h2345_6789);
    settle(6);

    foreach (ro_list[i]) begin
      for (int unsigned n = 0; n < 4; n++) begin
        csr_read(ro_list[i], prior, resp);
        if (ro_list[i] == PSC_CSR_FAULT_DATA[11:0]) begin
          // Give back the popped record so the log keeps its level
          sources[0].queue.push_back(prior);
          settle(3);
          csr_read(PSC_CSR_FAULT_STATUS[11:0], prior, resp);
        end
        write_expect($sformatf("write to read-only %03h", ro_list[i]), with_low_bits(ro_list[i]),
                     $urandom, n == 0 ? 4'h0 : (n == 1 ? 4'hF : 4'($urandom)), RESP_SLVERR);
        if (ro_list[i] == PSC_CSR_FAULT_DATA[11:0]) begin
          csr_read(PSC_CSR_FAULT_STATUS[11:0], after, resp);
          `PSC_CHECK_EQ("write to FAULT_DATA pops nothing", after, prior);
        end else begin
          csr_read(ro_list[i], after, resp);
          `PSC_CHECK_EQ($sformatf("read-only %03h after a write", ro_list[i]), after, prior);
        end
      end
    end
    read_expect("ID after writes", PSC_CSR_ID[11:0], PSC_CSR_ID_RESET, RESP_OKAY);
    read_expect("CONFIG after writes", PSC_CSR_CONFIG[11:0], reset_value(PSC_CSR_CONFIG[11:0]),
                RESP_OKAY);
    late_level = '0;
    wait_idle();
    $display("test read_only: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Unmapped addresses answer SLVERR, read 0 and change nothing
  task automatic test_unmapped();
    logic [31:0] prior[NumRw];
    logic [1:0] resp;
    logic [CSR_ADDR_W-1:0] addr;
    int unsigned unmapped;
    $display("test unmapped: start");
    reset_dut(2, 0);
    eager();
    for (int unsigned i = 0; i < NumRw; i++) begin
      write_expect("set up read-write", rw_addr(i), $urandom, 4'hF, RESP_OKAY);
      csr_read(rw_addr(i), prior[i], resp);
    end
    unmapped = 0;
    for (int unsigned word = 0; word < (1 << CSR_ADDR_W); word += 4) begin
      addr = CSR_ADDR_W'(word);
      if (!is_mapped(addr)) begin
        unmapped++;
        read_expect($sformatf("unmapped read %03h", addr), with_low_bits(addr), '0, RESP_SLVERR);
        if (word < 'h100 || $urandom_range(9) == 0) begin
          write_expect($sformatf("unmapped write %03h", addr), with_low_bits(addr), $urandom,
                       4'($urandom), RESP_SLVERR);
        end
      end
    end
    `PSC_CHECK_EQ("unmapped words in the map", unmapped, 1024 - 31);
    for (int unsigned i = 0; i < NumRw; i++) begin
      read_expect("read-write after unmapped writes", rw_addr(i), prior[i], RESP_OKAY);
    end
    $display("test unmapped: done, %0d unmapped words, %0d checks", unmapped,
             psc_tb_csr_report::checks);
  endtask

  // Write-one-to-set START and write-one-to-clear OVERFLOW
  task automatic test_w1s_w1c();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("test w1s_w1c: start");
    reset_dut(2, 0);
    eager();
    write_expect("CTRL 1 without strobe", PSC_CSR_CTRL[11:0], 32'h1, 4'hE, RESP_OKAY);
    read_expect("START without strobe", PSC_CSR_CTRL[11:0], 32'h2, RESP_OKAY);
    write_expect("CTRL 0", PSC_CSR_CTRL[11:0], 32'h0, 4'hF, RESP_OKAY);
    read_expect("START after 0", PSC_CSR_CTRL[11:0], 32'h0, RESP_OKAY);
    write_expect("CTRL START", PSC_CSR_CTRL[11:0], 32'hFFFF_FFFD, 4'hF, RESP_OKAY);
    read_expect("START set", PSC_CSR_CTRL[11:0], 32'h1, RESP_OKAY);
    `PSC_CHECK_EQ("csr_link_start_o", link_start, 1'b1);
    write_expect("CTRL 0 after START", PSC_CSR_CTRL[11:0], 32'h2, 4'hF, RESP_OKAY);
    read_expect("START stays", PSC_CSR_CTRL[11:0], 32'h3, RESP_OKAY);

    // Overflow of a full log and its clear
    for (int unsigned n = 0; n < TB_LOG_DEPTH + 1; n++) sources[0].queue.push_back(32'h1000 + n);
    settle(TB_LOG_DEPTH + 4);
    read_expect("full log", PSC_CSR_FAULT_STATUS[11:0], 32'h110, RESP_OKAY);
    write_expect("OVERFLOW 1 without its strobe", PSC_CSR_FAULT_STATUS[11:0], 32'h100, 4'hD,
                 RESP_OKAY);
    read_expect("OVERFLOW stays", PSC_CSR_FAULT_STATUS[11:0], 32'h110, RESP_OKAY);
    write_expect("FAULT_STATUS 0", PSC_CSR_FAULT_STATUS[11:0], 32'hFFFF_FEFF, 4'hF, RESP_OKAY);
    read_expect("OVERFLOW stays after 0", PSC_CSR_FAULT_STATUS[11:0], 32'h110, RESP_OKAY);
    write_expect("OVERFLOW clear", PSC_CSR_FAULT_STATUS[11:0], 32'h100, 4'h2, RESP_OKAY);
    read_expect("OVERFLOW cleared", PSC_CSR_FAULT_STATUS[11:0], 32'h010, RESP_OKAY);
    for (int unsigned n = 0; n < TB_LOG_DEPTH; n++) begin
      read_expect("drain", PSC_CSR_FAULT_DATA[11:0], 32'h1000 + n, RESP_OKAY);
    end
    csr_read(PSC_CSR_FAULT_STATUS[11:0], data, resp);
    `PSC_CHECK_EQ("drained", data, 32'h0);
    $display("test w1s_w1c: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Counters count every pulse, several in one cycle, one cycle late
  task automatic test_counters();
    logic [31:0] expected[NUM_COUNTERS];
    logic [NUM_COUNTERS-1:0] pattern;
    logic [31:0] prior;
    logic [1:0] resp;
    int tag;
    csr_req_t req;
    csr_done_t done;
    $display("test counters: start");
    reset_dut(2, 0);
    eager();
    foreach (expected[i]) expected[i] = '0;
    for (int unsigned n = 0; n < 300; n++) begin
      case (n % 4)
        0: pattern = '1;
        1: pattern = 16'($urandom);
        2: pattern = 16'($urandom) & 16'($urandom);
        default: pattern = 16'(1 << (n % NUM_COUNTERS));
      endcase
      next_events = pattern;
      for (int i = 0; i < NUM_COUNTERS; i++) expected[i] += 32'(pattern[i]);
      tick();
    end
    settle(2);
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      read_expect($sformatf("counter %0d", i), counter_addr(i), expected[i], RESP_OKAY);
    end

    // An event in cycle n is seen by a read of cycle n + 2, not n + 1
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      for (int unsigned lag = 1; lag <= 2; lag++) begin
        wait_idle();
        csr_read(counter_addr(i), prior, resp);
        next_events = 16'(1 << i);
        tick();
        repeat (lag - 1) tick();
        req = '{write: 1'b0, addr: counter_addr(i), data: '0, strb: '0};
        tag = master.push(req);
        while (!master.take_done(tag, done)) tick();
        `PSC_CHECK_EQ($sformatf("counter %0d read %0d after its event", i, lag), done.rdata,
                      lag == 1 ? prior : 32'(prior + 1));
      end
    end
    $display("test counters: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // COUNTER_CLEAR against events around it and a read at its edge
  task automatic test_counter_clear();
    logic [31:0] data;
    logic [1:0] resp;
    int write_tag;
    int read_tag;
    longint clear_cycle;
    csr_req_t req;
    csr_done_t done;
    $display("test counter_clear: start");
    reset_dut(2, 0);
    eager();
    for (int unsigned n = 0; n < 10; n++) begin
      next_events = '1;
      tick();
    end
    settle(2);
    write_expect("clear without strobe", PSC_CSR_COUNTER_CLEAR[11:0], 32'h1, 4'hE, RESP_OKAY);
    write_expect("clear with 0", PSC_CSR_COUNTER_CLEAR[11:0], 32'hFFFF_FFFE, 4'hF, RESP_OKAY);
    read_expect("COUNTER_CLEAR reads 0", PSC_CSR_COUNTER_CLEAR[11:0], 32'h0, RESP_OKAY);
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      read_expect("not cleared", counter_addr(i), 32'd10, RESP_OKAY);
    end

    // Events in cycles c - 2 to c + 1, clear and counter read in cycle c
    next_events = '1;
    tick();
    next_events = '1;
    tick();
    req = '{write: 1'b1, addr: PSC_CSR_COUNTER_CLEAR[11:0], data: 32'h1, strb: 4'h1};
    write_tag = master.push(req);
    req = '{write: 1'b0, addr: counter_addr(5), data: '0, strb: '0};
    read_tag = master.push(req);
    clear_cycle = cycle;
    next_events = '1;
    tick();
    next_events = '1;
    tick();
    while (!master.take_done(read_tag, done)) tick();
    `PSC_CHECK_EQ("counter read at the clear edge", done.rdata, 32'd11);
    `PSC_CHECK_EQ("read handshake cycle", done.hs_cycle, clear_cycle);
    while (!master.take_done(write_tag, done)) tick();
    `PSC_CHECK_EQ("clear handshake cycle", done.hs_cycle, clear_cycle);
    `PSC_CHECK_EQ("clear response", done.resp, RESP_OKAY);
    settle(2);
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      read_expect($sformatf("counter %0d after clear", i), counter_addr(i), 32'd1, RESP_OKAY);
    end
    csr_read(PSC_CSR_ENGINE_CYCLES_MAX[11:0], data, resp);
    `PSC_CHECK_EQ("engine maximum after clear", data, 32'h0);
    $display("test counter_clear: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Largest engine time
  task automatic pulse_done(int unsigned engine, dec_status_e status, logic [15:0] z,
                            logic [15:0] x);
    next_done_valid[engine] = 1'b1;
    next_done[engine] = '{status: status, cycles_z: z, cycles_x: x};
  endtask

  task automatic test_engine_max();
    logic [31:0] expected;
    logic [31:0] data;
    logic [1:0] resp;
    int tag;
    longint clear_cycle;
    csr_req_t req;
    csr_done_t done;
    $display("test engine_max: start");
    reset_dut(2, 0);
    eager();

    // A figure of cycle n shows in a read of cycle n + 4, not n + 3
    for (int unsigned lag = 3; lag <= 4; lag++) begin
      wait_idle();
      pulse_done(lag - 3, DEC_OK, 16'(100 * lag), 16'(50 * lag));
      tick();
      repeat (lag - 1) tick();
      req = '{write: 1'b0, addr: PSC_CSR_ENGINE_CYCLES_MAX[11:0], data: '0, strb: '0};
      tag = master.push(req);
      while (!master.take_done(tag, done)) tick();
      `PSC_CHECK_EQ($sformatf("engine maximum read %0d after", lag), done.rdata,
                    lag == 3 ? 32'd0 : 32'd400);
    end
    expected = 32'd400;

    // Statuses other than OK never count
    for (int s = 1; s < 4; s++) begin
      pulse_done(s, dec_status_e'(s), 16'd60000, 16'd60001);
      tick();
    end
    settle(5);
    read_expect("failed decodes ignored", PSC_CSR_ENGINE_CYCLES_MAX[11:0], expected, RESP_OKAY);

    // Seam engines count in variant A only
    pulse_done(8, DEC_OK, 16'd1000, 16'd10);
    tick();
    pulse_done(9, DEC_OK, 16'd20, 16'd2000);
    tick();
    settle(5);
    if (SURGERY_EN != 0) expected = 32'd2000;
    read_expect("seam engines", PSC_CSR_ENGINE_CYCLES_MAX[11:0], expected, RESP_OKAY);

    // Several engines in one cycle, the largest of both graphs
    for (int unsigned e = 0; e < TB_NUM_ENGINES; e++) pulse_done(e, DEC_OK, 16'(2100 + e), 16'd5);
    pulse_done(3, DEC_OK, 16'd7, 16'd3000);
    tick();
    settle(5);
    expected = 32'd3000;
    read_expect("several engines", PSC_CSR_ENGINE_CYCLES_MAX[11:0], expected, RESP_OKAY);

    // A smaller figure keeps the maximum, a saturated figure reads 65535
    pulse_done(2, DEC_OK, 16'd10, 16'd10);
    tick();
    settle(5);
    read_expect("smaller figure", PSC_CSR_ENGINE_CYCLES_MAX[11:0], expected, RESP_OKAY);
    pulse_done(7, DEC_OK, 16'hFFFF, 16'd0);
    tick();
    settle(5);
    read_expect("saturated figure", PSC_CSR_ENGINE_CYCLES_MAX[11:0], 32'hFFFF, RESP_OKAY);

    // A clear in cycle c drops the figures of cycles c - 3 to c
    write_expect("clear", PSC_CSR_COUNTER_CLEAR[11:0], 32'h1, 4'h1, RESP_OKAY);
    for (int n = -4; n <= 1; n++) begin
      if (n == 0) begin
        req = '{write: 1'b1, addr: PSC_CSR_COUNTER_CLEAR[11:0], data: 32'h1, strb: 4'h1};
        tag = master.push(req);
        clear_cycle = cycle;
      end
      pulse_done(0, DEC_OK, 16'(500 + n), 16'(n == 1 ? 77 : 5000 + n));
      tick();
    end
    while (!master.take_done(tag, done)) tick();
    `PSC_CHECK_EQ("clear cycle", done.hs_cycle, clear_cycle);
    settle(5);
    read_expect("figures around a clear", PSC_CSR_ENGINE_CYCLES_MAX[11:0], 32'd501, RESP_OKAY);
    csr_read(PSC_CSR_ENGINE_CYCLES_MAX[11:0], data, resp);
    $display("test engine_max: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Fault log order, depth, overflow and races
  task automatic push_record(int unsigned source, logic [31:0] record);
    sources[source].queue.push_back(record);
  endtask

  task automatic test_fault_log();
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] record;
    int tag;
    int status_tag;
    longint clear_cycle;
    csr_req_t req;
    csr_done_t done;
    logic [31:0] seen[TB_FAULT_SOURCES][$];
    $display("test fault_log: start");
    reset_dut(2, 0);
    eager();
    read_expect("empty log", PSC_CSR_FAULT_DATA[11:0], 32'h0, RESP_OKAY);
    read_expect("empty status", PSC_CSR_FAULT_STATUS[11:0], 32'h0, RESP_OKAY);

    // A record taken in cycle n shows in a read of cycle n + 2
    for (int unsigned lag = 1; lag <= 2; lag++) begin
      wait_idle();
      push_record(0, 32'h7100_0040 + lag);
      tick();
      repeat (lag - 1) tick();
      req = '{write: 1'b0, addr: PSC_CSR_FAULT_STATUS[11:0], data: '0, strb: '0};
      tag = master.push(req);
      while (!master.take_done(tag, done)) tick();
      `PSC_CHECK_EQ($sformatf("level read %0d after a record", lag), done.rdata,
                    lag == 1 ? 32'h0 : 32'h1);
      read_expect("record", PSC_CSR_FAULT_DATA[11:0], 32'h7100_0040 + lag, RESP_OKAY);
    end

    // Order, depth 16 and overflow
    for (int unsigned n = 0; n < 20; n++) push_record(0, {4'(n % 8), 4'(n % 8), 24'(n * 3)});
    settle(24);
    read_expect("level after 20", PSC_CSR_FAULT_STATUS[11:0], 32'h110, RESP_OKAY);
    for (int unsigned n = 0; n < 16; n++) begin
      read_expect($sformatf("record %0d", n), PSC_CSR_FAULT_DATA[11:0], {
                  4'(n % 8), 4'(n % 8), 24'(n * 3)}, RESP_OKAY);
    end
    read_expect("empty again", PSC_CSR_FAULT_DATA[11:0], 32'h0, RESP_OKAY);
    read_expect("overflow kept", PSC_CSR_FAULT_STATUS[11:0], 32'h100, RESP_OKAY);
    write_expect("clear overflow", PSC_CSR_FAULT_STATUS[11:0], 32'h100, 4'hF, RESP_OKAY);
    read_expect("overflow clear", PSC_CSR_FAULT_STATUS[11:0], 32'h0, RESP_OKAY);

    // A pop and a push at the same edge of a full log keep the record
    for (int unsigned n = 0; n < 16; n++) push_record(0, 32'h2000 + n);
    settle(20);
    push_record(0, 32'h2AAA);
    tick();
    req = '{write: 1'b0, addr: PSC_CSR_FAULT_DATA[11:0], data: '0, strb: '0};
    tag = master.push(req);
    while (!master.take_done(tag, done)) tick();
    `PSC_CHECK_EQ("pop at the push edge", done.rdata, 32'h2000);
    read_expect("full, no overflow", PSC_CSR_FAULT_STATUS[11:0], 32'h010, RESP_OKAY);
    for (int unsigned n = 1; n < 16; n++) begin
      read_expect("after pop and push", PSC_CSR_FAULT_DATA[11:0], 32'h2000 + n, RESP_OKAY);
    end
    read_expect("pushed record kept", PSC_CSR_FAULT_DATA[11:0], 32'h2AAA, RESP_OKAY);

    // A read of an empty log at the push edge returns 0 and keeps the record
    wait_idle();
    push_record(0, 32'h3BBB);
    tick();
    req = '{write: 1'b0, addr: PSC_CSR_FAULT_DATA[11:0], data: '0, strb: '0};
    tag = master.push(req);
    while (!master.take_done(tag, done)) tick();
    `PSC_CHECK_EQ("empty read at the push edge", done.rdata, 32'h0);
    read_expect("record kept", PSC_CSR_FAULT_DATA[11:0], 32'h3BBB, RESP_OKAY);

    // A drop and an overflow clear at the same edge leave OVERFLOW set
    for (int unsigned n = 0; n < 16; n++) push_record(0, 32'h4000 + n);
    settle(20);
    push_record(0, 32'h4FFF);
    tick();
    clear_cycle = cycle;
    req = '{write: 1'b1, addr: PSC_CSR_FAULT_STATUS[11:0], data: 32'h100, strb: 4'h2};
    tag = master.push(req);
    req = '{write: 1'b0, addr: PSC_CSR_FAULT_STATUS[11:0], data: '0, strb: '0};
    status_tag = master.push(req);
    while (!master.take_done(tag, done)) tick();
    `PSC_CHECK_EQ("clear at the drop edge, cycle", done.hs_cycle, clear_cycle);
    while (!master.take_done(status_tag, done)) tick();
    `PSC_CHECK_EQ("read at the drop edge", done.rdata, 32'h010);
    read_expect("overflow stays", PSC_CSR_FAULT_STATUS[11:0], 32'h110, RESP_OKAY);
    write_expect("clear overflow", PSC_CSR_FAULT_STATUS[11:0], 32'h100, 4'h2, RESP_OKAY);
    read_expect("overflow cleared", PSC_CSR_FAULT_STATUS[11:0], 32'h010, RESP_OKAY);
    for (int unsigned n = 0; n < 16; n++) begin
      read_expect("drain", PSC_CSR_FAULT_DATA[11:0], 32'h4000 + n, RESP_OKAY);
    end

    // Every source at once: each keeps its order, and source 0 comes first
    for (int unsigned n = 0; n < 3; n++) begin
      for (int unsigned s = 0; s < TB_FAULT_SOURCES; s++)
      push_record(s, {4'(s + 1), 4'(s), 24'(n)});
    end
    settle(20);
    read_expect("level of all sources", PSC_CSR_FAULT_STATUS[11:0], 32'(3 * TB_FAULT_SOURCES),
                RESP_OKAY);
    for (int unsigned n = 0; n < 3 * TB_FAULT_SOURCES; n++) begin
      csr_read(PSC_CSR_FAULT_DATA[11:0], record, resp);
      if (n == 0) `PSC_CHECK_EQ("source 0 first", record, {4'd1, 4'd0, 24'd0});
      if (32'(record[27:24]) < TB_FAULT_SOURCES) seen[2'(record[27:24])].push_back(record);
    end
    for (int unsigned s = 0; s < TB_FAULT_SOURCES; s++) begin
      `PSC_CHECK_EQ($sformatf("records of source %0d", s), seen[s].size(), 3);
      for (int n = 0; n < seen[s].size(); n++) begin
        `PSC_CHECK_EQ($sformatf("order of source %0d", s), seen[s][n][23:0], n);
      end
    end

    // Long streams from every source with pops
    for (int unsigned n = 0; n < 40; n++) begin
      for (int unsigned s = 0; s < TB_FAULT_SOURCES; s++) push_record(s, $urandom);
    end
    for (int unsigned n = 0; n < 200; n++) begin
      if (n % 3 == 0) begin
        req = '{write: 1'b0, addr: PSC_CSR_FAULT_DATA[11:0], data: '0, strb: '0};
        void'(master.push(req));
      end
      tick();
    end
    wait_idle();
    $display("test fault_log: done, %0d checks, %0d records logged, %0d dropped",
             psc_tb_csr_report::checks, model.logged, model.dropped);
  endtask

  // Untrusted flags
  task automatic test_untrusted();
    logic [NUM_TILES-1:0] expected;
    int tag;
    csr_req_t req;
    csr_done_t done;
    $display("test untrusted: start");
    reset_dut(2, 0);
    eager();
    expected = '0;
    for (int unsigned n = 0; n < 64; n++) begin
      wait_idle();
      next_untrusted_set = 8'($urandom) & 8'($urandom);
      next_alloc = 8'($urandom) & 8'($urandom);
      if (n == 0) begin
        next_untrusted_set = 8'hFF;
        next_alloc = 8'h0F;
      end
      expected = next_untrusted_set | (expected & ~next_alloc);
      tick();
      `PSC_CHECK_EQ("csr_frame_untrusted_o the cycle after", frame_untrusted, expected);
      req = '{write: 1'b0, addr: PSC_CSR_UNTRUSTED[11:0], data: '0, strb: '0};
      tag = master.push(req);
      while (!master.take_done(tag, done)) tick();
      `PSC_CHECK_EQ("UNTRUSTED the cycle after", done.rdata, 32'(expected));
    end
    $display("test untrusted: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Hold from the late inputs, one cycle later
  task automatic test_hold();
    int tag;
    csr_req_t req;
    csr_done_t done;
    $display("test hold: start");
    reset_dut(2, 0);
    eager();
    for (int unsigned i = 0; i < TB_LATE_SOURCES; i++) begin
      wait_idle();
      `PSC_CHECK_EQ("hold idle", hold_logical_clock, 1'b0);
      late_level = 16'(1 << i);
      tick();
      late_level = '0;
      `PSC_CHECK_EQ("hold one cycle after", hold_logical_clock, 1'b1);
      req = '{write: 1'b0, addr: PSC_CSR_STATUS[11:0], data: '0, strb: '0};
      tag = master.push(req);
      while (!master.take_done(tag, done)) tick();
      `PSC_CHECK_EQ("STATUS.HOLD with the output", done.rdata[1], 1'b1);
      `PSC_CHECK_EQ("hold falls", hold_logical_clock, 1'b0);
    end
    for (int unsigned n = 0; n < 300; n++) begin
      if ($urandom_range(3) == 0) late_level = 16'($urandom) & 16'($urandom) & 16'($urandom);
      tick();
    end
    late_level = '0;
    settle(2);
    $display("test hold: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Registered status inputs
  task automatic test_status();
    int tag;
    csr_req_t req;
    csr_done_t done;
    round_t old_round;
    $display("test status: start");
    init_done_level = 1'b0;
    running_level = 1'b0;
    round_level = '0;
    reset_dut(2, 0);
    eager();
    for (int unsigned n = 0; n < 24; n++) begin
      wait_idle();
      old_round = round_level;
      init_done_level = 1'($urandom);
      running_level = 1'($urandom);
      round_level = n < 2 ? (n == 0 ? '1 : 24'h80_0001) : round_t'($urandom);
      req = '{write: 1'b0, addr: PSC_CSR_CURRENT_ROUND[11:0], data: '0, strb: '0};
      tag = master.push(req);
      tick();
      while (!master.take_done(tag, done)) tick();
      `PSC_CHECK_EQ("CURRENT_ROUND of the cycle prior", done.rdata, 32'(old_round));
      req = '{write: 1'b0, addr: PSC_CSR_STATUS[11:0], data: '0, strb: '0};
      tag = master.push(req);
      while (!master.take_done(tag, done)) tick();
      `PSC_CHECK_EQ("STATUS", done.rdata, {29'h0, running_level, 1'b0, init_done_level});
      read_expect("CURRENT_ROUND", PSC_CSR_CURRENT_ROUND[11:0], 32'(round_level), RESP_OKAY);
    end
    $display("test status: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // A read and a write at the same edge
  task automatic test_same_edge();
    int write_tag;
    int read_tag;
    csr_req_t req;
    csr_done_t done;
    logic [31:0] old_value;
    longint read_cycle;
    logic [1:0] resp;
    $display("test same_edge: start");
    reset_dut(2, 0);
    eager();
    for (int unsigned n = 0; n < 40; n++) begin
      int unsigned index;
      index = $urandom_range(NumRw - 1);
      wait_idle();
      csr_read(rw_addr(index), old_value, resp);
      req = '{write: 1'b1, addr: rw_addr(index), data: $urandom, strb: 4'hF};
      write_tag = master.push(req);
      req = '{write: 1'b0, addr: rw_addr(index), data: '0, strb: '0};
      read_tag = master.push(req);
      while (!master.take_done(read_tag, done)) tick();
      `PSC_CHECK_EQ("read at the write edge", done.rdata, old_value);
      read_cycle = done.hs_cycle;
      while (!master.take_done(write_tag, done)) tick();
      `PSC_CHECK_EQ("same edge", done.hs_cycle, read_cycle);
    end
    $display("test same_edge: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Port readiness after reset and reset in the middle of transactions
  task automatic test_reset_port();
    int write_tag;
    int read_tag;
    csr_req_t req;
    csr_done_t done;
    $display("test reset_port: start");
    eager();

    // Requests held through reset complete in the first cycle after the release cycle
    for (int unsigned hold_cycles = 0; hold_cycles < 4; hold_cycles++) begin
      wait_idle();
      enter_reset(0);
      req = '{write: 1'b1, addr: PSC_CSR_CMD_LEAD[11:0], data: 32'h77, strb: 4'h1};
      write_tag = master.push(req);
      req = '{write: 1'b0, addr: PSC_CSR_CMD_LEAD[11:0], data: '0, strb: '0};
      read_tag = master.push(req);
      repeat (hold_cycles) tick();
      release_reset();
      while (!master.take_done(read_tag, done)) tick();
      `PSC_CHECK_EQ("first read cycle", done.hs_cycle, release_cycle + 1);
      `PSC_CHECK_EQ("first read value", done.rdata, PSC_CSR_CMD_LEAD_RESET);
      while (!master.take_done(write_tag, done)) tick();
      `PSC_CHECK_EQ("first write cycle", done.hs_cycle, release_cycle + 1);
      read_expect("first write value", PSC_CSR_CMD_LEAD[11:0], 32'h77, RESP_OKAY);
    end

    // A request raised in the first ready cycle completes there
    reset_dut(2, 0);
    req = '{write: 1'b0, addr: PSC_CSR_ID[11:0], data: '0, strb: '0};
    read_tag = master.push(req);
    req = '{write: 1'b1, addr: PSC_CSR_DEADLINES[11:0], data: 32'h1234, strb: 4'h3};
    write_tag = master.push(req);
    while (!master.take_done(read_tag, done)) tick();
    `PSC_CHECK_EQ("read in the first cycle", done.hs_cycle, release_cycle + 1);
    `PSC_CHECK_EQ("ID in the first cycle", done.rdata, PSC_CSR_ID_RESET);
    while (!master.take_done(write_tag, done)) tick();
    `PSC_CHECK_EQ("write in the first cycle", done.hs_cycle, release_cycle + 1);

    // Reset while responses wait, sometimes while a write shows only its address
    for (int unsigned n = 0; n < 6; n++) begin
      eager();
      for (int unsigned i = 0; i < NumRw; i++) begin
        write_expect("dirty", rw_addr(i), $urandom, 4'hF, RESP_OKAY);
      end
      for (int unsigned k = 0; k < 8; k++) push_record(k % TB_FAULT_SOURCES, $urandom);
      late_level = 16'h8000;
      next_untrusted_set = 8'hFF;
      next_events = '1;
      tick();
      master.ready_percent = 0;
      master.max_delay = n % 2 == 1 ? 3 : 0;
      req = '{write: 1'b1, addr: PSC_CSR_SCRUB_INTERVAL[11:0], data: $urandom, strb: 4'hF};
      void'(master.push(req));
      req = '{write: 1'b0, addr: PSC_CSR_FAULT_DATA[11:0], data: '0, strb: '0};
      void'(master.push(req));
      repeat (n) tick();
      reset_dut(n % 3, 0);
      eager();
      for (int unsigned i = 0; i < NumRw; i++) begin
        read_expect("reset value after reset in traffic", rw_addr(i), reset_value(rw_addr(i)),
                    RESP_OKAY);
      end
      read_expect("empty log after reset", PSC_CSR_FAULT_STATUS[11:0], 32'h0, RESP_OKAY);
      read_expect("counter after reset", counter_addr(n), 32'h0, RESP_OKAY);
      late_level = '0;
    end
    $display("test reset_port: done, %0d checks", psc_tb_csr_report::checks);
  endtask

  // Random register accesses and events against the model
  function automatic csr_req_t random_request();
    csr_req_t req;
    int unsigned pick;
    req.write = $urandom_range(99) < 40;
    req.data = $urandom;
    req.strb = 4'($urandom);
    pick = $urandom_range(99);
    if (pick < 20) req.addr = PSC_CSR_FAULT_DATA[11:0];
    else if (pick < 30) req.addr = PSC_CSR_FAULT_STATUS[11:0];
    else if (pick < 45) req.addr = counter_addr($urandom_range(NUM_COUNTERS - 1));
    else if (pick < 65) req.addr = rw_addr($urandom_range(NumRw - 1));
    else if (pick < 67) req.addr = PSC_CSR_COUNTER_CLEAR[11:0];
    else if (pick < 90) begin
      case ($urandom_range(
          6
      ))
        0: req.addr = PSC_CSR_ID[11:0];
        1: req.addr = PSC_CSR_CONFIG[11:0];
        2: req.addr = PSC_CSR_STATUS[11:0];
        3: req.addr = PSC_CSR_CURRENT_ROUND[11:0];
        4: req.addr = PSC_CSR_UNTRUSTED[11:0];
        default: req.addr = PSC_CSR_ENGINE_CYCLES_MAX[11:0];
      endcase
    end else req.addr = CSR_ADDR_W'($urandom);
    if (req.addr == PSC_CSR_FAULT_STATUS[11:0] && req.write && $urandom_range(1) == 0) begin
      req.data[PSC_FAULT_STATUS_OVERFLOW_SHIFT] = 1'b1;
      req.strb[1] = 1'b1;
    end
    req.addr = with_low_bits(req.addr);
    return req;
  endfunction

  task automatic test_random(int unsigned accesses, int unsigned reset_every);
    int unsigned issued;
    int unsigned next_reset;
    int unsigned next_print;
    $display("test random: start, %0d accesses, reset every %0d", accesses, reset_every);
    reset_dut(2, 0);
    random_events = 1'b1;
    issued = 0;
    next_reset = reset_every;
    next_print = 500;
    while (issued < accesses || !master.idle()) begin
      // Change the traffic mix now and then
      if (cycle % 500 == 0) begin
        master.max_delay = $urandom_range(4);
        master.ready_percent = 30 + $urandom_range(70);
        event_percent = $urandom_range(60);
        done_percent = $urandom_range(30);
        flag_percent = $urandom_range(10);
        for (int unsigned s = 0; s < TB_FAULT_SOURCES; s++)
        sources[s].offer_percent = $urandom_range(15);
      end
      if (issued < accesses) begin
        while (master.pending_writes() < 2 && $urandom_range(
            3
        ) != 0 && issued < accesses) begin
          csr_req_t req;
          req = random_request();
          req.write = 1'b1;
          void'(master.push(req));
          issued++;
        end
        while (master.pending_reads() < 2 && $urandom_range(
            3
        ) != 0 && issued < accesses) begin
          csr_req_t req;
          req = random_request();
          req.write = 1'b0;
          void'(master.push(req));
          issued++;
        end
      end
      if ($urandom_range(9) == 0) late_level = 16'($urandom) & 16'($urandom) & 16'($urandom);
      if ($urandom_range(49) == 0) init_done_level = ~init_done_level;
      if ($urandom_range(49) == 0) running_level = ~running_level;
      if ($urandom_range(19) == 0)
        round_level = $urandom_range(3) == 0 ? round_t'($urandom) : round_level + 1;
      if (reset_every != 0 && issued >= next_reset) begin
        next_reset += reset_every;
        $display("random: reset after %0d accesses at cycle %0d", issued, cycle);
        reset_dut($urandom_range(3), 1'($urandom_range(1)));
      end else begin
        tick();
      end
      if (issued >= next_print) begin
        next_print += 500;
        $display("random: %0d accesses, cycle %0d, %0d checks, %0d failed", issued, cycle,
                 psc_tb_csr_report::checks, psc_tb_csr_report::failures);
      end
    end
    random_events = 1'b0;
    for (int unsigned s = 0; s < TB_FAULT_SOURCES; s++) sources[s].offer_percent = 0;
    late_level = '0;
    settle(8);
    $display("test random: done, cycle %0d, %0d checks, %0d records logged, %0d dropped", cycle,
             psc_tb_csr_report::checks, model.logged, model.dropped);
  endtask

  initial begin
    int unsigned seed;
    int unsigned accesses;
    int unsigned reset_every;

    rst_n = 1'b1;
    csr_in = '0;
    unit_in = '0;
    cycle = 0;
    release_cycle = 0;
    quiet = 1'b1;
    random_events = 1'b0;
    event_percent = 20;
    done_percent = 10;
    flag_percent = 5;
    next_events = '0;
    next_untrusted_set = '0;
    next_alloc = '0;
    next_done_valid = '0;
    next_done = '0;
    late_level = '0;
    init_done_level = 1'b0;
    running_level = 1'b0;
    round_level = '0;
    arready_early = 1'b0;
    fault_ready_early = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("accesses=%d", accesses)) accesses = 4000;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 1500;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    void'($urandom(seed));
    $display("tb_health_csr: SURGERY_EN %0d, seed %0d, tests %s", SURGERY_EN, seed, tests);

    master = new();
    model  = new(SURGERY_EN != 0);
    foreach (sources[i]) sources[i] = new(i);

    // Reset falls before the first rising edge
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    cycle++;
    repeat (2) tick();
    release_reset();

    if (enabled("reset_values")) test_reset_values();
    if (enabled("rw_fields")) test_rw_fields();
    if (enabled("read_only")) test_read_only();
    if (enabled("unmapped")) test_unmapped();
    if (enabled("w1s_w1c")) test_w1s_w1c();
    if (enabled("counters")) test_counters();
    if (enabled("counter_clear")) test_counter_clear();
    if (enabled("engine_max")) test_engine_max();
    if (enabled("fault_log")) test_fault_log();
    if (enabled("untrusted")) test_untrusted();
    if (enabled("hold")) test_hold();
    if (enabled("status")) test_status();
    if (enabled("same_edge")) test_same_edge();
    if (enabled("reset_port")) test_reset_port();
    if (enabled("random")) test_random(accesses, reset_every);

    report_end();
    if (psc_tb_csr_report::checks == 0) begin
      $fatal(1, "FAIL: no checks ran");
    end else if (psc_tb_csr_report::failures == 0) begin
      $display("PASS: %0d checks", psc_tb_csr_report::checks);
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", psc_tb_csr_report::failures,
             psc_tb_csr_report::checks);
    end
    $finish;
  end

endmodule
