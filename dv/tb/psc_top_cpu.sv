// Control-processor model of the top-level bench

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module psc_top_cpu
  import psc_pkg::*;
  import psc_tb_top_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    // Command stream
    output logic             cmd_tvalid_o,
    input  logic             cmd_tready_i,
    output logic [CMD_W-1:0] cmd_tdata_o,

    // Result stream
    input  logic                res_tvalid_i,
    output logic                res_tready_o,
    input  logic [RESULT_W-1:0] res_tdata_i,

    // Register port
    output logic                  csr_awvalid_o,
    input  logic                  csr_awready_i,
    output logic [CSR_ADDR_W-1:0] csr_awaddr_o,
    output logic                  csr_wvalid_o,
    input  logic                  csr_wready_i,
    output logic [CSR_DATA_W-1:0] csr_wdata_o,
    output logic [           3:0] csr_wstrb_o,
    input  logic                  csr_bvalid_i,
    output logic                  csr_bready_o,
    input  logic [           1:0] csr_bresp_i,
    output logic                  csr_arvalid_o,
    input  logic                  csr_arready_i,
    output logic [CSR_ADDR_W-1:0] csr_araddr_o,
    input  logic                  csr_rvalid_i,
    output logic                  csr_rready_o,
    input  logic [CSR_DATA_W-1:0] csr_rdata_i,
    input  logic [           1:0] csr_rresp_i
);

  localparam int unsigned ResponseDelayMax = 2;

  // Scenario and timing
  scenario_c sc;
  scoreboard_c sb;
  bit running;
  longint start_cycle;
  int unsigned next_cmd;
  int unsigned next_csr;
  int unsigned res_ready_permille;
  bit res_ready_force;
  int unsigned res_block_until_round;
  logic [CMD_W-1:0] injected[$];

  // Command in flight
  bit active;
  logic [CMD_W-1:0] current;

  // Statistics; slot_commands counts the commands taken that keep a result slot
  int unsigned commands_sent;
  int unsigned results_taken;
  int unsigned slot_commands;
  int unsigned csr_writes;

  // Register channels, one transaction each
  bit write_busy;
  bit read_busy;

  function automatic void flush();
    running = 1'b0;
    next_cmd = 0;
    next_csr = 0;
    csr_writes = 0;
    injected.delete();
    commands_sent = 0;
    results_taken = 0;
    slot_commands = 0;
  endfunction

  function automatic void start(scenario_c scenario, scoreboard_c scoreboard, longint start_at);
    sc = scenario;
    sb = scoreboard;
    start_cycle = start_at;
    next_cmd = 0;
    next_csr = 0;
    running = 1'b1;
  endfunction

  // Queue one command to go out at once, before the scenario starts
  function automatic void inject(logic [CMD_W-1:0] word);
    injected.push_back(word);
  endfunction

  function automatic longint round_now(longint now);
    return now < start_cycle ? 0 : (now - start_cycle) / RoundCycles;
  endfunction

  function automatic bit done();
    return !running || (next_cmd == sc.cmds.size() && next_csr == sc.csrs.size() &&
                        injected.size() == 0 && !active);
  endfunction

  // Test whether the next register write of the scenario is due
  function automatic bit csr_due(longint now);
    return running && next_csr < sc.csrs.size() &&
        round_now(now) >= longint'(sc.csrs[next_csr].send_round);
  endfunction

  // Test whether the next scenario command may go: its round has come and its token is in
  function automatic bit next_due(longint now);
    if (!running || next_cmd >= sc.cmds.size() ||
        round_now(now) < longint'(sc.cmds[next_cmd].send_round)) begin
      return 1'b0;
    end

    // Hold the commands of a round until its register writes are done
    if (next_csr < sc.csrs.size() && sc.csrs[next_csr].send_round <= sc.cmds[next_cmd].send_round)
    begin
      return 1'b0;
    end
    return sc.cmds[next_cmd].after_id < 0 || sb.token_seen(sc.cmds[next_cmd].after_id);
  endfunction

  // The bench holds the result port closed until the round counter reaches the knob
  function automatic bit res_blocked(longint now);
    return res_block_until_round != 0 &&
        (!running || round_now(now) < longint'(res_block_until_round));
  endfunction

  initial begin
    res_ready_permille = 700;
    res_ready_force = 1'b0;
    res_block_until_round = 0;
    active = 1'b0;
    write_busy = 1'b0;
    read_busy = 1'b0;
    sb = null;
    flush();
    csr_awvalid_o = 1'b0;
    csr_wvalid_o = 1'b0;
    csr_arvalid_o = 1'b0;
    csr_bready_o = 1'b0;
    csr_rready_o = 1'b0;
    csr_awaddr_o = '0;
    csr_wdata_o = '0;
    csr_wstrb_o = '0;
    csr_araddr_o = '0;
  end

  // Command stream
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_tvalid_o <= 1'b0;
      active = 1'b0;
    end else begin
      if (active && cmd_tvalid_o && cmd_tready_i) begin
        active = 1'b0;
        commands_sent++;
        if (sb != null) begin
          sb.command_sent(current, cycle_i);
          if (sb.cmds[sb.cmds.size()-1].reply_kind != 0) begin
            slot_commands++;
          end
        end
      end

      // Send injected words first, then the scenario in file order
      if (!active && injected.size() != 0) begin
        current = injected.pop_front();
        active  = 1'b1;
      end else if (!active && next_due(cycle_i)) begin
        current = sc.cmds[next_cmd].word;
        next_cmd++;
        active = 1'b1;
      end
      cmd_tvalid_o <= active;
      if (active) begin
        cmd_tdata_o <= current;
      end
    end
  end

  // Scenario register writes, all strobes, in file order
  initial begin
    logic [1:0] resp;
    longint handshake;
    forever begin
      @(posedge clk_i);
      if (rst_ni && csr_due(cycle_i)) begin
        csr_write(sc.csrs[next_csr].addr, sc.csrs[next_csr].data, 4'hF, resp, handshake);
        report_c::check(resp == 2'b00, $sformatf("scenario write of %03h: response %0d",
                                                 sc.csrs[next_csr].addr, resp));
        $display("register %03h written with %08h at round %0d", sc.csrs[next_csr].addr,
                 sc.csrs[next_csr].data, round_now(handshake));
        next_csr++;
        csr_writes++;
      end
    end
  end

  // Result stream
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_tready_o <= 1'b0;
    end else begin
      if (res_tvalid_i && res_tready_o) begin
        results_taken++;
        if (sb == null) begin
          report_c::fail($sformatf("result %016h before any scenario", res_tdata_i));
        end else begin
          sb.result(res_tdata_i, cycle_i);
        end
      end
      res_tready_o <= !res_blocked(cycle_i) &&
          (res_ready_force || $urandom_range(999) < res_ready_permille);
    end
  end

  // Write one register; handshake is the cycle of the address and data transfer
  task automatic csr_write(input logic [CSR_ADDR_W-1:0] addr, input logic [CSR_DATA_W-1:0] data,
                           input logic [3:0] strb, output logic [1:0] resp,
                           output longint handshake);
    bit address_done;
    bit data_done;
    int unsigned delay;
    while (write_busy) begin
      @(posedge clk_i);
    end
    write_busy = 1'b1;
    csr_awvalid_o <= 1'b1;
    csr_awaddr_o <= addr;
    csr_wvalid_o <= 1'b1;
    csr_wdata_o <= data;
    csr_wstrb_o <= strb;
    address_done = 1'b0;
    data_done = 1'b0;
    handshake = -1;
    while (!(address_done && data_done)) begin
      @(posedge clk_i);
      if (csr_awvalid_o && csr_awready_i) begin
        address_done = 1'b1;
        csr_awvalid_o <= 1'b0;
      end
      if (csr_wvalid_o && csr_wready_i) begin
        data_done = 1'b1;
        csr_wvalid_o <= 1'b0;
      end
      if (address_done || data_done) begin
        report_c::check(address_done && data_done, $sformatf(
                        "write %03h: address and data ready not raised together", addr));
        address_done = 1'b1;
        data_done = 1'b1;
      end
    end
    handshake = cycle_i;

    // Check that the response comes in the next cycle, then take it after a random wait
    delay = $urandom_range(ResponseDelayMax);
    @(posedge clk_i);
    report_c::check(csr_bvalid_i === 1'b1, $sformatf(
                    "write %03h: no response in the cycle after the handshake", addr));
    repeat (delay) begin
      @(posedge clk_i);
    end
    csr_bready_o <= 1'b1;
    do begin
      @(posedge clk_i);
    end while (!(csr_bvalid_i && csr_bready_o));
    resp = csr_bresp_i;
    csr_bready_o <= 1'b0;
    write_busy = 1'b0;
  endtask

  // Read one register; handshake is the cycle of the address transfer
  task automatic csr_read(input logic [CSR_ADDR_W-1:0] addr, output logic [CSR_DATA_W-1:0] data,
                          output logic [1:0] resp, output longint handshake);
    int unsigned delay;
    while (read_busy) begin
      @(posedge clk_i);
    end
    read_busy = 1'b1;
    csr_arvalid_o <= 1'b1;
    csr_araddr_o  <= addr;
    do begin
      @(posedge clk_i);
    end while (!(csr_arvalid_o && csr_arready_i));
    csr_arvalid_o <= 1'b0;
    handshake = cycle_i;

    delay = $urandom_range(ResponseDelayMax);
    @(posedge clk_i);
    report_c::check(csr_rvalid_i === 1'b1, $sformatf(
                    "read %03h: no data in the cycle after the handshake", addr));
    repeat (delay) begin
      @(posedge clk_i);
    end
    csr_rready_o <= 1'b1;
    do begin
      @(posedge clk_i);
    end while (!(csr_rvalid_i && csr_rready_o));
    data = csr_rdata_i;
    resp = csr_rresp_i;
    csr_rready_o <= 1'b0;
    read_busy = 1'b0;
  endtask

endmodule
