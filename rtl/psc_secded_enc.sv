// SECDED (39,32) encoder

module psc_secded_enc
  import psc_secded_pkg::*;
(
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  logic [HAMMING_W-1:0] hamming;

  // Compute Hamming checks
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_check
    localparam logic [DATA_W-1:0] Mask = check_mask(k);
    assign hamming[k] = ^(data_i & Mask);
  end

  // Append overall parity
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
