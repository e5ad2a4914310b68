// Health and CSR unit checker

module psc_health_csr_checker
  import psc_pkg::*;
#(
    parameter int unsigned FAULT_SOURCES = 4,
    parameter int unsigned LATE_SOURCES = 16,
    parameter int unsigned FAULT_DEPTH = 16,
    localparam int unsigned LevelW = $clog2(FAULT_DEPTH + 1),
    localparam int unsigned PointerW = $clog2(FAULT_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input logic                  csr_awvalid_i,
    input logic                  csr_awready_o,
    input logic [CSR_ADDR_W-1:0] csr_awaddr_i,
    input logic                  csr_wvalid_i,
    input logic                  csr_wready_o,
    input logic [CSR_DATA_W-1:0] csr_wdata_i,
    input logic [           3:0] csr_wstrb_i,
    input logic                  csr_bvalid_o,
    input logic                  csr_bready_i,
    input logic [           1:0] csr_bresp_o,
    input logic                  csr_arvalid_i,
    input logic                  csr_arready_o,
    input logic [CSR_ADDR_W-1:0] csr_araddr_i,
    input logic                  csr_rvalid_o,
    input logic                  csr_rready_i,
    input logic [CSR_DATA_W-1:0] csr_rdata_o,
    input logic [           1:0] csr_rresp_o,

    // Fault records and log
    input logic          [FAULT_SOURCES-1:0] unit_health_fault_valid_i,
    input fault_record_t [FAULT_SOURCES-1:0] unit_health_fault_i,
    input logic          [FAULT_SOURCES-1:0] health_unit_fault_ready_o,
    input logic          [       LevelW-1:0] fault_level,
    input logic                              fault_overflow,
    input logic                              fault_pop,
    input logic                              overflow_clear,
    input logic                              log_write,
    input logic                              log_full,
    input logic                              log_pop,
    input logic          [     PointerW-1:0] log_write_pointer,
    input logic          [     PointerW-1:0] log_read_pointer,

    // Counters
    input logic                                    counter_clear,
    input logic [NUM_COUNTERS-1:0][CSR_DATA_W-1:0] count,
    input logic [     CYCLE_W-1:0]                 engine_max,

    // Hold
    input logic [LATE_SOURCES-1:0] sched_health_late_i,
    input logic                    hold_logical_clock_o
);

  localparam logic [LevelW-1:0] FullLevel = LevelW'(FAULT_DEPTH);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Keep the assertions off until the first reset, in reset and at the first edge after it. These
  // two flops take start values, and so a plain always, because a simulator may start from random
  // flops and clock them before reset.
  logic reset_seen;
  logic checks_on;

  initial begin
    reset_seen = 1'b0;
    checks_on  = 1'b0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
      checks_on  <= 1'b0;
    end else begin
      checks_on <= reset_seen;
    end
  end

  logic write_handshake;
  logic read_handshake;

  assign write_handshake = csr_awvalid_i && csr_awready_o && csr_wvalid_i && csr_wready_o;
  assign read_handshake  = csr_arvalid_i && csr_arready_o;

  // Manager rules, checked so that a bench fault shows at once
  assume_aw_hold :
  assume property (@(posedge clk_i) disable iff (!checks_on)
    csr_awvalid_i && !csr_awready_o |=> csr_awvalid_i && $stable(
      csr_awaddr_i
  ));

  assume_w_hold :
  assume property (@(posedge clk_i) disable iff (!checks_on)
    csr_wvalid_i && !csr_wready_o |=> csr_wvalid_i && $stable(
      csr_wdata_i
  ) && $stable(
      csr_wstrb_i
  ));

  assume_ar_hold :
  assume property (@(posedge clk_i) disable iff (!checks_on)
    csr_arvalid_i && !csr_arready_o |=> csr_arvalid_i && $stable(
      csr_araddr_i
  ));

  for (genvar s = 0; s < FAULT_SOURCES; s++) begin : g_fault_source
    assume_record_hold :
    assume property (@(posedge clk_i) disable iff (!checks_on)
      unit_health_fault_valid_i[s] && !health_unit_fault_ready_o[s] |=>
        unit_health_fault_valid_i[s] && $stable(
        unit_health_fault_i[s]
    ));
  end

  // No ready in reset or at the first edge after it
  assert_closed_after_reset :
  assert property (@(posedge clk_i) disable iff (!reset_seen)
    csr_awready_o || csr_wready_o || csr_arready_o |-> checks_on);

  assert_ready_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {csr_awready_o, csr_wready_o, csr_arready_o, csr_bvalid_o, csr_rvalid_o}
  ));

  // Write address and data are taken together and only when both are valid
  assert_write_ready_together :
  assert property (@(posedge clk_i) disable iff (!checks_on) csr_awready_o == csr_wready_o);

  assert_write_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    csr_awready_o |-> csr_awvalid_i && csr_wvalid_i);

  // One transaction per channel
  assert_one_write :
  assert property (@(posedge clk_i) disable iff (!checks_on) csr_awready_o |-> !csr_bvalid_o);

  assert_one_read :
  assert property (@(posedge clk_i) disable iff (!checks_on) csr_arready_o |-> !csr_rvalid_o);

  // A response follows its handshake by one cycle and waits for ready
  assert_bvalid_follows :
  assert property (@(posedge clk_i) disable iff (!checks_on) csr_bvalid_o == $past(
      write_handshake || (csr_bvalid_o && !csr_bready_i)
  ));

  assert_rvalid_follows :
  assert property (@(posedge clk_i) disable iff (!checks_on) csr_rvalid_o == $past(
      read_handshake || (csr_rvalid_o && !csr_rready_i)
  ));

  assert_bresp_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    csr_bvalid_o && !csr_bready_i |=> $stable(
      csr_bresp_o
  ));

  assert_rdata_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    csr_rvalid_o && !csr_rready_i |=> $stable(
      csr_rdata_o
  ) && $stable(
      csr_rresp_o
  ));

  assert_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    csr_bvalid_o |-> (csr_bresp_o == RespOkay) || (csr_bresp_o == RespSlverr));

  assert_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    csr_rvalid_o |-> (csr_rresp_o == RespOkay) || (csr_rresp_o == RespSlverr));

  assert_response_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) csr_rvalid_o |-> !$isunknown(
      {csr_rdata_o, csr_rresp_o}
  ));

  // A read of an unmapped address returns zero
  assert_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    csr_rvalid_o && (csr_rresp_o == RespSlverr) |-> (csr_rdata_o == '0));

  // The fault log never holds more than its storage
  assert_log_level :
  assert property (@(posedge clk_i) disable iff (!checks_on) fault_level <= FullLevel);

  assert_log_step :
  assert property (@(posedge clk_i) disable iff (!checks_on) (fault_level == $past(
      fault_level
  )) || (fault_level == $past(
      fault_level
  ) + LevelW'(1)) || (fault_level == $past(
      fault_level
  ) - LevelW'(1)));

  assert_log_full_holds :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    (fault_level == FullLevel) && !fault_pop |=> (fault_level == FullLevel));

  // A record is stored only in a free slot, and the pointers agree with the level
  assert_write_needs_room :
  assert property (@(posedge clk_i) disable iff (!checks_on) log_write && log_full |-> log_pop);

  assert_pointers_match_level :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    (log_write_pointer - log_read_pointer) == PointerW'(fault_level));

  // Overflow rises only when a record meets a full log, and falls only on a clear
  assert_overflow_needs_full :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$past(
      fault_overflow
  ) && fault_overflow |-> $past(
      fault_level == FullLevel
  ) && !$past(
      fault_pop
  ));

  assert_overflow_sticky :
  assert property (@(posedge clk_i) disable iff (!checks_on) $past(
      fault_overflow
  ) && !fault_overflow |-> $past(
      overflow_clear
  ));

  // Counters never wrap and grow by at most one
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    assert_counter_no_wrap :
    assert property (@(posedge clk_i) disable iff (!checks_on) $past(
        counter_clear
    ) || (count[i] == $past(
        count[i]
    )) || (count[i] == $past(
        count[i]
    ) + 32'd1));

    assert_counter_saturates :
    assert property (@(posedge clk_i) disable iff (!checks_on)
      (&count[i]) && !counter_clear |=> (&count[i]));

    assert_counter_cleared :
    assert property (@(posedge clk_i) disable iff (!checks_on) counter_clear |=> (count[i] == '0));
  end

  assert_engine_max_grows :
  assert property (@(posedge clk_i) disable iff (!checks_on) $past(
      counter_clear
  ) || (engine_max >= $past(
      engine_max
  )));

  // Hold follows the late windows by one cycle
  assert_hold_follows :
  assert property (@(posedge clk_i) disable iff (!checks_on) hold_logical_clock_o == $past(
      |sched_health_late_i
  ));

endmodule

// Simulation only: synthesis reads the unit without its checker
`ifndef SYNTHESIS
bind psc_health_csr psc_health_csr_checker #(
    .FAULT_SOURCES(FAULT_SOURCES),
    .LATE_SOURCES (LATE_SOURCES),
    .FAULT_DEPTH  (FaultDepth)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .csr_awvalid_i(csr_awvalid_i),
    .csr_awready_o(csr_awready_o),
    .csr_awaddr_i(csr_awaddr_i),
    .csr_wvalid_i(csr_wvalid_i),
    .csr_wready_o(csr_wready_o),
    .csr_wdata_i(csr_wdata_i),
    .csr_wstrb_i(csr_wstrb_i),
    .csr_bvalid_o(csr_bvalid_o),
    .csr_bready_i(csr_bready_i),
    .csr_bresp_o(csr_bresp_o),
    .csr_arvalid_i(csr_arvalid_i),
    .csr_arready_o(csr_arready_o),
    .csr_araddr_i(csr_araddr_i),
    .csr_rvalid_o(csr_rvalid_o),
    .csr_rready_i(csr_rready_i),
    .csr_rdata_o(csr_rdata_o),
    .csr_rresp_o(csr_rresp_o),
    .unit_health_fault_valid_i(unit_health_fault_valid_i),
    .unit_health_fault_i(unit_health_fault_i),
    .health_unit_fault_ready_o(health_unit_fault_ready_o),
    .fault_level(fault_level),
    .fault_overflow(fault_overflow),
    .fault_pop(fault_pop),
    .overflow_clear(overflow_clear),
    .log_write(u_fault_log.write),
    .log_full(u_fault_log.full),
    .log_pop(u_fault_log.pop),
    .log_write_pointer(u_fault_log.write_pointer_q),
    .log_read_pointer(u_fault_log.read_pointer_q),
    .counter_clear(counter_clear),
    .count(count),
    .engine_max(engine_max),
    .sched_health_late_i(sched_health_late_i),
    .hold_logical_clock_o(hold_logical_clock_o)
);
`endif
