// SECDED encoder

module psc_secded_enc
  import psc_secded_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH = DATA_W,
    localparam int unsigned HammingW   = hamming_width(DATA_WIDTH),
    localparam int unsigned CodeW      = DATA_WIDTH + HammingW + 1
) (
    input  logic [DATA_WIDTH-1:0] data_i,
    output logic [     CodeW-1:0] code_o
);

  logic [HammingW-1:0] hamming;

  // Compute Hamming checks
  for (genvar k = 0; k < HammingW; k++) begin : g_check
    localparam logic [DATA_W-1:0] FullMask = check_mask(k);
    localparam logic [DATA_WIDTH-1:0] Mask = FullMask[DATA_WIDTH-1:0];
    assign hamming[k] = ^(data_i & Mask);
  end

  // Append overall parity
  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
