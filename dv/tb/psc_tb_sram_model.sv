// Single-port SRAM macro model

module psc_tb_sram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write a whole word; the macros have no write mask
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
