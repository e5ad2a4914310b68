// Single-port RAM wrapper

module psc_ram_sp #(
    parameter  int unsigned DEPTH = 2048,
    parameter  int unsigned WIDTH = 39,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Macro shapes: 2048 x 39 in banks, 256 x 32 for one array of up to 256 words of up to 32 bits,
  // and 128 x 64 for one array of up to 128 wider words
`ifdef PSC_ASAP7_MACROS
  localparam int unsigned BankDepth = 2048;
  localparam int unsigned BankWidth = 39;
  localparam int unsigned SmallDepth = 256;
  localparam int unsigned SmallWidth = 32;
  localparam int unsigned WideDepth = 128;
  localparam int unsigned WideWidth = 64;
  localparam bit UseBanks = (WIDTH == BankWidth) && (DEPTH % BankDepth == 0);
  localparam bit UseSmall = (WIDTH <= SmallWidth) && (DEPTH <= SmallDepth);
  localparam bit UseWide = !UseBanks && (WIDTH > SmallWidth) && (WIDTH <= WideWidth)
      && (DEPTH <= WideDepth);
`else
  localparam bit UseBanks = 1'b0;
  localparam bit UseSmall = 1'b0;
  localparam bit UseWide = 1'b0;
`endif

  // Read data is defined in the cycle after a read; the model branch also holds it later.
  if (UseBanks) begin : g_macro
`ifdef PSC_ASAP7_MACROS
    localparam int unsigned MacroAddrW = $clog2(BankDepth);
    localparam int unsigned Banks = DEPTH / BankDepth;

    logic [Banks-1:0][WIDTH-1:0] bank_rdata;
    logic [Banks-1:0] bank_req;

    if (Banks > 1) begin : g_banks
      localparam int unsigned BankW = $clog2(Banks);

      logic [BankW-1:0] bank_select;
      logic [BankW-1:0] bank_select_q;

      // Select a macro by the high address bits
      assign bank_select = addr_i[AddrW-1-:BankW];

      for (genvar bank = 0; bank < Banks; bank++) begin : g_req
        assign bank_req[bank] = req_i && (bank_select == BankW'(bank));
      end

      // Remember the bank for the read data mux
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          bank_select_q <= bank_select;
        end
      end

      assign rdata_o = bank_rdata[bank_select_q];
    end else begin : g_single
      assign bank_req = req_i;
      assign rdata_o  = bank_rdata[0];
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (bank_req[bank]),
          .we_in  (we_i),
          .addr_in(addr_i[MacroAddrW-1:0]),
          .wd_in  (wdata_i),
          .rd_out (bank_rdata[bank])
      );
    end
`endif
  end else if (UseSmall || UseWide) begin : g_padded
`ifdef PSC_ASAP7_MACROS
    localparam int unsigned MacroDepth = UseSmall ? SmallDepth : WideDepth;
    localparam int unsigned MacroWidth = UseSmall ? SmallWidth : WideWidth;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);

    // A smaller array leaves the upper words and bits of the macro unused
    logic [MacroAddrW-1:0] macro_addr;
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata;

    always_comb begin
      macro_addr = '0;
      macro_addr[AddrW-1:0] = addr_i;
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = wdata_i;
    end

    if (UseSmall) begin : g_small
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_wide
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end

    assign rdata_o = macro_rdata[WIDTH-1:0];

    if (WIDTH < MacroWidth) begin : g_unused
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[MacroWidth-1:WIDTH];
    end
`endif
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Read or write one word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

`ifndef SYNTHESIS
    // Invert one stored bit, for fault injection by testbenches
    function automatic void flip_bit(input logic [AddrW-1:0] address,
                                     input logic [$clog2(WIDTH)-1:0] bit_index);
      mem[address][bit_index] = ~mem[address][bit_index];
    endfunction

    function automatic logic [WIDTH-1:0] peek(input logic [AddrW-1:0] address);
      return mem[address];
    endfunction

    function automatic void poke(input logic [AddrW-1:0] address, input logic [WIDTH-1:0] value);
      mem[address] = value;
    endfunction
`endif
  end

endmodule
