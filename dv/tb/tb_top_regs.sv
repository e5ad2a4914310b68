// Register set testbench of the top level

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb_top_regs;
  import psc_pkg::*;
  import psc_frontend_pkg::build_packet_bits;
  import psc_frontend_pkg::crc32_packet;
  import psc_tb_top_pkg::*;
  import psc_tb_csr_regs_pkg::*;

  parameter bit SURGERY_EN = 1'b1;

  localparam realtime ClockPeriod = 2ns;
  localparam realtime SampleLead = 0.1ns;
  localparam int unsigned ResetCycles = 10;
  localparam longint InitLimitCycles = 4200;
  localparam longint InitPollLimit = 6000;
  localparam longint AccessLimit = 2000;
  localparam longint SettleCycles = 100;
  localparam int unsigned StatusRounds = 5;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;
  localparam int unsigned RandomAccesses = 400;
  localparam logic [31:0] FrozenPeriod = 32'd65535;
  localparam int unsigned CounterCount = PSC_NUM_COUNTERS;

  typedef psc_tb_csr_pkg::csr_in_t csr_in_t;
  typedef psc_tb_csr_pkg::csr_out_t csr_out_t;
  typedef psc_tb_csr_pkg::csr_req_t csr_req_t;
  typedef psc_tb_csr_pkg::csr_done_t csr_done_t;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle;

  logic hold;

  // Bench's own register manager, which owns the port while own_sel is set
  bit own_sel;
  csr_in_t own_in;
  csr_out_t own_out;
  psc_tb_csr_pkg::psc_tb_csr_master master;

  // Bench state
  string part;
  scenario_c sc;
  scoreboard_c sb;
  bit started;
  longint start_cycle;
  longint rise_cycle;
  longint hold_rises;
  logic hold_last;

  // Clock and cycle count
  always #(ClockPeriod / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  psc_tb_top_harness #(
      .SURGERY_EN(SURGERY_EN)
  ) u_harness (
      .mgr_sel_i(own_sel),
      .mgr_i    (own_in),
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .hold_o   (hold)
  );

  // Rising edges of the hold output while a scenario runs
  always @(posedge clk) begin
    if (rst_n && started) begin
      if (hold === 1'b1 && hold_last !== 1'b1) begin
        hold_rises++;
      end
      hold_last = hold;
    end
  end

  // Own register manager and its protocol checks

  // Edges since the release of the reset, and the handshakes that owe a response
  longint edges_after_reset;
  bit write_owed;
  bit read_owed;
  bit write_response_due;
  bit read_response_due;
  longint protocol_errors;

  function automatic void protocol_fail(string what);
    protocol_errors++;
    if (protocol_errors <= 10) begin
      report_c::fail($sformatf("register port: %s", what));
    end
  endfunction

  // Sample the port just before each edge, check it and let the manager observe it
  initial begin
    csr_in_t ci;
    csr_out_t co;
    bit write_handshake;
    bit read_handshake;
    own_in = '0;
    forever begin
      @(negedge clk);
      ci = own_in;
      if (own_sel && master != null) begin
        master.drive(ci);
      end
      own_in = ci;
      #(ClockPeriod / 2 - SampleLead);
      co.awready = u_harness.csr_awready;
      co.wready = u_harness.csr_wready;
      co.bvalid = u_harness.csr_bvalid;
      co.bresp = u_harness.csr_bresp;
      co.arready = u_harness.csr_arready;
      co.rvalid = u_harness.csr_rvalid;
      co.rdata = u_harness.csr_rdata;
      co.rresp = u_harness.csr_rresp;
      own_out = co;
      if (!rst_n) begin
        write_owed = 1'b0;
        read_owed = 1'b0;
        write_response_due = 1'b0;
        read_response_due = 1'b0;
        continue;
      end
      edges_after_reset++;
      if (!own_sel) begin
        continue;
      end
      write_handshake = ci.awvalid && co.awready && ci.wvalid && co.wready;
      read_handshake = ci.arvalid && co.arready;

      // Check that the ready signals stay low up to cycle 2 after the reset; the first sample
      // after the release lies in cycle 0
      if (edges_after_reset <= 3 && (co.awready || co.wready || co.arready)) begin
        protocol_fail($sformatf("a ready signal is high in cycle %0d after the reset",
                                edges_after_reset - 1));
      end

      // Check that a write takes address and data at the same edge
      if ((ci.awvalid && co.awready) != (ci.wvalid && co.wready)) begin
        protocol_fail($sformatf("address and data of a write taken apart (AW %0d%0d W %0d%0d)",
                                ci.awvalid, co.awready, ci.wvalid, co.wready));
      end

      // Check that each response comes in the cycle after its handshake
      if (write_response_due && !co.bvalid) begin
        protocol_fail("BVALID is low in the cycle after the write handshake");
      end
      if (read_response_due && !co.rvalid) begin
        protocol_fail("RVALID is low in the cycle after the read handshake");
      end
      write_response_due = write_handshake;
      read_response_due = read_handshake;

      // Check that no channel takes a second transaction before its response is taken
      if (write_handshake && write_owed && !(co.bvalid && ci.bready)) begin
        protocol_fail("a write was accepted while the previous response was not taken");
      end
      if (read_handshake && read_owed && !(co.rvalid && ci.rready)) begin
        protocol_fail("a read was accepted while the previous data were not taken");
      end
      if (co.bvalid && ci.bready) begin
        write_owed = 1'b0;
      end
      if (co.rvalid && ci.rready) begin
        read_owed = 1'b0;
      end
      if (write_handshake) begin
        write_owed = 1'b1;
      end
      if (read_handshake) begin
        read_owed = 1'b1;
      end
      if (master != null) begin
        master.observe(ci, co, cycle);
      end
    end
  end

  function automatic int push_write(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                                    logic [3:0] strb);
    csr_req_t req;
    req.write = 1'b1;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    return master.push(req);
  endfunction

  function automatic int push_read(logic [CSR_ADDR_W-1:0] addr);
    csr_req_t req;
    req.write = 1'b0;
    req.addr = addr;
    req.data = '0;
    req.strb = '0;
    return master.push(req);
  endfunction

  task automatic wait_done(int tag, output csr_done_t done);
    longint limit;
    limit = cycle + AccessLimit;
    while (!master.take_done(tag, done)) begin
      @(posedge clk);
      if (cycle > limit) begin
        $fatal(1, "FAIL: register access %0d of the bench did not complete", tag);
      end
    end
  endtask

  // One access by whichever manager owns the port; handshake is the cycle before its edge
  task automatic reg_write(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp,
                           output longint handshake);
    csr_done_t done;
    if (own_sel) begin
      wait_done(push_write(addr, data, strb), done);
      resp = done.resp;
      handshake = done.hs_cycle;
    end else begin
      u_harness.u_cpu.csr_write(addr, data, strb, resp, handshake);
    end
  endtask

  task automatic reg_read(input logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, output longint handshake);
    csr_done_t done;
    if (own_sel) begin
      wait_done(push_read(addr), done);
      data = done.rdata;
      resp = done.resp;
      handshake = done.hs_cycle;
    end else begin
      u_harness.u_cpu.csr_read(addr, data, resp, handshake);
    end
  endtask

  // Write with all strobes and expect OKAY
  task automatic write_ok(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] data,
                          output longint handshake);
    logic [1:0] resp;
    reg_write(addr, data, 4'hF, resp, handshake);
    report_c::check_equal($sformatf("write %03h response", addr), resp, RespOkay);
  endtask

  task automatic read_ok(input logic [CSR_ADDR_W-1:0] addr, output logic [31:0] data,
                         output longint handshake);
    logic [1:0] resp;
    reg_read(addr, data, resp, handshake);
    report_c::check_equal($sformatf("read %03h response", addr), resp, RespOkay);
  endtask

  task automatic check_register(input logic [CSR_ADDR_W-1:0] addr, input logic [31:0] expected,
                                input string name);
    logic [31:0] data;
    longint handshake;
    read_ok(addr, data, handshake);
    report_c::check_equal(name, data, expected);
  endtask

  function automatic logic [CSR_ADDR_W-1:0] counter_addr(int unsigned index);
    return CSR_ADDR_W'(PSC_CSR_COUNTER_BASE + PSC_CSR_COUNTER_STRIDE * index);
  endfunction

  task automatic read_counters(output logic [31:0] count[CounterCount]);
    longint handshake;
    for (int i = 0; i < CounterCount; i++) begin
      read_ok(counter_addr(i), count[i], handshake);
    end
  endtask

  // Register map of the interface chapter

  // Writable bits of each RW register; START of CTRL is W1S and handled apart
  function automatic logic [31:0] rw_mask(logic [CSR_ADDR_W-1:0] addr);
    case (32'(addr))
      PSC_CSR_CTRL: return PSC_CTRL_SCRUB_EN_MASK;
      PSC_CSR_ROUND_PERIOD: return PSC_ROUND_PERIOD_MASK;
      PSC_CSR_CMD_LEAD: return PSC_CMD_LEAD_MASK;
      PSC_CSR_LINK_TIMING:
      return PSC_LINK_TIMING_MISS_ROUNDS_MASK | PSC_LINK_TIMING_RETRY_ROUNDS_MASK |
          PSC_LINK_TIMING_REPLAY_DEADLINE_MASK | PSC_LINK_TIMING_AHEAD_ROUNDS_MASK;
      PSC_CSR_DEADLINES:
      return PSC_DEADLINES_SOFT_DEADLINE_MASK | PSC_DEADLINES_HARD_DEADLINE_MASK;
      PSC_CSR_SCRUB_INTERVAL: return PSC_SCRUB_INTERVAL_MASK;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(logic [CSR_ADDR_W-1:0] addr);
    case (32'(addr))
      PSC_CSR_CTRL: return PSC_CSR_CTRL_RESET;
      PSC_CSR_ROUND_PERIOD: return PSC_CSR_ROUND_PERIOD_RESET;
      PSC_CSR_CMD_LEAD: return PSC_CSR_CMD_LEAD_RESET;
      PSC_CSR_LINK_TIMING: return PSC_CSR_LINK_TIMING_RESET;
      PSC_CSR_DEADLINES: return PSC_CSR_DEADLINES_RESET;
      PSC_CSR_SCRUB_INTERVAL: return PSC_CSR_SCRUB_INTERVAL_RESET;
      default: return '0;
    endcase
  endfunction

  localparam int unsigned NumRw = 6;
  localparam logic [CSR_ADDR_W-1:0] RwAddrs[NumRw] = '{
      CSR_ADDR_W'(PSC_CSR_CTRL),
      CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD),
      CSR_ADDR_W'(PSC_CSR_CMD_LEAD),
      CSR_ADDR_W'(PSC_CSR_LINK_TIMING),
      CSR_ADDR_W'(PSC_CSR_DEADLINES),
      CSR_ADDR_W'(PSC_CSR_SCRUB_INTERVAL)
  };

  // Read-only registers other than the counters
  localparam int unsigned NumRo = 7;
  localparam logic [CSR_ADDR_W-1:0] RoAddrs[NumRo] = '{
      CSR_ADDR_W'(PSC_CSR_ID),
      CSR_ADDR_W'(PSC_CSR_CONFIG),
      CSR_ADDR_W'(PSC_CSR_STATUS),
      CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND),
      CSR_ADDR_W'(PSC_CSR_FAULT_DATA),
      CSR_ADDR_W'(PSC_CSR_UNTRUSTED),
      CSR_ADDR_W'(PSC_CSR_ENGINE_CYCLES_MAX)
  };

  function automatic bit mapped(logic [CSR_ADDR_W-1:0] addr);
    logic [31:0] word;
    word = 32'({addr[CSR_ADDR_W-1:2], 2'b00});
    if (word >= PSC_CSR_COUNTER_BASE &&
        word < PSC_CSR_COUNTER_BASE + PSC_CSR_COUNTER_STRIDE * PSC_NUM_COUNTERS) begin
      return 1'b1;
    end
    return word inside {PSC_CSR_ID, PSC_CSR_CONFIG, PSC_CSR_CTRL, PSC_CSR_STATUS,
                        PSC_CSR_ROUND_PERIOD, PSC_CSR_CURRENT_ROUND, PSC_CSR_CMD_LEAD,
                        PSC_CSR_LINK_TIMING, PSC_CSR_DEADLINES, PSC_CSR_SCRUB_INTERVAL,
                        PSC_CSR_COUNTER_CLEAR, PSC_CSR_FAULT_STATUS, PSC_CSR_FAULT_DATA,
                        PSC_CSR_UNTRUSTED, PSC_CSR_ENGINE_CYCLES_MAX};
  endfunction

  // Test whether a write to the word is answered OKAY: RW, W1S, W1C and WO registers
  function automatic bit writable(logic [CSR_ADDR_W-1:0] addr);
    logic [31:0] word;
    word = 32'({addr[CSR_ADDR_W-1:2], 2'b00});
    return word inside {PSC_CSR_CTRL, PSC_CSR_ROUND_PERIOD, PSC_CSR_CMD_LEAD, PSC_CSR_LINK_TIMING,
                        PSC_CSR_DEADLINES, PSC_CSR_SCRUB_INTERVAL, PSC_CSR_COUNTER_CLEAR,
                        PSC_CSR_FAULT_STATUS};
  endfunction

  function automatic logic [31:0] strobe_bytes(logic [3:0] strb);
    logic [31:0] bytes;
    for (int b = 0; b < 4; b++) begin
      bytes[8*b+:8] = {8{strb[b]}};
    end
    return bytes;
  endfunction

  // Shadow of the RW registers, with START kept apart
  logic [31:0] shadow[logic [CSR_ADDR_W-1:0]];
  bit shadow_start;

  function automatic void shadow_reset();
    foreach (RwAddrs[i]) begin
      shadow[RwAddrs[i]] = reset_value(RwAddrs[i]) & rw_mask(RwAddrs[i]);
    end
    shadow_start = 1'b0;
  endfunction

  // Apply one write to the shadow as the register port rules state
  function automatic void shadow_write(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data,
                                       logic [3:0] strb);
    logic [CSR_ADDR_W-1:0] word;
    logic [31:0] bytes;
    word = {addr[CSR_ADDR_W-1:2], 2'b00};
    bytes = strobe_bytes(strb);
    if (shadow.exists(word)) begin
      shadow[word] = ((shadow[word] & ~bytes) | (data & bytes)) & rw_mask(word);
    end
    if (32'(word) == PSC_CSR_CTRL && (data & bytes & PSC_CTRL_START_MASK) != 0) begin
      shadow_start = 1'b1;
    end
  endfunction

  // Expected read of an idle block after the sweep: {resp, data}; counters and log empty
  function automatic logic [33:0] idle_read(logic [CSR_ADDR_W-1:0] addr);
    logic [CSR_ADDR_W-1:0] word;
    logic [31:0] value;
    word = {addr[CSR_ADDR_W-1:2], 2'b00};
    if (!mapped(word)) begin
      return {RespSlverr, 32'h0};
    end
    value = '0;
    case (32'(word))
      PSC_CSR_ID: value = PSC_CSR_ID_RESET;
      PSC_CSR_CONFIG: value = SURGERY_EN ? PSC_CSR_CONFIG_RESET_A : PSC_CSR_CONFIG_RESET_B;
      PSC_CSR_CTRL: value = shadow[word] | (shadow_start ? PSC_CTRL_START_MASK : 32'h0);
      PSC_CSR_STATUS:
      value = PSC_STATUS_INIT_DONE_MASK | (shadow_start ? PSC_STATUS_RUNNING_MASK : 32'h0);
      default: begin
        if (shadow.exists(word)) begin
          value = shadow[word];
        end
      end
    endcase
    return {RespOkay, value};
  endfunction

  // Reset and initialization

  // Assert the reset, release it between edges and return in cycle 1
  task automatic reset_block();
    #(ClockPeriod * 0.3);
    rst_n = 1'b0;
    started = 1'b0;
    master.flush();
    u_harness.u_frontend.flush();
    u_harness.u_cpu.flush();
    repeat (ResetCycles) begin
      @(posedge clk);
    end
    #(ClockPeriod * 0.45);
    edges_after_reset = 0;
    rst_n = 1'b1;
    rise_cycle = cycle;
    shadow_reset();
    @(posedge clk);
  endtask

  // Poll STATUS until INIT_DONE
  task automatic wait_init();
    logic [31:0] data;
    longint handshake;
    do begin
      read_ok(CSR_ADDR_W'(PSC_CSR_STATUS), data, handshake);
      if (!data[PSC_STATUS_INIT_DONE_SHIFT]) begin
        report_c::check(!data[PSC_STATUS_RUNNING_SHIFT], $sformatf(
                        "STATUS %0h: RUNNING before INIT_DONE", data));
      end
      if (handshake - rise_cycle > InitPollLimit) begin
        $fatal(1, "FAIL: STATUS.INIT_DONE still 0 %0d cycles after reset", handshake - rise_cycle);
      end
    end while (!data[PSC_STATUS_INIT_DONE_SHIFT]);
    report_c::check(handshake - rise_cycle + 1 <= InitLimitCycles + 2, $sformatf(
                    "INIT_DONE first read at cycle %0d after reset", handshake - rise_cycle + 1));
    $display("INIT_DONE read at cycle %0d after reset", handshake - rise_cycle + 1);
  endtask

  // Every mapped register of an idle block against its reset value
  task automatic check_reset_values(string when);
    logic [31:0] data;
    logic [33:0] expected;
    logic [1:0] resp;
    longint handshake;
    for (int word = 0; word <= 32'h8C; word += 4) begin
      if (!mapped(CSR_ADDR_W'(word))) begin
        continue;
      end
      expected = idle_read(CSR_ADDR_W'(word));
      reg_read(CSR_ADDR_W'(word), data, resp, handshake);
      report_c::check(resp === expected[33:32] && data === expected[31:0], $sformatf(
                      "%s: register %03h reads %08h response %0d, expected %08h response %0d",
                      when, word, data, resp, expected[31:0], expected[33:32]));
    end
  endtask

  // Part port: the AXI4-Lite port of an idle block

  // Write and read started in cycle 1 after the reset
  task automatic first_cycle_access();
    csr_done_t write_done;
    csr_done_t read_done;
    int write_tag;
    int read_tag;
    logic [31:0] data;
    longint handshake;
    master.max_delay = 0;
    master.ready_percent = 100;
    write_tag = push_write(CSR_ADDR_W'(PSC_CSR_SCRUB_INTERVAL), 32'h0000_1234, 4'hF);
    read_tag = push_read(CSR_ADDR_W'(PSC_CSR_ID));
    wait_done(write_tag, write_done);
    wait_done(read_tag, read_done);
    $display("write and read started in cycle 1: taken at edges %0d and %0d after reset",
             write_done.hs_cycle - rise_cycle + 1, read_done.hs_cycle - rise_cycle + 1);
    report_c::check(write_done.hs_cycle - rise_cycle + 1 inside {[4 : 5]}, $sformatf(
                    "write started in cycle 1 taken at edge %0d, expected 4 or 5",
                    write_done.hs_cycle - rise_cycle + 1));
    report_c::check(read_done.hs_cycle - rise_cycle + 1 inside {[4 : 5]}, $sformatf(
                    "read started in cycle 1 taken at edge %0d, expected 4 or 5",
                    read_done.hs_cycle - rise_cycle + 1));
    report_c::check_equal("first write response", write_done.resp, RespOkay);
    report_c::check_equal("first read response", read_done.resp, RespOkay);
    report_c::check_equal("first read of ID", read_done.rdata, PSC_CSR_ID_RESET);
    shadow_write(CSR_ADDR_W'(PSC_CSR_SCRUB_INTERVAL), 32'h0000_1234, 4'hF);

    // Check that the write made during the sweep took effect, and that the sweep still runs
    read_ok(CSR_ADDR_W'(PSC_CSR_STATUS), data, handshake);
    report_c::check_equal("STATUS early in the sweep", data, 32'h0);
    check_register(CSR_ADDR_W'(PSC_CSR_SCRUB_INTERVAL), 32'h0000_1234,
                   "SCRUB_INTERVAL written during the sweep");
    write_ok(CSR_ADDR_W'(PSC_CSR_SCRUB_INTERVAL), PSC_CSR_SCRUB_INTERVAL_RESET, handshake);
    shadow_write(CSR_ADDR_W'(PSC_CSR_SCRUB_INTERVAL), PSC_CSR_SCRUB_INTERVAL_RESET, 4'hF);
  endtask

  // Writes to read-only registers: SLVERR and no change; COUNTER_CLEAR reads 0
  task automatic read_only_writes();
    logic [1:0] resp;
    longint handshake;
    logic [CSR_ADDR_W-1:0] addr;
    for (int i = 0; i < NumRo + CounterCount; i++) begin
      addr = i < NumRo ? RoAddrs[i] : counter_addr(i - NumRo);
      reg_write(addr, $urandom, 4'hF, resp, handshake);
      report_c::check_equal($sformatf("write to read-only %03h: response", addr), resp,
                            RespSlverr);
    end
    reg_write(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h0, 4'hF, resp, handshake);
    report_c::check_equal("COUNTER_CLEAR write of 0: response", resp, RespOkay);
    reg_write(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, 4'hF, resp, handshake);
    report_c::check_equal("COUNTER_CLEAR write of 1: response", resp, RespOkay);
    check_reset_values("after writes to read-only registers");
  endtask

  // Every strobe pattern on every RW register, W1S START and W1C OVERFLOW with strobes
  task automatic strobe_writes();
    logic [1:0] resp;
    longint handshake;
    logic [31:0] data;
    logic [CSR_ADDR_W-1:0] addr;
    foreach (RwAddrs[i]) begin
      addr = RwAddrs[i];
      for (int strb = 0; strb < 16; strb++) begin
        data = $urandom;

        // Keep START clear here; its strobe rule is checked below
        if (32'(addr) == PSC_CSR_CTRL) begin
          data[PSC_CTRL_START_SHIFT] = 1'b0;
        end
        reg_write(addr, data, 4'(strb), resp, handshake);
        report_c::check_equal($sformatf("write %03h strobes %04b: response", addr, strb), resp,
                              RespOkay);
        shadow_write(addr, data, 4'(strb));
        check_register(addr, idle_read(addr), $sformatf(
                       "%03h after a write of %08h with strobes %04b", addr, data, strb));
      end
    end

    // START with its byte's strobe clear sees zero
    reg_write(CSR_ADDR_W'(PSC_CSR_CTRL), 32'hFFFF_FFFD, 4'b1110, resp, handshake);
    report_c::check_equal("CTRL write without byte 0: response", resp, RespOkay);
    check_register(CSR_ADDR_W'(PSC_CSR_CTRL), idle_read(CSR_ADDR_W'(PSC_CSR_CTRL)),
                   "CTRL after START written with its strobe clear");
    check_register(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), 32'h0, "CURRENT_ROUND without START");

    // FAULT_STATUS: LEVEL read-only, OVERFLOW W1C of a clear bit, every strobe
    for (int strb = 0; strb < 16; strb++) begin
      reg_write(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'hFFFF_FFFF, 4'(strb), resp, handshake);
      report_c::check_equal($sformatf("FAULT_STATUS write with strobes %04b: response", strb),
                            resp, RespOkay);
    end
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'h0, "FAULT_STATUS after writes of ones");

    // COUNTER_CLEAR with no strobe, and every other strobe pattern
    for (int strb = 0; strb < 16; strb++) begin
      reg_write(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'hFFFF_FFFF, 4'(strb), resp, handshake);
      report_c::check_equal($sformatf("COUNTER_CLEAR write with strobes %04b: response", strb),
                            resp, RespOkay);
    end

    // Back to the reset values
    foreach (RwAddrs[i]) begin
      write_ok(RwAddrs[i], reset_value(RwAddrs[i]) & ~PSC_CTRL_START_MASK, handshake);
      shadow_write(RwAddrs[i], reset_value(RwAddrs[i]) & ~PSC_CTRL_START_MASK, 4'hF);
    end
    check_reset_values("after the strobe writes");
  endtask

  // Unmapped words and the ignored address bits 1:0
  task automatic unmapped_accesses();
    logic [1:0] resp;
    longint handshake;
    logic [31:0] data;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_ADDR_W-1:0] list[$];
    list = {12'h028, 12'h02C, 12'h030, 12'h034, 12'h038, 12'h090, 12'h094, 12'h0FC, 12'h100,
            12'h3FC, 12'h400, 12'h800, 12'hFFC, 12'h02B, 12'h091};
    while (list.size() < 40) begin
      addr = CSR_ADDR_W'($urandom);
      if (!mapped(addr)) begin
        list.push_back(addr);
      end
    end
    foreach (list[i]) begin
      reg_read(list[i], data, resp, handshake);
      report_c::check(resp === RespSlverr && data === 32'h0, $sformatf(
                      "read of unmapped %03h: %08h response %0d, expected 0 and SLVERR", list[i],
                      data, resp));
      reg_write(list[i], 32'hFFFF_FFFF, 4'hF, resp, handshake);
      report_c::check_equal($sformatf("write to unmapped %03h: response", list[i]), resp,
                            RespSlverr);
    end
    check_reset_values("after the unmapped accesses");

    // Address bits 1:0 select nothing
    for (int low = 1; low < 4; low++) begin
      check_register(CSR_ADDR_W'(PSC_CSR_ID + low), PSC_CSR_ID_RESET, $sformatf(
                     "ID read at offset %0d", low));
      reg_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD + low), 32'(10 + low), 4'hF, resp, handshake);
      report_c::check_equal($sformatf("CMD_LEAD write at offset %0d: response", low), resp,
                            RespOkay);
      shadow_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'(10 + low), 4'hF);
      check_register(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'(10 + low), $sformatf(
                     "CMD_LEAD written at offset %0d", low));
    end
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, handshake);
    shadow_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, 4'hF);
  endtask

  // Read and write of one register at the same edge: the read returns the old value
  task automatic same_edge_access();
    csr_done_t write_done;
    csr_done_t read_done;
    int write_tag;
    int read_tag;
    logic [31:0] old_value;
    for (int n = 0; n < 4; n++) begin
      old_value = shadow[CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD)];
      write_tag = push_write(CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD), 32'(1000 + n), 4'hF);
      read_tag = push_read(CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD));
      wait_done(write_tag, write_done);
      wait_done(read_tag, read_done);
      shadow_write(CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD), 32'(1000 + n), 4'hF);
      report_c::check_equal("same-edge write and read: handshake edges", read_done.hs_cycle,
                            write_done.hs_cycle);
      report_c::check_equal("read at the edge of a write of the same register", read_done.rdata,
                            old_value);
      report_c::check_equal("write response", write_done.resp, RespOkay);
    end
    check_register(CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD), 32'd1003, "ROUND_PERIOD after the writes");
  endtask

  // Backpressure on every channel, address and data apart in both orders
  task automatic backpressure();
    csr_done_t write_done;
    csr_done_t read_done;
    csr_done_t second_done;
    int write_tag;
    int read_tag;
    int second_tag;
    logic [31:0] value;
    longint handshake;
    master.max_delay = 0;
    master.ready_percent = 100;

    // Address before data, then data before address
    for (int order = 0; order < 2; order++) begin
      for (int gap = 1; gap <= 4; gap++) begin
        value = 32'(100 * order + gap);
        master.aw_delay_next = order == 0 ? 0 : gap;
        master.w_delay_next = order == 0 ? gap : 0;
        write_tag = push_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), value, 4'hF);
        wait_done(write_tag, write_done);
        report_c::check_equal($sformatf("write with %s first by %0d cycles: response",
                                        order == 0 ? "address" : "data", gap), write_done.resp,
                              RespOkay);
        shadow_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), value, 4'hF);
        check_register(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), value, $sformatf(
                       "CMD_LEAD after a write with %s first", order == 0 ? "address" : "data"));
      end
    end

    // Write response held off: the next write waits, a read passes
    master.hold_b = 1'b1;
    write_tag = push_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'd21, 4'hF);
    second_tag = push_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'd22, 4'hF);
    repeat (3) @(posedge clk);
    read_tag = push_read(CSR_ADDR_W'(PSC_CSR_CMD_LEAD));
    wait_done(read_tag, read_done);
    report_c::check_equal("read while a write response is held: data", read_done.rdata, 32'd21);
    repeat (12) @(posedge clk);
    report_c::check(!master.take_done(write_tag, write_done),
                    "write response taken while BREADY was held low");
    master.hold_b = 1'b0;
    wait_done(write_tag, write_done);
    wait_done(second_tag, second_done);
    report_c::check(second_done.hs_cycle >= write_done.done_cycle, $sformatf(
                    "second write taken at %0d, before the first response at %0d",
                    second_done.hs_cycle, write_done.done_cycle));
    report_c::check(write_done.done_cycle - write_done.hs_cycle >= 12, $sformatf(
                    "held write response finished %0d cycles after its handshake",
                    write_done.done_cycle - write_done.hs_cycle));
    shadow_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'd22, 4'hF);

    // Read data held off: the next read waits, a write passes
    master.hold_r = 1'b1;
    read_tag = push_read(CSR_ADDR_W'(PSC_CSR_CMD_LEAD));
    second_tag = push_read(CSR_ADDR_W'(PSC_CSR_ID));
    repeat (3) @(posedge clk);
    write_tag = push_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'd23, 4'hF);
    wait_done(write_tag, write_done);
    report_c::check_equal("write while read data are held: response", write_done.resp, RespOkay);
    repeat (12) @(posedge clk);
    report_c::check(!master.take_done(read_tag, read_done),
                    "read data taken while RREADY was held low");
    master.hold_r = 1'b0;
    wait_done(read_tag, read_done);
    wait_done(second_tag, second_done);
    report_c::check_equal("held read: data sampled at its handshake", read_done.rdata, 32'd22);
    report_c::check_equal("read after the held one", second_done.rdata, PSC_CSR_ID_RESET);
    report_c::check(second_done.hs_cycle >= read_done.done_cycle, $sformatf(
                    "second read taken at %0d, before the first data at %0d",
                    second_done.hs_cycle, read_done.done_cycle));
    shadow_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'd23, 4'hF);
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, handshake);
    shadow_write(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, 4'hF);
  endtask

  // Random accesses back to back with random valid delays and response backpressure; reads
  // are checked against the writes taken at earlier edges
  task automatic random_accesses(int unsigned count, int max_delay, int ready_percent);
    int tags[$];
    csr_done_t dones[$];
    csr_done_t done;
    csr_req_t req;
    csr_done_t writes[$];
    logic [31:0] saved[logic [CSR_ADDR_W-1:0]];
    logic [33:0] expected;
    logic [CSR_ADDR_W-1:0] addr;
    int unsigned kind;
    longint first_cycle;
    longint last_cycle;
    master.max_delay = max_delay;
    master.ready_percent = ready_percent;
    saved = shadow;
    for (int i = 0; i < count; i++) begin
      kind = $urandom_range(9);
      if (kind < 5) begin
        addr = RwAddrs[$urandom_range(NumRw - 1)];
      end else if (kind < 7) begin
        addr = RoAddrs[$urandom_range(NumRo - 1)];
      end else if (kind < 8) begin
        addr = counter_addr($urandom_range(CounterCount - 1));
      end else begin
        addr = CSR_ADDR_W'($urandom);
      end
      req.write = $urandom_range(1);
      req.addr = addr;
      req.data = $urandom;
      if (32'({addr[CSR_ADDR_W-1:2], 2'b00}) == PSC_CSR_CTRL) begin
        req.data[PSC_CTRL_START_SHIFT] = 1'b0;
      end
      req.strb = $urandom_range(15);
      tags.push_back(master.push(req));
    end
    foreach (tags[i]) begin
      wait_done(tags[i], done);
      dones.push_back(done);
    end

    // Replay the writes in handshake order and check each read against the edge before it
    foreach (dones[i]) begin
      if (dones[i].req.write) begin
        writes.push_back(dones[i]);
      end
    end
    writes.sort() with (item.hs_cycle);
    shadow = saved;
    first_cycle = dones[0].hs_cycle;
    last_cycle = dones[0].hs_cycle;
    foreach (dones[i]) begin
      first_cycle = dones[i].hs_cycle < first_cycle ? dones[i].hs_cycle : first_cycle;
      last_cycle = dones[i].hs_cycle > last_cycle ? dones[i].hs_cycle : last_cycle;
    end
    for (longint at = first_cycle; at <= last_cycle; at++) begin
      foreach (dones[i]) begin
        if (!dones[i].req.write && dones[i].hs_cycle == at) begin
          expected = idle_read(dones[i].req.addr);
          report_c::check(dones[i].resp === expected[33:32] &&
                          dones[i].rdata === expected[31:0], $sformatf(
                          "random read %03h at %0d: %08h response %0d, expected %08h response %0d",
                          dones[i].req.addr, at, dones[i].rdata, dones[i].resp, expected[31:0],
                          expected[33:32]));
        end
      end
      while (writes.size() != 0 && writes[0].hs_cycle == at) begin
        done = writes.pop_front();
        report_c::check_equal($sformatf("random write %03h: response", done.req.addr), done.resp,
                              writable(done.req.addr) ? RespOkay : RespSlverr);
        shadow_write(done.req.addr, done.req.data, done.req.strb);
      end
    end
    $display("random accesses: %0d in %0d cycles, delays up to %0d, ready %0d %%", count,
             last_cycle - first_cycle + 1, max_delay, ready_percent);
  endtask

  task automatic run_port_part();
    longint handshake;
    first_cycle_access();
    wait_init();
    check_reset_values("after the sweep");
    read_only_writes();
    strobe_writes();
    unmapped_accesses();
    same_edge_access();
    backpressure();
    random_accesses(RandomAccesses, 3, 60);
    random_accesses(RandomAccesses, 0, 100);

    // Write every RW register, then check that a reset restores the reset values
    foreach (RwAddrs[i]) begin
      write_ok(RwAddrs[i], 32'hFFFF_FFFE, handshake);
    end
    reset_block();
    wait_init();
    check_reset_values("after a second reset");
  endtask

  // Part timer: START, ROUND_PERIOD, CMD_LEAD, command and packet counters, COUNTER_CLEAR

  int unsigned next_id;
  int unsigned expected_accept;
  int unsigned expected_reject;

  function automatic logic [CMD_W-1:0] alloc_word(int unsigned id, int unsigned tile,
                                                  logic [23:0] round);
    logic [CMD_W-1:0] word;
    word = '0;
    word[63:60] = 4'(PSC_OP_ALLOC);
    word[59:52] = 8'(id);
    word[51:48] = 4'(tile);
    word[41:38] = 4'd3;
    word[23:0] = round;
    return word;
  endfunction

  function automatic logic [RESULT_W-1:0] error_word(logic [CMD_W-1:0] command,
                                                     int unsigned code);
    logic [RESULT_W-1:0] word;
    word = '0;
    word[63:60] = 4'(PSC_RESULT_ERROR);
    word[59:44] = command[59:44];
    word[43:40] = 4'(code);
    word[23:0] = command[23:0];
    return word;
  endfunction

  // Cycles from an injection or a push in the middle of a cycle to its handshake
  longint cmd_lag;
  longint write_lag;

  // Step to just after the next falling edge, after the manager has driven the port
  task automatic at_mid();
    @(negedge clk);
    #(ClockPeriod / 10);
  endtask

  // Register the reply that a command expects before it goes out
  function automatic void expect_reply(logic [CMD_W-1:0] word, int unsigned code);
    if (code != 0) begin
      sb.add_expected(error_word(word, code));
      expected_reject++;
    end else begin
      expected_accept++;
    end
  endfunction

  // Wait until the command model has sent a word and return its handshake
  task automatic wait_taken(logic [CMD_W-1:0] word, output longint taken);
    longint limit;
    bit found;
    limit = cycle + AccessLimit;
    found = 1'b0;
    while (!found) begin
      for (int i = sb.cmds.size() - 1; i >= 0 && !found; i--) begin
        if (sb.cmds[i].word == word) begin
          found = 1'b1;
          taken = sb.cmds[i].sent_cycle;
        end
      end
      if (!found) begin
        @(posedge clk);
        if (cycle > limit) begin
          $fatal(1, "FAIL: command %016h not taken", word);
        end
      end
    end
  endtask

  // Send one command and wait until it has been taken; rejected ones expect their ERROR word
  task automatic send_command(logic [CMD_W-1:0] word, int unsigned code, output longint taken);
    longint injected;
    expect_reply(word, code);
    at_mid();
    injected = cycle;
    u_harness.u_cpu.inject(word);
    wait_taken(word, taken);
    cmd_lag = taken - injected;
  endtask

  // Measure the lag of a register write pushed in the middle of a cycle
  task automatic measure_write_lag(logic [CSR_ADDR_W-1:0] addr, logic [31:0] data);
    longint pushed;
    csr_done_t done;
    int tag;
    at_mid();
    pushed = cycle;
    tag = push_write(addr, data, 4'hF);
    wait_done(tag, done);
    write_lag = done.hs_cycle - pushed;
  endtask

  // Send a command and a register write so that the write's handshake lies delta edges after
  // the command's
  task automatic paired(input logic [CMD_W-1:0] word, input logic [CSR_ADDR_W-1:0] addr,
                        input logic [31:0] data, input longint delta, output longint taken,
                        output longint written);
    longint shift;
    int tag;
    csr_done_t done;
    shift = delta + cmd_lag - write_lag;
    at_mid();
    fork
      begin
        repeat (shift < 0 ? -shift : 0) at_mid();
        u_harness.u_cpu.inject(word);
      end
      begin
        repeat (shift > 0 ? shift : 0) at_mid();
        tag = push_write(addr, data, 4'hF);
      end
    join
    wait_done(tag, done);
    written = done.hs_cycle;
    wait_taken(word, taken);
  endtask

  // Read CURRENT_ROUND twice apart and check the rate against the period in force
  task automatic check_rate(int unsigned period, longint span, string what);
    logic [31:0] first;
    logic [31:0] last;
    longint first_at;
    longint last_at;
    longint ticks;
    longint low;
    longint high;
    int unsigned acting;
    acting = period < 2 ? 2 : period;
    read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), first, first_at);
    repeat (span) @(posedge clk);
    read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), last, last_at);
    ticks = longint'(last) - longint'(first);
    low = (last_at - first_at) / acting - 1;
    high = (last_at - first_at) / acting + 1;
    $display("%s: ROUND_PERIOD %0d, %0d rounds in %0d cycles", what, period, ticks,
             last_at - first_at);
    report_c::check(ticks >= low && ticks <= high, $sformatf(
                    "%s: %0d rounds in %0d cycles with ROUND_PERIOD %0d, expected %0d to %0d", what,
                    ticks, last_at - first_at, period, low, high));
  endtask

  // Change ROUND_PERIOD while the timer runs, right after a tick, then check the next tick
  // and the rate
  task automatic change_period(int unsigned period, int unsigned old_period, longint span);
    logic [31:0] round;
    logic [31:0] seen;
    longint handshake;
    longint written;
    longint limit;
    int unsigned acting_old;
    acting_old = old_period < 2 ? 2 : old_period;

    // Wait for a tick, so that the phase counter is small when the new value arrives
    read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), round, handshake);
    limit = handshake + 2 * acting_old + 100;
    do begin
      read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), seen, handshake);
    end while (seen == round && handshake < limit);
    report_c::check(seen != round, $sformatf("no tick within %0d cycles at ROUND_PERIOD %0d",
                                             2 * acting_old + 100, old_period));
    write_ok(CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD), period, written);

    // Check that the next tick does not wait for the old period to run out again
    round = seen;
    limit = written + acting_old + (period < 2 ? 2 : period) + 20;
    do begin
      read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), seen, handshake);
    end while (seen == round && handshake < limit);
    report_c::check(seen != round, $sformatf(
                    "ROUND_PERIOD %0d written at %0d: no tick by cycle %0d", period, written,
                    handshake));
    check_rate(period, span, $sformatf("ROUND_PERIOD changed from %0d", old_period));
  endtask

  // Freeze the timer and return the current round
  task automatic freeze_timer(output logic [23:0] current);
    logic [31:0] data;
    longint handshake;
    write_ok(CSR_ADDR_W'(PSC_CSR_ROUND_PERIOD), FrozenPeriod, handshake);
    repeat (10) @(posedge clk);
    read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), data, handshake);
    current = data[23:0];
  endtask

  // One lead setting: the round at the effective lead is rejected, the next one accepted
  task automatic lead_case(int unsigned lead, int unsigned ahead, logic [23:0] current,
                           int unsigned tile);
    longint handshake;
    longint taken;
    int unsigned acting;
    logic [31:0] timing;
    acting = lead < ahead + 2 ? ahead + 2 : lead;
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), lead, handshake);
    timing = PSC_CSR_LINK_TIMING_RESET & ~PSC_LINK_TIMING_AHEAD_ROUNDS_MASK;
    timing |= 32'(ahead) << PSC_LINK_TIMING_AHEAD_ROUNDS_SHIFT;
    write_ok(CSR_ADDR_W'(PSC_CSR_LINK_TIMING), timing, handshake);
    $display("CMD_LEAD %0d, AHEAD_ROUNDS %0d: lead in force %0d at round %0d", lead, ahead,
             acting, current);
    send_command(alloc_word(next_id++, tile, current + 24'(acting)), PSC_ERR_PAST_ROUND, taken);
    send_command(alloc_word(next_id++, tile, current + 24'(acting) + 24'd1), 0, taken);
  endtask

  // A CMD_LEAD write at the edge that takes a command is not yet seen by it
  task automatic lead_race(int unsigned old_lead, int unsigned new_lead, logic [23:0] current,
                           int unsigned tile);
    logic [CMD_W-1:0] word;
    int unsigned code;
    longint taken;
    longint written;
    measure_write_lag(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), old_lead);

    // Round that the old lead accepts and the new one rejects, or the other way round
    if (new_lead > old_lead) begin
      word = alloc_word(next_id++, tile, current + 24'(old_lead) + 24'd1);
      code = 0;
    end else begin
      word = alloc_word(next_id++, tile, current + 24'(new_lead) + 24'd1);
      code = PSC_ERR_PAST_ROUND;
    end
    expect_reply(word, code);
    paired(word, CSR_ADDR_W'(PSC_CSR_CMD_LEAD), new_lead, 0, taken, written);
    $display("CMD_LEAD %0d -> %0d: command taken at %0d, write at %0d (lags %0d and %0d)",
             old_lead, new_lead, taken, written, cmd_lag, write_lag);
    report_c::check(taken == written, $sformatf(
                    "CMD_LEAD race: command taken at %0d and write at %0d, not at the same edge",
                    taken, written));
  endtask

  // Packets that a block without a live tile drops: stray ones and bad CRCs
  int unsigned strays_sent;
  int unsigned crcs_sent;

  task automatic send_idle_packets(logic [23:0] current);
    packet_bits_t bits;
    for (int i = 0; i < 3; i++) begin
      u_harness.u_frontend.inject(build_packet_bits(4'(5 + i), 4'(PKT_SYNDROME), 1'b0,
                                                    16'(current + i), '0));
      strays_sent++;
    end

    // Tile field of 8 and above, and an unknown kind
    u_harness.u_frontend.inject(build_packet_bits(4'd9, 4'(PKT_SYNDROME), 1'b0, 16'(current), '0));
    u_harness.u_frontend.inject(build_packet_bits(4'd1, 4'd7, 1'b0, 16'(current), '0));
    strays_sent += 2;

    // Flip one payload bit after the CRC
    bits = build_packet_bits(4'd2, 4'(PKT_SYNDROME), 1'b0, 16'(current), '0);
    bits[100] = ~bits[100];
    u_harness.u_frontend.inject(bits);
    crcs_sent++;
  endtask

  // COUNTER_CLEAR around a counted event. The edge at which the count appears is bracketed by
  // reads at several phases; then the clear lands two edges and one edge before it, at it and
  // after it. The event itself may lie one edge before its count appears, which the ports
  // cannot tell from a count at the event's edge, so the clear one edge before may go either
  // way.
  task automatic clear_race(logic [23:0] current);
    logic [31:0] data;
    longint handshake;
    longint taken;
    longint written;
    longint low;
    longint high;
    longint event_edge;
    logic [CMD_W-1:0] word;
    logic [31:0] seen[4];
    bit clean;
    int read_tag;
    csr_done_t read_done;
    int tag;
    csr_done_t done;

    // A read whose handshake is at edge e sees an event of edge e - 1 or earlier
    low = 0;
    high = 1000;
    for (int phase = 0; phase < 6 && low != high; phase++) begin
      write_ok(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, handshake);
      word = alloc_word(next_id++, 7, current);
      send_command(word, PSC_ERR_PAST_ROUND, taken);
      repeat (phase) at_mid();
      data = 0;
      for (int n = 0; n < 100 && data == 0; n++) begin
        at_mid();
        tag = push_read(counter_addr(PSC_CNT_CMD_REJECT));
        wait_done(tag, done);
        data = done.rdata;
        if (data == 0 && done.hs_cycle - taken > low) begin
          low = done.hs_cycle - taken;
        end
        if (data != 0 && done.hs_cycle - taken - 1 < high) begin
          high = done.hs_cycle - taken - 1;
        end
      end
    end
    event_edge = high;
    $display("CMD_REJECT counts at %0d to %0d edges after the command handshake", low, high);
    report_c::check(low == high, $sformatf(
                    "edge of the CMD_REJECT event not found: between %0d and %0d", low, high));

    // A read at the edge of a clear returns the count from before the clear
    write_ok(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, handshake);
    word = alloc_word(next_id++, 7, current);
    send_command(word, PSC_ERR_PAST_ROUND, taken);
    repeat (20) @(posedge clk);
    at_mid();
    tag = push_write(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, 4'hF);
    read_tag = push_read(counter_addr(PSC_CNT_CMD_REJECT));
    wait_done(tag, done);
    wait_done(read_tag, read_done);
    report_c::check_equal("COUNTER_CLEAR and counter read at one edge: handshake edges",
                          read_done.hs_cycle, done.hs_cycle);
    report_c::check_equal("counter read at the edge of COUNTER_CLEAR", read_done.rdata, 1);
    check_register(counter_addr(PSC_CNT_CMD_REJECT), 32'h0, "CMD_REJECT after the clear");

    // Clear two edges and one edge before the count, at it and after it
    measure_write_lag(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1);
    clean = 1'b1;
    for (int offset = -2; offset <= 1; offset++) begin
      write_ok(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, handshake);
      word = alloc_word(next_id++, 7, current);
      expect_reply(word, PSC_ERR_PAST_ROUND);
      paired(word, CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, event_edge + offset, taken,
             written);
      repeat (20) @(posedge clk);
      read_ok(counter_addr(PSC_CNT_CMD_REJECT), data, handshake);
      seen[offset+2] = data;
      $display("COUNTER_CLEAR %0d edges after the command handshake: CMD_REJECT %0d",
               written - taken, data);
      clean &= written - taken == event_edge + offset;
    end
    report_c::check(clean, "COUNTER_CLEAR writes did not land at the planned edges");
    report_c::check_equal("CMD_REJECT cleared two edges before its count", seen[0], 1);
    $display("a clear one edge before the count appears %s the event",
             seen[1] == 0 ? "drops" : "keeps");
    report_c::check_equal("CMD_REJECT cleared at the edge of its count", seen[2], 0);
    report_c::check_equal("CMD_REJECT cleared one edge after its count", seen[3], 0);
  endtask

  task automatic run_timer_part();
    logic [31:0] data;
    logic [31:0] count[CounterCount];
    logic [23:0] current;
    longint handshake;
    longint taken;
    next_id = 1;
    expected_accept = 0;
    expected_reject = 0;
    strays_sent = 0;
    crcs_sent = 0;

    // START during the sweep: the timer waits for INIT_DONE
    write_ok(CSR_ADDR_W'(PSC_CSR_CTRL), PSC_CTRL_START_MASK | PSC_CTRL_SCRUB_EN_MASK, handshake);
    $display("START written at cycle %0d after reset", handshake - rise_cycle + 1);
    check_register(CSR_ADDR_W'(PSC_CSR_CTRL), PSC_CTRL_START_MASK | PSC_CTRL_SCRUB_EN_MASK,
                   "CTRL after START during the sweep");
    do begin
      read_ok(CSR_ADDR_W'(PSC_CSR_STATUS), data, handshake);
      if (!data[PSC_STATUS_INIT_DONE_SHIFT]) begin
        report_c::check(!data[PSC_STATUS_RUNNING_SHIFT], "RUNNING before INIT_DONE");
        read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), data, handshake);
        report_c::check_equal("CURRENT_ROUND during the sweep", data, 0);
        data = '0;
      end
      report_c::check(handshake - rise_cycle < InitPollLimit, "INIT_DONE never read as 1");
    end while (!data[PSC_STATUS_INIT_DONE_SHIFT]);
    report_c::check(data[PSC_STATUS_RUNNING_SHIFT], $sformatf(
                    "STATUS %0h after the sweep with START set: RUNNING is 0", data));
    u_harness.u_cpu.start(sc, sb, handshake);
    u_harness.u_frontend.start(sc, handshake, 0);
    started = 1'b1;

    // START is W1S: a write of 0 leaves it set
    write_ok(CSR_ADDR_W'(PSC_CSR_CTRL), 32'h0, handshake);
    check_register(CSR_ADDR_W'(PSC_CSR_CTRL), PSC_CTRL_START_MASK,
                   "CTRL after a write of 0 with START set");
    write_ok(CSR_ADDR_W'(PSC_CSR_CTRL), PSC_CTRL_SCRUB_EN_MASK, handshake);

    // Rate of the free-running timer, then new periods while it runs
    check_rate(PSC_CSR_ROUND_PERIOD_RESET, 3000, "reset period");
    change_period(100, PSC_CSR_ROUND_PERIOD_RESET, 3000);
    change_period(0, 100, 400);
    change_period(1, 0, 400);
    change_period(3, 1, 600);
    change_period(37, 3, 1500);
    check_register(CSR_ADDR_W'(PSC_CSR_STATUS), PSC_STATUS_INIT_DONE_MASK |
                   PSC_STATUS_RUNNING_MASK, "STATUS with the timer running");

    // Command lead with a frozen timer
    freeze_timer(current);
    lead_case(PSC_CSR_CMD_LEAD_RESET, 2, current, 0);
    lead_case(10, 2, current, 1);
    lead_case(0, 2, current, 2);
    lead_case(1, 6, current, 3);
    lead_case(255, 2, current, 4);
    write_ok(CSR_ADDR_W'(PSC_CSR_LINK_TIMING), PSC_CSR_LINK_TIMING_RESET, handshake);
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, handshake);

    // Horizon of 2^22 rounds, and rounds at and before the current one
    send_command(alloc_word(next_id++, 5, current + 24'h40_0000), PSC_ERR_PAST_ROUND, taken);
    send_command(alloc_word(next_id++, 5, current + 24'h3F_FFFF), 0, taken);
    send_command(alloc_word(next_id++, 6, current), PSC_ERR_PAST_ROUND, taken);
    send_command(alloc_word(next_id++, 6, current - 24'd1), PSC_ERR_PAST_ROUND, taken);

    // Register write and command at the same edge
    lead_race(4, 20, current, 6);
    lead_race(20, 4, current, 7);
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, handshake);

    // Packets of tiles that are not live
    send_idle_packets(current);
    wait_quiet();
    read_counters(count);
    $display("counters: accepted %0d rejected %0d stray %0d crc %0d good %0d", count[13],
             count[14], count[PSC_CNT_PKT_STRAY], count[PSC_CNT_PKT_CRC],
             count[PSC_CNT_PKT_GOOD]);
    report_c::check_equal("CMD_ACCEPT", count[PSC_CNT_CMD_ACCEPT], expected_accept);
    report_c::check_equal("CMD_REJECT", count[PSC_CNT_CMD_REJECT], expected_reject);
    report_c::check_equal("PKT_STRAY", count[PSC_CNT_PKT_STRAY], strays_sent);
    report_c::check_equal("PKT_CRC", count[PSC_CNT_PKT_CRC], crcs_sent);
    report_c::check_equal("packets sent", u_harness.u_frontend.packets_sent,
                          strays_sent + crcs_sent);
    for (int i = 0; i < CounterCount; i++) begin
      if (!(i inside {PSC_CNT_CMD_ACCEPT, PSC_CNT_CMD_REJECT, PSC_CNT_PKT_STRAY, PSC_CNT_PKT_CRC}))
      begin
        report_c::check_equal($sformatf("counter %0d of an idle block", i), count[i], 0);
      end
    end
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'h0, "FAULT_STATUS of an idle block");
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_DATA), 32'h0, "FAULT_DATA of an empty log");
    check_register(CSR_ADDR_W'(PSC_CSR_UNTRUSTED), 32'h0, "UNTRUSTED of an idle block");

    // COUNTER_CLEAR with its strobe clear changes nothing, with it set clears everything
    write_ok(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h0, handshake);
    reg_write(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'hFFFF_FFFF, 4'b1110, data[1:0], handshake);
    check_register(counter_addr(PSC_CNT_CMD_REJECT), count[PSC_CNT_CMD_REJECT],
                   "CMD_REJECT after COUNTER_CLEAR writes without bit 0");
    write_ok(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, handshake);
    read_counters(count);
    for (int i = 0; i < CounterCount; i++) begin
      report_c::check_equal($sformatf("counter %0d after COUNTER_CLEAR", i), count[i], 0);
    end
    clear_race(current);
    wait_quiet();
  endtask

  // Wait until every command has its reply and every packet has left
  task automatic wait_quiet();
    longint limit;
    limit = cycle + 20000;
    while (!(sb.expected_left == 0 && u_harness.u_frontend.done() && u_harness.u_cpu.done())) begin
      @(posedge clk);
      if (cycle > limit) begin
        sb.report_missing();
        $fatal(1, "FAIL: commands or packets still outstanding");
      end
    end
    repeat (SettleCycles) @(posedge clk);
  endtask

  // Scenario runs: traffic and faults

  function automatic longint round_at(longint at);
    return at < start_cycle ? 0 : (at - start_cycle) / RoundCycles;
  endfunction

  task automatic wait_round(longint round);
    while (round_at(cycle) < round) begin
      @(posedge clk);
    end
  endtask

  // STATUS against the hold output around the read's edge
  task automatic check_status();
    logic [31:0] data;
    longint handshake;
    read_ok(CSR_ADDR_W'(PSC_CSR_STATUS), data, handshake);
    report_c::check(data[PSC_STATUS_INIT_DONE_SHIFT] && data[PSC_STATUS_RUNNING_SHIFT],
                    $sformatf("STATUS %0h: INIT_DONE or RUNNING is 0", data));
    report_c::check(u_harness.hold_matches(data[PSC_STATUS_HOLD_SHIFT], handshake),
                    $sformatf("STATUS.HOLD %0d disagrees with hold_logical_clock_o",
                              data[PSC_STATUS_HOLD_SHIFT]));
  endtask

  // Start the timer and the models
  task automatic start_scenario();
    longint handshake;
    wait_init();
    check_reset_values("before START");
    write_ok(CSR_ADDR_W'(PSC_CSR_CTRL), PSC_CTRL_START_MASK | PSC_CTRL_SCRUB_EN_MASK, handshake);
    start_cycle = handshake;
    started = 1'b1;
    hold_rises = 0;
    hold_last = 1'b0;
    u_harness.u_frontend.start(sc, start_cycle, 0);
    u_harness.u_cpu.start(sc, sb, start_cycle);
    $display("START at cycle %0d", start_cycle);
  endtask

  // Run until the scenario is complete, checking STATUS every few rounds
  task automatic finish_scenario();
    longint round;
    longint last_round;
    last_round = -1;
    forever begin
      @(posedge clk);
      round = round_at(cycle);
      if (round != last_round) begin
        last_round = round;
        if (round % StatusRounds == 0) begin
          check_status();
        end
        if (round % 20 == 0) begin
          $display("round %0d: packets sent %0d, commands sent %0d, results seen %0d, commits %0d",
                   round, u_harness.u_frontend.packets_sent, u_harness.u_cpu.commands_sent,
                   sb.results_seen, sb.commits_total());
        end
      end
      if (round >= sc.rounds && sb.complete() && u_harness.u_frontend.done() &&
          u_harness.u_cpu.done()) begin
        break;
      end
      if (round >= sc.rounds + DrainRounds) begin
        report_c::fail($sformatf("drain limit of %0d rounds passed", DrainRounds));
        sb.report_missing();
        break;
      end
    end
    repeat (SettleCycles) @(posedge clk);
    check_status();
    report_c::check_equal("scenario register writes made", u_harness.u_cpu.csr_writes,
                          sc.csrs.size());
    $display("scenario complete at round %0d: %0d results, %0d commits, %0d seam commits",
             round_at(cycle), sb.results_seen, sb.commits_total(), sb.seams_total());
  endtask

  // Copy of a scenario packet with the replay flag and a new CRC
  function automatic packet_bits_t replay_copy(int unsigned tile, round_t round);
    packet_bits_t bits;
    bits = '0;
    foreach (sc.pkts[i]) begin
      if (sc.pkts[i].tile == tile && sc.pkts[i].round == round) begin
        bits = sc.pkts[i].bits;
      end
    end
    report_c::check(bits != '0, $sformatf("no packet of tile %0d round %0d in the scenario", tile,
                                          round));
    bits[8] = 1'b1;
    bits[PKT_CRC_LSB+:PKT_CRC_W] = crc32_packet(bits);
    return bits;
  endfunction

  // Expected replay requests of a missing round, and the round at which it is erased
  function automatic int unsigned requests_of(logic [31:0] timing);
    int unsigned miss;
    int unsigned retry;
    int unsigned deadline;
    int unsigned count;
    miss = (timing & PSC_LINK_TIMING_MISS_ROUNDS_MASK) >> PSC_LINK_TIMING_MISS_ROUNDS_SHIFT;
    retry = (timing & PSC_LINK_TIMING_RETRY_ROUNDS_MASK) >> PSC_LINK_TIMING_RETRY_ROUNDS_SHIFT;
    deadline = (timing & PSC_LINK_TIMING_REPLAY_DEADLINE_MASK) >>
        PSC_LINK_TIMING_REPLAY_DEADLINE_SHIFT;
    miss = miss == 0 ? 1 : miss;
    retry = retry == 0 ? 1 : retry;
    deadline = deadline == 0 ? 1 : deadline;
    count = 0;
    for (int unsigned age = miss; age < deadline; age += retry) begin
      count++;
    end
    return count;
  endfunction

  // Traffic extras; the scenario drops tile 0 round 30, tile 1 rounds 31 and 32, tile 3 round 45
  localparam logic [31:0] TrafficTiming = 32'h0002_0712;
  localparam int unsigned TrafficDeadline = 7;
  int unsigned dups_sent;
  int unsigned lates_sent;
  int unsigned traffic_strays;
  int unsigned traffic_crcs;
  longint late_before;
  longint late_after;
  longint pulse_rises;
  bit extras_done;

  task automatic traffic_extras();
    logic [31:0] data;
    longint handshake;
    packet_bits_t bits;
    longint rises_before;
    logic [CMD_W-1:0] word;
    longint taken;
    dups_sent = 0;
    lates_sent = 0;
    traffic_strays = 0;
    traffic_crcs = 0;
    extras_done = 1'b0;

    // Replay timing changed while traffic runs, before the first dropped round
    wait_round(18);
    write_ok(CSR_ADDR_W'(PSC_CSR_LINK_TIMING), TrafficTiming, handshake);
    check_register(CSR_ADDR_W'(PSC_CSR_LINK_TIMING), TrafficTiming, "LINK_TIMING while running");

    // Stray packets of free tiles 6 and 7
    wait_round(22);
    u_harness.u_frontend.inject(build_packet_bits(4'd6, 4'(PKT_SYNDROME), 1'b0, 16'd22, '0));
    u_harness.u_frontend.inject(build_packet_bits(4'd7, 4'(PKT_SYNDROME), 1'b0, 16'd22, '0));
    traffic_strays += 2;

    // CMD_LEAD raised while traffic runs: an ALLOC of free tile 6 twelve rounds ahead is
    // rejected for its lead, also when the round ticks between the read and the command
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), 32'd12, handshake);
    read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), data, handshake);
    word = alloc_word(200, 6, data[23:0] + 24'd12);
    sb.add_expected(error_word(word, PSC_ERR_PAST_ROUND));
    u_harness.u_cpu.inject(word);
    wait_taken(word, taken);
    write_ok(CSR_ADDR_W'(PSC_CSR_CMD_LEAD), PSC_CSR_CMD_LEAD_RESET, handshake);

    // Erasure of the dropped rounds at the new deadline, polled around their rounds
    fork
      poll_erasures(29, 48);
      begin
        // Bad CRC, and duplicates of tile 2 rounds 40 and 55 right after their delivery
        wait_round(35);
        bits = build_packet_bits(4'd2, 4'(PKT_SYNDROME), 1'b0, 16'd35, '0);
        bits[300] = ~bits[300];
        u_harness.u_frontend.inject(bits);
        traffic_crcs++;
        duplicate_after_delivery(2, 40);

        // Rounds far outside the receive window: the dropped and erased round 30 of tile 0,
        // which the scenario does not hold, and a copy of a received one
        wait_round(44);
        u_harness.u_frontend.inject(build_packet_bits(4'd0, 4'(PKT_SYNDROME), 1'b1, 16'd30, '0));
        u_harness.u_frontend.inject(replay_copy(2, 20));
        lates_sent += 2;
      end
    join
    duplicate_after_delivery(2, 55);

    // SOFT_DEADLINE of one round from round 56 to 62
    wait_round(56);
    read_ok(counter_addr(PSC_CNT_WINDOW_LATE), data, handshake);
    late_before = data;
    rises_before = hold_rises;
    write_ok(CSR_ADDR_W'(PSC_CSR_DEADLINES), 32'h0000_0001, handshake);
    for (int n = 0; n < 12; n++) begin
      repeat (RoundCycles / 2) @(posedge clk);
      check_status();
    end
    write_ok(CSR_ADDR_W'(PSC_CSR_DEADLINES), 32'h0, handshake);
    read_ok(counter_addr(PSC_CNT_WINDOW_LATE), data, handshake);
    late_after = data;
    pulse_rises = hold_rises - rises_before;
    extras_done = 1'b1;
  endtask

  task automatic duplicate_after_delivery(int unsigned tile, round_t round);
    while (u_harness.u_frontend.delivered(tile, round) < 0) begin
      @(posedge clk);
    end
    u_harness.u_frontend.inject(replay_copy(tile, round));
    dups_sent++;
  endtask

  // CURRENT_ROUND before and after each ROUND_ERASED read bounds the count
  task automatic poll_erasures(longint from_round, longint to_round);
    logic [31:0] round_before;
    logic [31:0] after;
    logic [31:0] erased;
    longint handshake;
    int unsigned low;
    int unsigned high;
    int unsigned polls;
    round_t drops[4];
    drops = '{30, 31, 32, 45};
    polls = 0;
    wait_round(from_round);
    while (round_at(cycle) < to_round) begin
      read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), round_before, handshake);
      read_ok(counter_addr(PSC_CNT_ROUND_ERASED), erased, handshake);
      read_ok(CSR_ADDR_W'(PSC_CSR_CURRENT_ROUND), after, handshake);
      low = 0;
      high = 0;
      foreach (drops[i]) begin
        low += longint'(drops[i]) + TrafficDeadline + 1 <= longint'(round_before);
        high += longint'(drops[i]) + TrafficDeadline <= longint'(after);
      end
      report_c::check(erased >= low && erased <= high, $sformatf(
                      "ROUND_ERASED %0d between CURRENT_ROUND %0d and %0d, expected %0d to %0d with REPLAY_DEADLINE %0d",
                      erased, round_before, after, low, high, TrafficDeadline));
      polls++;
      repeat (60) @(posedge clk);
    end
    $display("erasures polled %0d times from round %0d to %0d", polls, from_round, to_round);
  endtask

  // Windows of the plan whose last layer lies in the range
  function automatic int unsigned windows_ending(round_t first, round_t last);
    int unsigned count;
    round_t layer;
    count = 0;
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int j = 0; j < sc.window_plan[t].size(); j++) begin
        layer = sc.window_plan[t][j].first_round + round_t'(sc.window_plan[t][j].layers) - 1;
        count += layer >= first && layer <= last;
      end
    end
    return count;
  endfunction

  // Counters after the traffic against what the bench sent and the scenario expects
  task automatic check_traffic_counters();
    logic [31:0] count[CounterCount];
    logic [31:0] data;
    longint handshake;
    longint packets;
    int unsigned windows;
    read_counters(count);
    $display("counters: good %0d crc %0d stray %0d duplicate %0d late %0d requests %0d drops %0d erased %0d",
             count[0], count[1], count[2], count[3], count[4], count[5], count[6], count[7]);
    $display("counters: windows done %0d late %0d abort %0d restart %0d, commands %0d accepted %0d rejected",
             count[10], count[11], count[12], count[15], count[13], count[14]);
    $display("bench: packets sent %0d, delivered tile-rounds %0d, replays sent %0d, requests for dropped rounds %0d, corrupted %0d",
             u_harness.u_frontend.packets_sent, u_harness.u_frontend.delivered_cycle.num(),
             u_harness.u_frontend.replays_sent, u_harness.u_frontend.drop_requests,
             u_harness.u_frontend.corrupted);
    packets = longint'(count[0]) + count[1] + count[2] + count[3] + count[4];
    report_c::check_equal("packet counters against packets sent", packets,
                          u_harness.u_frontend.packets_sent);
    report_c::check_equal("PKT_GOOD against tile-rounds delivered whole", count[PSC_CNT_PKT_GOOD],
                          u_harness.u_frontend.delivered_cycle.num());
    report_c::check_equal("PKT_CRC against packets corrupted", count[PSC_CNT_PKT_CRC],
                          u_harness.u_frontend.corrupted + traffic_crcs);
    report_c::check_equal("PKT_STRAY against stray packets sent", count[PSC_CNT_PKT_STRAY],
                          traffic_strays);
    report_c::check_equal("PKT_DUPLICATE against copies of received rounds",
                          count[PSC_CNT_PKT_DUPLICATE],
                          dups_sent + u_harness.u_frontend.replays_sent);
    report_c::check_equal("PKT_LATE against copies of rounds outside the window",
                          count[PSC_CNT_PKT_LATE], lates_sent);
    report_c::check_equal("requests for dropped rounds with the new LINK_TIMING",
                          u_harness.u_frontend.drop_requests,
                          sc.drop_keys.num() * requests_of(TrafficTiming));
    report_c::check_equal("REPLAY_REQUEST against requests seen", count[PSC_CNT_REPLAY_REQUEST],
                          u_harness.u_frontend.requests_seen);
    report_c::check_equal("REPLAY_DROP", count[PSC_CNT_REPLAY_DROP], 0);
    report_c::check_equal("ROUND_ERASED against dropped rounds", count[PSC_CNT_ROUND_ERASED],
                          sc.drop_keys.num() + sc.erase_keys.num());
    report_c::check_equal("ECC_CORRECTED without upsets", count[PSC_CNT_ECC_CORRECTED], 0);
    report_c::check_equal("ECC_UNCORRECTABLE without upsets", count[PSC_CNT_ECC_UNCORRECTABLE],
                          0);
    report_c::check_equal("WINDOW_DONE against commit records", count[PSC_CNT_WINDOW_DONE],
                          sb.commits_total() + sb.seams_total());
    report_c::check_equal("WINDOW_DONE against the scenario's commits",
                          count[PSC_CNT_WINDOW_DONE], sc.commit_count() +
                          (SURGERY_EN ? sc.seam_count() : 0));
    report_c::check_equal("WINDOW_ABORT", count[PSC_CNT_WINDOW_ABORT], 0);
    report_c::check_equal("WINDOW_RESTART", count[PSC_CNT_WINDOW_RESTART], 0);
    report_c::check_equal("CMD_ACCEPT + CMD_REJECT against commands sent",
                          longint'(count[PSC_CNT_CMD_ACCEPT]) + count[PSC_CNT_CMD_REJECT],
                          u_harness.u_cpu.commands_sent);
    report_c::check_equal("CMD_REJECT against expected ERROR words", count[PSC_CNT_CMD_REJECT],
                          sb.error_words);

    // SOFT_DEADLINE pulse: every window whose last layer lies well inside it turns late
    windows = windows_ending(57, 60);
    $display("SOFT_DEADLINE pulse: WINDOW_LATE %0d -> %0d, %0d windows end inside, hold rose %0d times",
             late_before, late_after, windows, pulse_rises);
    report_c::check(late_after - late_before >= windows && windows > 0, $sformatf(
                    "WINDOW_LATE rose by %0d during the SOFT_DEADLINE pulse, expected at least %0d",
                    late_after - late_before, windows));
    report_c::check(pulse_rises > 0, "hold_logical_clock_o did not rise during the pulse");
    report_c::check(hold === 1'b0, "hold_logical_clock_o is high at the end");
    read_ok(CSR_ADDR_W'(PSC_CSR_ENGINE_CYCLES_MAX), data, handshake);
    report_c::check(data != 0 && data <= 32'hFFFF, $sformatf(
                    "ENGINE_CYCLES_MAX %0d after decoding", data));
    check_register(CSR_ADDR_W'(PSC_CSR_UNTRUSTED), 32'h0, "UNTRUSTED without aborts");
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'h0, "FAULT_STATUS without faults");

    // COUNTER_CLEAR clears the counters and ENGINE_CYCLES_MAX
    write_ok(CSR_ADDR_W'(PSC_CSR_COUNTER_CLEAR), 32'h1, handshake);
    read_counters(count);
    for (int i = 0; i < CounterCount; i++) begin
      report_c::check_equal($sformatf("counter %0d after COUNTER_CLEAR", i), count[i], 0);
    end
    check_register(CSR_ADDR_W'(PSC_CSR_ENGINE_CYCLES_MAX), 32'h0,
                   "ENGINE_CYCLES_MAX after COUNTER_CLEAR");
  endtask

  task automatic run_traffic_part();
    start_scenario();
    fork
      traffic_extras();
      finish_scenario();
    join
    report_c::check(extras_done, "traffic extras did not finish");
    check_traffic_counters();
  endtask

  // Fault records popped while the log is full and faults still arrive
  fault_record_t popped[$];
  bit fault_run_done;

  task automatic pop_when_full(int unsigned limit);
    logic [31:0] data;
    longint handshake;
    while (!fault_run_done && popped.size() < limit) begin
      read_ok(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), data, handshake);
      if (data[4:0] == PSC_FAULT_LOG_DEPTH) begin
        repeat ($urandom_range(RoundCycles)) @(posedge clk);
        read_ok(CSR_ADDR_W'(PSC_CSR_FAULT_DATA), data, handshake);
        popped.push_back(fault_record_t'(data));
        $display("fault record popped from a full log at round %0d: %08h", round_at(handshake),
                 data);
      end
      repeat (100) @(posedge clk);
    end
  endtask

  // Check that a record names a window of its tile, in round order per tile
  function automatic void check_record(fault_record_t record, ref int unsigned next[NUM_TILES],
                                       input string what);
    int unsigned t;
    bit found;
    t = record.tile;
    report_c::check_equal($sformatf("%s: kind", what), record.kind, PSC_FAULT_WINDOW_ABORT);
    if (t >= NUM_TILES) begin
      report_c::fail($sformatf("%s names tile %0d", what, t));
      return;
    end
    found = 1'b0;
    while (!found && next[t] < sc.window_plan[t].size()) begin
      found = sc.window_plan[t][next[t]].first_round == record.round;
      next[t]++;
    end
    report_c::check(found, $sformatf(
                    "%s (tile %0d round %0d) names no later window of its tile", what, t,
                    record.round));
  endfunction

  task automatic run_faults_part();
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] count[CounterCount];
    logic [1:0] resp;
    longint handshake;
    fault_record_t record;
    int unsigned next[NUM_TILES];
    int unsigned level;
    int unsigned total;
    logic [31:0] untrusted_mask;
    int unsigned aborts;
    int records;
    bit matched[$];
    bit found;

    popped.delete();
    fault_run_done = 1'b0;
    start_scenario();
    fork
      begin
        finish_scenario();
        fault_run_done = 1'b1;
      end
      pop_when_full(3);
    join

    // Every window of the plan is aborted, or the scenario lists its fault records
    aborts = sc.expect_aborts;
    records = sc.expect_aborts;
    if (sc.expect_aborts < 0) begin
      aborts = 0;
      foreach (sc.faults[i]) begin
        aborts += sc.faults[i].kind == PSC_FAULT_WINDOW_ABORT;
      end
      records = sc.faults.size();
    end
    read_counters(count);
    report_c::check_equal("WINDOW_ABORT", count[PSC_CNT_WINDOW_ABORT], aborts);
    foreach (sc.counters[i]) begin
      report_c::check_equal($sformatf("counter %0d named by the scenario", i), count[i],
                            sc.counters[i]);
    end

    // Untrusted flags of the tiles that lost a window
    untrusted_mask = '0;
    if (sc.expect_aborts >= 0) begin
      for (int t = 0; t < NUM_TILES; t++) begin
        untrusted_mask[t] = sc.window_plan[t].size() != 0;
      end
    end else begin
      // An erased readout round leaves the frame trusted; seam faults mark both tiles
      foreach (sc.faults[i]) begin
        if (sc.faults[i].kind inside {PSC_FAULT_WINDOW_ABORT, PSC_FAULT_SEAM_ABORT,
                                      PSC_FAULT_SPLIT_ERASED}) begin
          untrusted_mask[sc.faults[i].tile] = 1'b1;
        end
        if (sc.faults[i].kind inside {PSC_FAULT_SEAM_ABORT, PSC_FAULT_SPLIT_ERASED}) begin
          foreach (sc.merges[m]) begin
            if (sc.merges[m].owner == sc.faults[i].tile) begin
              untrusted_mask[sc.merges[m].partner] = 1'b1;
            end
          end
        end
      end
    end
    check_register(CSR_ADDR_W'(PSC_CSR_UNTRUSTED), untrusted_mask, "UNTRUSTED after the faults");

    // Level and overflow: every abort is popped, kept or lost, and lost ones set OVERFLOW
    read_ok(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), status, handshake);
    level = status[4:0];
    total = popped.size() + level;
    $display("fault log: %0d popped while full, %0d kept, overflow %0d, %0d faults expected",
             popped.size(), level, status[8], records);
    report_c::check(level <= PSC_FAULT_LOG_DEPTH, $sformatf("fault log level %0d", level));
    report_c::check(total <= records, $sformatf("%0d fault records for %0d faults", total,
                                                records));
    report_c::check_equal("FAULT_STATUS.OVERFLOW against lost records", status[8],
                          total < records);
    if (records <= PSC_FAULT_LOG_DEPTH) begin
      report_c::check_equal("fault records kept without overflow", total, records);
    end

    // OVERFLOW is W1C: a write with its strobe clear or with bit 8 zero keeps it
    reg_write(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'hFFFF_FFFF, 4'b1101, resp, handshake);
    report_c::check_equal("FAULT_STATUS write without byte 1: response", resp, RespOkay);
    write_ok(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'h0000_00FF, handshake);
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), status,
                   "FAULT_STATUS after writes that do not clear OVERFLOW");
    reg_write(CSR_ADDR_W'(PSC_CSR_FAULT_DATA), 32'h0, 4'hF, resp, handshake);
    report_c::check_equal("write to FAULT_DATA: response", resp, RespSlverr);
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), status,
                   "FAULT_STATUS after a write to FAULT_DATA");

    // Pop the rest; records of one tile come in round order
    foreach (next[t]) begin
      next[t] = 0;
    end
    foreach (popped[i]) begin
      check_record(popped[i], next, $sformatf("record %0d popped while full", i));
    end
    foreach (sc.faults[i]) begin
      matched.push_back(1'b0);
    end
    for (int i = 0; i < level; i++) begin
      read_ok(CSR_ADDR_W'(PSC_CSR_FAULT_DATA), data, handshake);
      record = fault_record_t'(data);
      $display("fault record %0d: kind %0d tile %0d round %0d", i, record.kind, record.tile,
               record.round);
      if (sc.expect_aborts < 0) begin
        // Order between tiles and kinds is free
        found = 1'b0;
        foreach (sc.faults[j]) begin
          if (!found && !matched[j] && record.kind == sc.faults[j].kind &&
              record.tile == sc.faults[j].tile &&
              (sc.faults[j].round_any || record.round == sc.faults[j].round)) begin
            matched[j] = 1'b1;
            found = 1'b1;
          end
        end
        report_c::check(found, $sformatf("fault record %0d: %08h is not expected", i, data));
      end else begin
        check_record(record, next, $sformatf("record %0d", i));
      end
      read_ok(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), data, handshake);
      report_c::check_equal("FAULT_STATUS.LEVEL after a pop", data[4:0], level - i - 1);
    end
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_DATA), 32'h0, "FAULT_DATA of the emptied log");

    // A write of 1 to OVERFLOW clears it
    write_ok(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'h0000_0100, handshake);
    check_register(CSR_ADDR_W'(PSC_CSR_FAULT_STATUS), 32'h0, "FAULT_STATUS after OVERFLOW cleared");
    report_c::check(hold === 1'b0, "hold_logical_clock_o is high at the end");
  endtask

  // Main

  initial begin
    string path;
    int unsigned seed;

    started = 1'b0;
    own_sel = 1'b1;
    edges_after_reset = 0;
    protocol_errors = 0;
    hold_rises = 0;
    hold_last = 1'b0;
    sb = null;
    master = new();

    // Assert the reset before the first edge
    rst_n = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;

    seed = plusarg_number("seed", 1);
    part = plusarg_text("part", "port|timer|traffic|faults");
    path = plusarg_text("scenario", "FILE");
    $display("tb_top_regs: part %s, seed %0d, SURGERY_EN %0d, scenario %s", part, seed,
             SURGERY_EN, path);
    sc = new(path);
    void'(sc.load());
    $display("%s", sc.summary());
    report_c::check(sc.surgery_en == SURGERY_EN, $sformatf("%s is for the other variant", path));
    if (report_c::failures != 0) begin
      $fatal(1, "FAIL: %0d scenario errors", report_c::failures);
    end
    sb = new(sc);
    u_harness.sb = sb;
    u_harness.u_cpu.sb = sb;
    u_harness.u_cpu.res_ready_permille = 700;
    u_harness.watchdog_cycle = InitPollLimit +
        (longint'(sc.rounds) + DrainRounds + 10) * RoundCycles + 400000;

    // The bench's manager owns the port in the idle parts, the control-processor model in the
    // scenario runs, where the scenario's own writes go through it too
    own_sel = part inside {"port", "timer"};
    reset_block();
    case (part)
      "port": run_port_part();
      "timer": run_timer_part();
      "traffic": run_traffic_part();
      "faults": run_faults_part();
      default: $fatal(1, "FAIL: unknown part %s", part);
    endcase
    report_c::check_equal("register port protocol errors", protocol_errors, 0);

    report_c::finish();
  end

endmodule
