// Fault record merge and log

module psc_fault_log
  import psc_pkg::*;
#(
    parameter int unsigned FAULT_SOURCES = 4,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Records of the units, source 0 first
    input  logic          [FAULT_SOURCES-1:0] unit_health_fault_valid_i,
    input  fault_record_t [FAULT_SOURCES-1:0] unit_health_fault_i,
    output logic          [FAULT_SOURCES-1:0] health_unit_fault_ready_o,

    // FAULT_DATA read and FAULT_STATUS.OVERFLOW clear at this edge
    input logic regs_log_pop_i,
    input logic regs_log_overflow_clear_i,

    output fault_record_t              log_regs_head_o,
    output logic          [LevelW-1:0] log_regs_level_o,
    output logic                       log_regs_overflow_o
);

  localparam int unsigned PointerW = $clog2(DEPTH);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(DEPTH);

  if (DEPTH != (1 << PointerW)) begin : g_depth_check
    $error("psc_fault_log: DEPTH must be a power of two");
  end

  // Hold one record per source
  logic [FAULT_SOURCES-1:0] buffer_valid_q;
  fault_record_t [FAULT_SOURCES-1:0] buffer_q;
  logic [FAULT_SOURCES-1:0] grant;
  logic [FAULT_SOURCES-1:0] take;

  // Grant the lowest buffered source
  assign grant = buffer_valid_q & ~(buffer_valid_q - FAULT_SOURCES'(1));

  assign health_unit_fault_ready_o = ~buffer_valid_q | grant;
  assign take = unit_health_fault_valid_i & health_unit_fault_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
    end else begin
      buffer_valid_q <= take | (buffer_valid_q & ~grant);
    end
  end

  for (genvar s = 0; s < FAULT_SOURCES; s++) begin : g_buffer
    always_ff @(posedge clk_i) begin
      if (take[s]) begin
        buffer_q[s] <= unit_health_fault_i[s];
      end
    end
  end

  // Select the granted record
  logic push;
  fault_record_t push_record;

  assign push = |buffer_valid_q;

  always_comb begin
    push_record = '0;
    for (int s = 0; s < FAULT_SOURCES; s++) begin
      push_record = push_record | (buffer_q[s] & {$bits(fault_record_t) {grant[s]}});
    end
  end

  // Log pointers, level and overflow
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  logic overflow_q;
  logic full;
  logic pop;
  logic write;
  logic drop;

  assign full  = (level_q == FullLevel);
  assign pop   = regs_log_pop_i && (level_q != '0);

  // A pop at the same edge frees the slot that a record arriving at a full log needs
  assign write = push && (!full || pop);
  assign drop  = push && full && !pop;

  always_comb begin
    level_d = level_q;
    if (write && !pop) begin
      level_d = level_q + LevelW'(1);
    end else if (pop && !write) begin
      level_d = level_q - LevelW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      level_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      if (write) begin
        write_pointer_q <= write_pointer_q + PointerW'(1);
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + PointerW'(1);
      end
      level_q <= level_d;
      overflow_q <= drop || (overflow_q && !regs_log_overflow_clear_i);
    end
  end

  // Record storage
  fault_record_t [DEPTH-1:0] record_q;

  for (genvar k = 0; k < DEPTH; k++) begin : g_record
    always_ff @(posedge clk_i) begin
      if (write && (write_pointer_q == PointerW'(k))) begin
        record_q[k] <= push_record;
      end
    end
  end

  assign log_regs_head_o = (level_q != '0) ? record_q[read_pointer_q] : '0;
  assign log_regs_level_o = level_q;
  assign log_regs_overflow_o = overflow_q;

endmodule
