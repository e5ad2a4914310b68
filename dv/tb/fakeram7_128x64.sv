// ASAP7 128 x 64 SRAM macro model

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned Depth = 128;
  localparam int unsigned Width = 64;

  logic [Width-1:0] mem[Depth];

  // Write a whole word; the macro has no write mask
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Output is valid only in the cycle after a read, so a caller that relies on held data fails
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
