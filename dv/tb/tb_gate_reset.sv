// Reset from unknown values

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// A netlist takes no parameters: its variant was fixed when it was synthesized
`ifdef PSC_TB_NETLIST
`define PSC_TB_TOP_PARAMS
`else
`define PSC_TB_TOP_PARAMS .SURGERY_EN(SURGERY_EN)
`endif

module tb_gate_reset;
  import psc_pkg::*;

  parameter bit SURGERY_EN = 1'b1;

  localparam realtime ClockPeriod = 2ns;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned NumControls = 12;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  longint rise_cycle = -1;

  int unsigned reset_cycles;
  int unsigned run_cycles;
  longint force_x_cycle;

  // Checks and failures
  longint checks = 0;
  longint unknown_samples = 0;
  string first_unknown_text = "";
  bit reset_seen = 1'b0;

  // Cycles after reset in which a data output held an unknown bit
  longint replay_data_unknown = 0;
  longint result_data_unknown = 0;
  longint read_data_unknown = 0;

  // Inputs
  logic syn_tvalid;
  logic [SYN_DATA_W-1:0] syn_tdata;
  logic syn_tlast;
  logic replay_tready;
  logic cmd_tvalid;
  logic [CMD_W-1:0] cmd_tdata;
  logic res_tready;
  logic csr_awvalid;
  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_wvalid;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [3:0] csr_wstrb;
  logic csr_bready;
  logic csr_arvalid;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_rready;

  // Outputs
  logic syn_tready;
  logic replay_tvalid;
  logic [REPLAY_W-1:0] replay_tdata;
  logic cmd_tready;
  logic res_tvalid;
  logic [RESULT_W-1:0] res_tdata;
  logic csr_awready;
  logic csr_wready;
  logic csr_bvalid;
  logic [1:0] csr_bresp;
  logic csr_arready;
  logic csr_rvalid;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [1:0] csr_rresp;
  logic hold;

  // Clock and cycle count
  always #(ClockPeriod / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Idle inputs throughout
  assign syn_tvalid = 1'b0;
  assign syn_tdata = '0;
  assign syn_tlast = 1'b0;
  assign replay_tready = 1'b0;
  assign cmd_tvalid = 1'b0;
  assign cmd_tdata = '0;
  assign res_tready = 1'b0;
  assign csr_awvalid = 1'b0;
  assign csr_awaddr = '0;
  assign csr_wvalid = 1'b0;
  assign csr_wdata = '0;
  assign csr_wstrb = '0;
  assign csr_bready = 1'b0;
  assign csr_arvalid = 1'b0;
  assign csr_araddr = '0;
  assign csr_rready = 1'b0;

  psc_top #(`PSC_TB_TOP_PARAMS) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .syn_tvalid_i        (syn_tvalid),
      .syn_tready_o        (syn_tready),
      .syn_tdata_i         (syn_tdata),
      .syn_tlast_i         (syn_tlast),
      .replay_tvalid_o     (replay_tvalid),
      .replay_tready_i     (replay_tready),
      .replay_tdata_o      (replay_tdata),
      .cmd_tvalid_i        (cmd_tvalid),
      .cmd_tready_o        (cmd_tready),
      .cmd_tdata_i         (cmd_tdata),
      .res_tvalid_o        (res_tvalid),
      .res_tready_i        (res_tready),
      .res_tdata_o         (res_tdata),
      .csr_awvalid_i       (csr_awvalid),
      .csr_awready_o       (csr_awready),
      .csr_awaddr_i        (csr_awaddr),
      .csr_wvalid_i        (csr_wvalid),
      .csr_wready_o        (csr_wready),
      .csr_wdata_i         (csr_wdata),
      .csr_wstrb_i         (csr_wstrb),
      .csr_bvalid_o        (csr_bvalid),
      .csr_bready_i        (csr_bready),
      .csr_bresp_o         (csr_bresp),
      .csr_arvalid_i       (csr_arvalid),
      .csr_arready_o       (csr_arready),
      .csr_araddr_i        (csr_araddr),
      .csr_rvalid_o        (csr_rvalid),
      .csr_rready_i        (csr_rready),
      .csr_rdata_o         (csr_rdata),
      .csr_rresp_o         (csr_rresp),
      .hold_logical_clock_o(hold)
  );

  // Name the control outputs that hold an unknown bit
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(syn_tready)) names = {names, " syn_tready_o"};
    if ($isunknown(replay_tvalid)) names = {names, " replay_tvalid_o"};
    if ($isunknown(cmd_tready)) names = {names, " cmd_tready_o"};
    if ($isunknown(res_tvalid)) names = {names, " res_tvalid_o"};
    if ($isunknown(csr_awready)) names = {names, " csr_awready_o"};
    if ($isunknown(csr_wready)) names = {names, " csr_wready_o"};
    if ($isunknown(csr_bvalid)) names = {names, " csr_bvalid_o"};
    if ($isunknown(csr_bresp)) names = {names, " csr_bresp_o"};
    if ($isunknown(csr_arready)) names = {names, " csr_arready_o"};
    if ($isunknown(csr_rvalid)) names = {names, " csr_rvalid_o"};
    if ($isunknown(csr_rresp)) names = {names, " csr_rresp_o"};
    if ($isunknown(hold)) names = {names, " hold_logical_clock_o"};
    return names;
  endfunction

  // Cycle n after reset begins at the n-th rising edge after rst_ni rises
  function automatic string when_text();
    if (rise_cycle < 0) begin
      return "in reset";
    end
    return $sformatf("in cycle %0d after reset", cycle - rise_cycle);
  endfunction

  // Check the control outputs between edges, from the second edge of the reset on
  always @(negedge clk) begin
    string names;
    if (reset_seen && cycle >= 2) begin
      names = unknown_controls();
      checks += NumControls;
      if (names != "") begin
        unknown_samples++;
        if (unknown_samples == 1) begin
          first_unknown_text = when_text();
        end
        if (unknown_samples <= MaxReports) begin
          $error("FAIL: %s: unknown control outputs:%s", when_text(), names);
        end
      end
      if (rise_cycle >= 0) begin
        replay_data_unknown += $isunknown(replay_tdata);
        result_data_unknown += $isunknown(res_tdata);
        read_data_unknown += $isunknown(csr_rdata);
      end
    end
  end

  // Self-test of the check: one output forced unknown for one cycle
  initial begin
    if ($value$plusargs("force_x=%d", force_x_cycle)) begin
      wait (rise_cycle >= 0 && cycle == rise_cycle + force_x_cycle);
      #(ClockPeriod / 4);
      force dut.hold_logical_clock_o = 1'bx;
      $display("self-test: hold_logical_clock_o forced unknown %s", when_text());
      #(ClockPeriod);
      release dut.hold_logical_clock_o;
    end
  end

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) begin
      reset_cycles = 10;
    end
    if (!$value$plusargs("run_cycles=%d", run_cycles)) begin
      run_cycles = 500;
    end
    $display(
        "tb_gate_reset: reset held %0d cycles, then %0d cycles with idle inputs, %0d control outputs checked",
        reset_cycles, run_cycles, NumControls);

    // Assert the reset before the first edge, so that every register sees its falling edge
    rst_n = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    reset_seen = 1'b1;
    repeat (reset_cycles) begin
      @(posedge clk);
    end

    // Release between edges
    #(ClockPeriod * 0.45);
    rst_n = 1'b1;
    rise_cycle = cycle;
    $display("reset released at cycle %0d", cycle);

    for (int unsigned n = 1; n <= run_cycles; n++) begin
      @(posedge clk);
      if (n % 100 == 0) begin
        $display("cycle %0d after reset: %0d samples with an unknown control output", n,
                 unknown_samples);
      end
    end
    @(negedge clk);

    // Data outputs carry no meaning while their valid is low, so they are counted only
    $display(
        "data outputs unknown after reset (not checked): replay_tdata_o %0d, res_tdata_o %0d, csr_rdata_o %0d of %0d cycles",
        replay_data_unknown, result_data_unknown, read_data_unknown, cycle - rise_cycle);
    if (unknown_samples != 0) begin
      $fatal(1, "FAIL: %0d cycles with an unknown control output, the first %s", unknown_samples,
             first_unknown_text);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule

`undef PSC_TB_TOP_PARAMS
