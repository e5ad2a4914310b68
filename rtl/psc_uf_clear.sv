// Touched list, clear pass and sweep

module psc_uf_clear
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A new decode empties the list
    input logic job_clear_i,

    // Words written for the first time in this decode
    input logic       touch_valid_i,
    input node_addr_t touch_addr_i,

    // Start the clear pass or the sweep
    input phase_e phase_i,
    input logic   clear_start_i,
    input logic   sweep_start_i,

    // Clean-word writes into the node table
    output logic       write_valid_o,
    output node_addr_t write_addr_o,
    output logic       done_o,
    output logic       overflow_o
);

  logic [TOUCHED_ADDR_W:0] count_q;
  logic overflow_q;
  logic [NODE_ADDR_W:0] index_q;
  logic read_q;
  logic sweep_q;
  logic sweep_mode;
  logic list_write;
  logic list_read;
  node_addr_t list_rdata;

  // Append until the list is full; past that the clear pass sweeps the whole table
  assign list_write = touch_valid_i && !overflow_q
      && (count_q != (TOUCHED_ADDR_W + 1)'(TOUCHED_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (job_clear_i) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (touch_valid_i) begin
      if (list_write) begin
        count_q <= count_q + 1'b1;
      end else begin
        overflow_q <= 1'b1;
      end
    end
  end

  psc_ram_sp #(
      .DEPTH(TOUCHED_DEPTH),
      .WIDTH(NODE_ADDR_W)
  ) u_touched (
      .clk_i  (clk_i),
      .req_i  (list_write || list_read),
      .we_i   (list_write),
      .addr_i (list_write ? count_q[TOUCHED_ADDR_W-1:0] : index_q[TOUCHED_ADDR_W-1:0]),
      .wdata_i(touch_addr_i),
      .rdata_o(list_rdata)
  );

  // Read the list one entry a cycle and write the clean word one cycle later
  assign sweep_mode = (phase_i == PH_SWEEP) || ((phase_i == PH_CLEAR) && sweep_q);
  assign list_read  = (phase_i == PH_CLEAR) && !sweep_q && (index_q < (NODE_ADDR_W + 1)'(count_q));

  always_comb begin
    write_valid_o = 1'b0;
    write_addr_o  = index_q[NODE_ADDR_W-1:0];
    if (sweep_mode) begin
      write_valid_o = !index_q[NODE_ADDR_W];
    end else if (phase_i == PH_CLEAR) begin
      write_valid_o = read_q;
      write_addr_o  = list_rdata;
    end
  end

  assign done_o = sweep_mode ? index_q[NODE_ADDR_W] : ((phase_i == PH_CLEAR) && !list_read && !read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      read_q  <= 1'b0;
      sweep_q <= 1'b0;
    end else if (clear_start_i || sweep_start_i) begin
      index_q <= '0;
      read_q  <= 1'b0;
      sweep_q <= overflow_q;
    end else begin
      read_q <= list_read;
      if (sweep_mode ? write_valid_o : list_read) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign overflow_o = overflow_q;

endmodule
