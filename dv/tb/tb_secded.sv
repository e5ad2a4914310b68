// SECDED encoder and decoder test

module tb_secded;

  localparam int unsigned DataW = 32;
  localparam int unsigned HammingW = 6;
  localparam int unsigned CodeW = DataW + HammingW + 1;
  localparam int unsigned PairWords = 8;

  logic [DataW-1:0] enc_data;
  logic [CodeW-1:0] enc_code;
  logic [CodeW-1:0] dec_code;
  logic [DataW-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;
  logic [1:0] dec_flags;

  int unsigned checks;
  int unsigned errors;
  int unsigned words;

  psc_secded_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  psc_secded_dec u_dec (
      .code_i         (dec_code),
      .data_o         (dec_data),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable)
  );

  assign dec_flags = {dec_corrected, dec_uncorrectable};

  // Reference code: data bits fill the Hamming positions 1 to 38 that are not powers of two
  function automatic logic [CodeW-1:0] reference_encode(input logic [DataW-1:0] data);
    logic [HammingW-1:0] hamming;
    int unsigned next;
    hamming = '0;
    next = 0;
    for (int unsigned position = 1; position < CodeW; position++) begin
      if ($countones(position) != 1) begin
        if (data[next]) begin
          hamming ^= HammingW'(position);
        end
        next++;
      end
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  function automatic void expect_equal(input string what, input logic [63:0] seen,
                                       input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: saw %h, expected %h", what, seen, expected);
    end
  endfunction

  // Check the encoder on one word and the decoder on its clean code
  task automatic check_clean(input logic [DataW-1:0] data);
    logic [CodeW-1:0] code;
    code = reference_encode(data);
    enc_data = data;
    dec_code = code;
    #1;
    expect_equal($sformatf("encode %h", data), 64'(enc_code), 64'(code));
    expect_equal($sformatf("clean data %h", data), 64'(dec_data), 64'(data));
    expect_equal($sformatf("clean flags %h", data), 64'(dec_flags), 64'(2'b00));
  endtask

  // Check that every single flip is corrected
  task automatic check_singles(input logic [DataW-1:0] data);
    logic [CodeW-1:0] code;
    code = reference_encode(data);
    for (int unsigned b = 0; b < CodeW; b++) begin
      dec_code = code ^ (CodeW'(1) << b);
      #1;
      expect_equal($sformatf("single %0d data %h", b, data), 64'(dec_data), 64'(data));
      expect_equal($sformatf("single %0d flags %h", b, data), 64'(dec_flags), 64'(2'b10));
    end
  endtask

  // Check that a double flip is flagged and not corrected
  task automatic check_double(input logic [DataW-1:0] data, input int unsigned first,
                              input int unsigned second);
    dec_code = reference_encode(data) ^ (CodeW'(1) << first) ^ (CodeW'(1) << second);
    #1;
    expect_equal($sformatf("double %0d,%0d flags %h", first, second, data), 64'(dec_flags),
                 64'(2'b01));
  endtask

  initial begin
    logic [DataW-1:0] data;
    int unsigned first;
    int unsigned second;

    checks = 0;
    errors = 0;
    if (!$value$plusargs("words=%d", words)) begin
      words = 2000;
    end

    // Run fixed corner words
    for (int unsigned b = 0; b < DataW; b++) begin
      check_clean(DataW'(1) << b);
      check_singles(DataW'(1) << b);
    end
    check_clean('0);
    check_clean('1);
    check_singles('0);
    check_singles('1);
    $display("corner words done, %0d checks", checks);

    // Run every double flip on a few random words
    for (int unsigned w = 0; w < PairWords; w++) begin
      data = $urandom;
      for (int unsigned i = 0; i < CodeW; i++) begin
        for (int unsigned j = i + 1; j < CodeW; j++) begin
          check_double(data, i, j);
        end
      end
    end
    $display("double flips done, %0d checks", checks);

    // Run random words with one random double flip each
    for (int unsigned w = 0; w < words; w++) begin
      data = $urandom;
      check_clean(data);
      check_singles(data);
      first  = $urandom_range(CodeW - 1);
      second = (first + 1 + $urandom_range(CodeW - 2)) % CodeW;
      check_double(data, first, second);
    end
    $display("%0d random words done, %0d checks", words, checks);

    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
