// RAM wrapper macro branch test

module tb_ram_sp;

  localparam realtime ClockPeriod = 2ns;
  localparam int unsigned Width = 39;
  localparam int unsigned Shapes = 6;
  localparam int unsigned MaxDepth = 8192;
  localparam int unsigned MaxAddrW = $clog2(MaxDepth);
  localparam int unsigned ErrorPrintLimit = 20;

  // One, two and four 2048 x 39 macros, part of a 256 x 32 macro in words, or in words and bits,
  // and part of a 128 x 64 macro in bits
  localparam int unsigned ShapeDepth[Shapes] = '{2048, 4096, 8192, 128, 158, 128};
  localparam int unsigned ShapeWidth[Shapes] = '{39, 39, 39, 32, 30, 39};
  localparam int unsigned ShapeMacroDepth[Shapes] = '{2048, 2048, 2048, 128, 158, 128};

  logic clk;

  // One access a cycle, driven alike into both branches of a shape
  logic [Shapes-1:0] req;
  logic [Shapes-1:0] we;
  logic [Shapes-1:0][MaxAddrW-1:0] addr;
  logic [Shapes-1:0][Width-1:0] wdata;
  logic [Shapes-1:0][Width-1:0] macro_rdata;
  logic [Shapes-1:0][Width-1:0] model_rdata;

  int unsigned checks;
  int unsigned errors;
  int unsigned operations;
  int unsigned seed;

  // The macro branch holds a word of the shape's width. The twin is one bit wider, or wider than
  // every macro for a word of more than 32 bits, which keeps it on the model branch. Bits above the
  // shape's width read as zero.
  for (genvar s = 0; s < Shapes; s++) begin : g_shape
    localparam int unsigned Depth = ShapeDepth[s];
    localparam int unsigned AddrW = $clog2(Depth);
    localparam int unsigned WordW = ShapeWidth[s];
    localparam int unsigned TwinW = (WordW > 32) ? 65 : WordW + 1;

    logic [WordW-1:0] macro_word;
    logic [TwinW-1:0] model_word;

    psc_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(WordW)
    ) u_macro (
        .clk_i  (clk),
        .req_i  (req[s]),
        .we_i   (we[s]),
        .addr_i (addr[s][AddrW-1:0]),
        .wdata_i(wdata[s][WordW-1:0]),
        .rdata_o(macro_word)
    );

    psc_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(TwinW)
    ) u_model (
        .clk_i  (clk),
        .req_i  (req[s]),
        .we_i   (we[s]),
        .addr_i (addr[s][AddrW-1:0]),
        .wdata_i(TwinW'(wdata[s][WordW-1:0])),
        .rdata_o(model_word)
    );

    assign macro_rdata[s] = Width'(macro_word);
    assign model_rdata[s] = Width'(model_word[WordW-1:0]);

    logic unused_model;
    assign unused_model = ^{model_word[TwinW-1:WordW], wdata[s]};
  end

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Compare both branches and the bench's own copy on the cycle after a read
  bit read_pending[Shapes];
  logic [Width-1:0] read_expected[Shapes];
  int unsigned read_address[Shapes];
  logic [Width-1:0] shadow[Shapes][MaxDepth];

  function automatic void expect_word(input string what, input logic [Width-1:0] seen,
                                      input logic [Width-1:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= ErrorPrintLimit) begin
        $error("%s: saw %h, expected %h", what, seen, expected);
      end
    end
  endfunction

  task automatic check_reads();
    for (int unsigned s = 0; s < Shapes; s++) begin
      if (read_pending[s]) begin
        expect_word($sformatf("depth %0d address %0d macro branch", ShapeDepth[s], read_address[s]),
                    macro_rdata[s], read_expected[s]);
        expect_word($sformatf("depth %0d address %0d model branch", ShapeDepth[s], read_address[s]),
                    model_rdata[s], read_expected[s]);
        expect_word($sformatf("depth %0d address %0d branches", ShapeDepth[s], read_address[s]),
                    macro_rdata[s], model_rdata[s]);
      end
    end
  endtask

  // Drive one access into a shape for the next edge
  task automatic drive(input int unsigned s, input bit request, input bit write,
                       input int unsigned address, input logic [Width-1:0] data);
    req[s]   = request;
    we[s]    = write;
    addr[s]  = MaxAddrW'(address);
    wdata[s] = data;
    read_pending[s] = request && !write;
    if (request && write) begin
      shadow[s][address] = data;
    end
    if (request && !write) begin
      read_expected[s] = shadow[s][address];
      read_address[s]  = address;
    end
  endtask

  function automatic logic [Width-1:0] random_word(input int unsigned s);
    logic [Width-1:0] word;
    word = Width'({$urandom(), $urandom()});
    return word & ((Width'(1) << ShapeWidth[s]) - 1'b1);
  endfunction

  // Draw an address that often lies at a bank edge or in the bank of the last access
  function automatic int unsigned random_address(input int unsigned s, input int unsigned last);
    int unsigned depth;
    int unsigned pick;
    int unsigned bank_base;
    int unsigned macro_depth;
    depth = ShapeDepth[s];
    macro_depth = ShapeMacroDepth[s];
    pick = $urandom_range(9);
    if (pick == 0) begin
      bank_base = $urandom_range(depth / macro_depth - 1) * macro_depth;
      return bank_base + $urandom_range(1) * (macro_depth - 1);
    end else if (pick < 4) begin
      bank_base = (last / macro_depth) * macro_depth;
      return bank_base + $urandom_range(macro_depth - 1);
    end
    return $urandom_range(depth - 1);
  endfunction

  // Advance one cycle: inputs change and outputs are sampled away from the rising edge
  task automatic step();
    @(posedge clk);
    @(negedge clk);
    check_reads();
  endtask

  initial begin
    int unsigned last[Shapes];
    int unsigned depth_max;
    bit request;
    bit write;

    checks = 0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("operations=%d", operations)) begin
      operations = 40_000;
    end
    void'($urandom(seed));
`ifndef PSC_ASAP7_MACROS
    $fatal(1, "FAIL: PSC_ASAP7_MACROS is not defined, so no macro is built");
`endif

    for (int unsigned s = 0; s < Shapes; s++) begin
      drive(s, 1'b0, 1'b0, 0, '0);
      last[s] = 0;
    end
    @(negedge clk);

    // Fill every word of every shape
    depth_max = 0;
    for (int unsigned s = 0; s < Shapes; s++) begin
      if (ShapeDepth[s] > depth_max) begin
        depth_max = ShapeDepth[s];
      end
    end
    for (int unsigned a = 0; a < depth_max; a++) begin
      for (int unsigned s = 0; s < Shapes; s++) begin
        drive(s, a < ShapeDepth[s], 1'b1, a % ShapeDepth[s], random_word(s));
      end
      step();
    end
    $display("fill done: %0d words per shape at most", depth_max);

    // Run random reads, writes and idle cycles
    for (int unsigned n = 0; n < operations; n++) begin
      for (int unsigned s = 0; s < Shapes; s++) begin
        request = $urandom_range(9) != 0;
        write   = $urandom_range(2) == 0;
        last[s] = random_address(s, last[s]);
        drive(s, request, write, last[s], random_word(s));
      end
      step();
      if ((n + 1) % 10_000 == 0) begin
        $display("%0d random operations done, %0d checks", n + 1, checks);
      end
    end

    // Read every word back
    for (int unsigned a = 0; a < depth_max; a++) begin
      for (int unsigned s = 0; s < Shapes; s++) begin
        drive(s, a < ShapeDepth[s], 1'b0, a % ShapeDepth[s], '0);
      end
      step();
    end
    for (int unsigned s = 0; s < Shapes; s++) begin
      drive(s, 1'b0, 1'b0, 0, '0);
    end
    step();
    $display("read-back done, %0d checks", checks);

    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
