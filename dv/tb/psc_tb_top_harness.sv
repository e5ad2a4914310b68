// Top-level bench harness

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// A netlist takes no parameters: its variant was fixed when it was synthesized
`ifdef PSC_TB_NETLIST
`define PSC_TB_TOP_PARAMS
`else
`define PSC_TB_TOP_PARAMS .SURGERY_EN(SURGERY_EN)
`endif

module psc_tb_top_harness
  import psc_pkg::*;
  import psc_tb_top_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    // Register requests of the bench's own manager, which owns the port while mgr_sel_i is high
    input logic         mgr_sel_i,
    input csr_request_t mgr_i,

    output logic hold_o
);

  // Syndrome and replay streams
  logic syn_tvalid;
  logic syn_tready;
  logic [SYN_DATA_W-1:0] syn_tdata;
  logic syn_tlast;
  logic replay_tvalid;
  logic replay_tready;
  logic [REPLAY_W-1:0] replay_tdata;

  // Command and result streams
  logic cmd_tvalid;
  logic cmd_tready;
  logic [CMD_W-1:0] cmd_tdata;
  logic res_tvalid;
  logic res_tready;
  logic [RESULT_W-1:0] res_tdata;

  // Register port at the block
  logic csr_awvalid;
  logic csr_awready;
  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_wvalid;
  logic csr_wready;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [3:0] csr_wstrb;
  logic csr_bvalid;
  logic csr_bready;
  logic [1:0] csr_bresp;
  logic csr_arvalid;
  logic csr_arready;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_rvalid;
  logic csr_rready;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [1:0] csr_rresp;

  // Register port of the control-processor model
  logic cpu_awvalid;
  logic cpu_awready;
  logic [CSR_ADDR_W-1:0] cpu_awaddr;
  logic cpu_wvalid;
  logic cpu_wready;
  logic [CSR_DATA_W-1:0] cpu_wdata;
  logic [3:0] cpu_wstrb;
  logic cpu_bvalid;
  logic cpu_bready;
  logic cpu_arvalid;
  logic cpu_arready;
  logic [CSR_ADDR_W-1:0] cpu_araddr;
  logic cpu_rvalid;
  logic cpu_rready;

  logic hold;

  logic hold_history[8];
  longint watchdog_cycle = 0;

  // Scoreboard that takes the commit records, and the cycle of the last tile commit
  scoreboard_c sb = null;
  longint last_commit_cycle = -1;

  // First cycle in which the block's current round had each value, since the bench cleared it
  longint round_cycle[longint];

  psc_top #(`PSC_TB_TOP_PARAMS) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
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

  assign hold_o = hold;

  // Cycle of the failure messages and the hold output of the last eight edges
  always @(posedge clk_i) begin
    report_c::cycle = cycle_i;
    hold_history[cycle_i%8] = hold;
  end

  // Watchdog at a cycle that the bench sets
  always @(posedge clk_i) begin
    if (cycle_i > watchdog_cycle) begin
      $fatal(1, "FAIL: watchdog at cycle %0d, the run did not finish", cycle_i);
    end
  end

  // Test whether a STATUS.HOLD value read at an edge matches the output at it or the edge before
  function automatic bit hold_matches(logic value, longint edge_cycle);
    return value === hold_history[edge_cycle%8] || value === hold_history[(edge_cycle-1)%8];
  endfunction

  psc_top_frontend u_frontend (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_i        (cycle_i),
      .syn_tvalid_o   (syn_tvalid),
      .syn_tready_i   (syn_tready),
      .syn_tdata_o    (syn_tdata),
      .syn_tlast_o    (syn_tlast),
      .replay_tvalid_i(replay_tvalid),
      .replay_tready_o(replay_tready),
      .replay_tdata_i (replay_tdata)
  );

  psc_top_cpu u_cpu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cycle_i      (cycle_i),
      .cmd_tvalid_o (cmd_tvalid),
      .cmd_tready_i (cmd_tready),
      .cmd_tdata_o  (cmd_tdata),
      .res_tvalid_i (res_tvalid),
      .res_tready_o (res_tready),
      .res_tdata_i  (res_tdata),
      .csr_awvalid_o(cpu_awvalid),
      .csr_awready_i(cpu_awready),
      .csr_awaddr_o (cpu_awaddr),
      .csr_wvalid_o (cpu_wvalid),
      .csr_wready_i (cpu_wready),
      .csr_wdata_o  (cpu_wdata),
      .csr_wstrb_o  (cpu_wstrb),
      .csr_bvalid_i (cpu_bvalid),
      .csr_bready_o (cpu_bready),
      .csr_bresp_i  (csr_bresp),
      .csr_arvalid_o(cpu_arvalid),
      .csr_arready_i(cpu_arready),
      .csr_araddr_o (cpu_araddr),
      .csr_rvalid_i (cpu_rvalid),
      .csr_rready_o (cpu_rready),
      .csr_rdata_i  (csr_rdata),
      .csr_rresp_i  (csr_rresp)
  );

  // The injector reaches the RAMs through the instance named dut beside it
  psc_tb_upset #(
      .SURGERY_EN(SURGERY_EN)
  ) u_upset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cycle_i(cycle_i)
  );

  // Select the register manager
  assign csr_awvalid = mgr_sel_i ? mgr_i.awvalid : cpu_awvalid;
  assign csr_awaddr = mgr_sel_i ? mgr_i.awaddr : cpu_awaddr;
  assign csr_wvalid = mgr_sel_i ? mgr_i.wvalid : cpu_wvalid;
  assign csr_wdata = mgr_sel_i ? mgr_i.wdata : cpu_wdata;
  assign csr_wstrb = mgr_sel_i ? mgr_i.wstrb : cpu_wstrb;
  assign csr_bready = mgr_sel_i ? mgr_i.bready : cpu_bready;
  assign csr_arvalid = mgr_sel_i ? mgr_i.arvalid : cpu_arvalid;
  assign csr_araddr = mgr_sel_i ? mgr_i.araddr : cpu_araddr;
  assign csr_rready = mgr_sel_i ? mgr_i.rready : cpu_rready;
  assign cpu_awready = !mgr_sel_i && csr_awready;
  assign cpu_wready = !mgr_sel_i && csr_wready;
  assign cpu_bvalid = !mgr_sel_i && csr_bvalid;
  assign cpu_arready = !mgr_sel_i && csr_arready;
  assign cpu_rvalid = !mgr_sel_i && csr_rvalid;

  // Output streams keep TVALID and TDATA until the transfer
  property p_stream_stable(valid, ready, data);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(data);
  endproperty

  a_res_stable :
  assert property (p_stream_stable(res_tvalid, res_tready, res_tdata))
  else $error("result stream: TVALID dropped or TDATA changed before the transfer");

  a_replay_stable :
  assert property (p_stream_stable(replay_tvalid, replay_tready, replay_tdata))
  else $error("replay stream: TVALID dropped or TDATA changed before the transfer");

  a_write_response_stable :
  assert property (p_stream_stable(csr_bvalid, csr_bready, csr_bresp))
  else $error("register port: BVALID dropped or BRESP changed before the transfer");

  a_read_data_stable :
  assert property (p_stream_stable(csr_rvalid, csr_rready, {csr_rdata, csr_rresp}))
  else $error("register port: RVALID dropped or RDATA changed before the transfer");

`ifndef PSC_TB_NETLIST
  // Record the block's round boundaries, which the ports do not show
  always @(posedge clk_i) begin
    if (rst_ni && !round_cycle.exists(longint'(dut.link_round))) begin
      round_cycle[longint'(dut.link_round)] = cycle_i;
    end
  end

  // Commit records of every tile decoder
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_commit_tap
    always @(posedge clk_i) begin
      if (rst_ni && dut.g_tile[t].u_decoder.dec_commit_valid_o &&
          dut.g_tile[t].u_decoder.commit_dec_ready_i) begin
        if (sb == null) begin
          report_c::fail($sformatf("tile %0d: commit record before the scenario started", t));
        end else begin
          sb.commit(t, dut.g_tile[t].u_decoder.dec_commit_o, cycle_i);
          last_commit_cycle = cycle_i;
        end
      end
    end
  end

  // Commit records of both seam decoders of variant A
  if (SURGERY_EN) begin : g_seam_tap
    for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
      always @(posedge clk_i) begin
        if (rst_ni && dut.g_seam.g_engine[e].u_seam_decoder.seam_sched_commit_valid_o &&
            dut.g_seam.g_engine[e].u_seam_decoder.sched_seam_commit_ready_i) begin
          if (sb == null) begin
            report_c::fail($sformatf("seam engine %0d: commit record before the scenario started",
                                     e));
          end else begin
            sb.seam_commit(e, dut.g_seam.g_engine[e].u_seam_decoder.seam_sched_commit_o, cycle_i);
          end
        end
      end
    end
  end
`endif

endmodule

`undef PSC_TB_TOP_PARAMS
