// Event counters and engine time maximum

module psc_csr_counters
  import psc_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = NUM_TILES + NUM_SEAM_ENGINES,
    parameter logic [NUM_ENGINES-1:0] ENGINE_MASK = '1
) (
    input logic clk_i,
    input logic rst_ni,

    // Clear at the edge of a COUNTER_CLEAR write
    input logic regs_counters_clear_i,

    input logic [NUM_COUNTERS-1:0] unit_health_event_i,

    input logic      [NUM_ENGINES-1:0] dec_health_done_valid_i,
    input dec_done_t [NUM_ENGINES-1:0] dec_health_done_i,

    output logic [NUM_COUNTERS-1:0][CSR_DATA_W-1:0] counters_regs_count_o,
    output logic [     CYCLE_W-1:0]                 counters_regs_engine_max_o
);

  localparam int unsigned Figures = NUM_GRAPHS * NUM_ENGINES;
  localparam int unsigned Groups = (Figures + 3) / 4;
  localparam int unsigned Finals = (Groups + 3) / 4;

  typedef logic [CSR_DATA_W-1:0] count_t;
  typedef logic [CYCLE_W-1:0] cycles_t;

  function automatic cycles_t larger(input cycles_t a, input cycles_t b);
    return (a > b) ? a : b;
  endfunction

  // Reduce four figures per stage, two compare levels, so the tree takes at most 32 figures
  if (Finals > 2) begin : g_too_many_engines
    $error("psc_csr_counters: the maximum tree supports at most 32 figures");
  end

  // Register the event pulses
  logic [NUM_COUNTERS-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= regs_counters_clear_i ? '0 : unit_health_event_i;
    end
  end

  // Count and saturate
  count_t [NUM_COUNTERS-1:0] count_q;

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic   count_en;
    count_t count_d;

    assign count_en = regs_counters_clear_i || (event_q[i] && !(&count_q[i]));
    assign count_d  = regs_counters_clear_i ? '0 : (count_q[i] + count_t'(1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_en) begin
        count_q[i] <= count_d;
      end
    end
  end

  assign counters_regs_count_o = count_q;

  // Capture the times of good decodes
  cycles_t [Figures-1:0] figure_d;
  cycles_t [Figures-1:0] figure_q;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      logic good;
      good = ENGINE_MASK[e] && dec_health_done_valid_i[e] &&
          (dec_health_done_i[e].status == DEC_OK);
      figure_d[NUM_GRAPHS*e] = good ? dec_health_done_i[e].cycles_z : '0;
      figure_d[NUM_GRAPHS*e+1] = good ? dec_health_done_i[e].cycles_x : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      figure_q <= '0;
    end else begin
      figure_q <= regs_counters_clear_i ? '0 : figure_d;
    end
  end

  // Reduce groups of four
  cycles_t [4*Groups-1:0] figure_pad;
  cycles_t [  Groups-1:0] group_d;
  cycles_t [  Groups-1:0] group_q;

  always_comb begin
    figure_pad = '0;
    figure_pad[Figures-1:0] = figure_q;
    for (int g = 0; g < Groups; g++) begin
      group_d[g] = larger(larger(figure_pad[4*g], figure_pad[4*g+1]),
                          larger(figure_pad[4*g+2], figure_pad[4*g+3]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q <= regs_counters_clear_i ? '0 : group_d;
    end
  end

  // Reduce the groups
  cycles_t [4*Finals-1:0] group_pad;
  cycles_t [Finals-1:0] final_d;
  cycles_t [1:0] final_q;

  always_comb begin
    group_pad = '0;
    group_pad[Groups-1:0] = group_q;
    for (int f = 0; f < Finals; f++) begin
      final_d[f] = larger(larger(group_pad[4*f], group_pad[4*f+1]),
                          larger(group_pad[4*f+2], group_pad[4*f+3]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else begin
      final_q <= '0;
      if (!regs_counters_clear_i) begin
        final_q[Finals-1:0] <= final_d;
      end
    end
  end

  // Keep the largest time
  cycles_t max_q;
  cycles_t max_d;

  assign max_d = regs_counters_clear_i ? '0 : larger(max_q, larger(final_q[0], final_q[1]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q <= '0;
    end else begin
      max_q <= max_d;
    end
  end

  assign counters_regs_engine_max_o = max_q;

endmodule
