// ASAP7 2048 x 39 SRAM macro model

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned Depth = 2048;
  localparam int unsigned Width = 39;

  logic [Width-1:0] mem[Depth];

  // Write a whole word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The read port holds nothing: its data is defined only in the cycle after a read.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Port controls are known
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in));

  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));

endmodule
