// RAM wrapper macro lint top

module psc_ram_sp_macro_top #(
    parameter int unsigned WIDTH = 39
) (
    input  logic             clk_i,
    input  logic [      4:0] req_i,
    input  logic             we_i,
    input  logic [     11:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] single_rdata_o,
    output logic [WIDTH-1:0] banked_rdata_o,
    output logic [     31:0] small_rdata_o,
    output logic [     29:0] narrow_rdata_o,
    output logic [WIDTH-1:0] wide_rdata_o
);

  // One macro
  psc_ram_sp #(
      .DEPTH(2048),
      .WIDTH(WIDTH)
  ) u_single (
      .clk_i  (clk_i),
      .req_i  (req_i[0]),
      .we_i   (we_i),
      .addr_i (addr_i[10:0]),
      .wdata_i(wdata_i),
      .rdata_o(single_rdata_o)
  );

  // Two macros behind the bank select
  psc_ram_sp #(
      .DEPTH(4096),
      .WIDTH(WIDTH)
  ) u_banked (
      .clk_i  (clk_i),
      .req_i  (req_i[1]),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(banked_rdata_o)
  );

  // Half of a 256 x 32 macro
  psc_ram_sp #(
      .DEPTH(128),
      .WIDTH(32)
  ) u_small (
      .clk_i  (clk_i),
      .req_i  (req_i[2]),
      .we_i   (we_i),
      .addr_i (addr_i[6:0]),
      .wdata_i(wdata_i[31:0]),
      .rdata_o(small_rdata_o)
  );

  // Part of a 256 x 32 macro in words and bits
  psc_ram_sp #(
      .DEPTH(158),
      .WIDTH(30)
  ) u_narrow (
      .clk_i  (clk_i),
      .req_i  (req_i[3]),
      .we_i   (we_i),
      .addr_i (addr_i[7:0]),
      .wdata_i(wdata_i[29:0]),
      .rdata_o(narrow_rdata_o)
  );

  // Part of a 128 x 64 macro in bits
  psc_ram_sp #(
      .DEPTH(128),
      .WIDTH(WIDTH)
  ) u_wide (
      .clk_i  (clk_i),
      .req_i  (req_i[4]),
      .we_i   (we_i),
      .addr_i (addr_i[6:0]),
      .wdata_i(wdata_i),
      .rdata_o(wide_rdata_o)
  );

endmodule
