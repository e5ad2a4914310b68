// SECDED (39,32) decoder

module psc_secded_dec
  import psc_secded_pkg::*;
(
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  logic [DATA_W-1:0] data;
  logic [HAMMING_W-1:0] stored;
  logic [HAMMING_W-1:0] syndrome;
  logic overall;
  logic [DATA_W-1:0] flip;

  assign data = code_i[DATA_W-1:0];
  assign stored = code_i[DATA_W+:HAMMING_W];
  assign overall = ^code_i;

  // Recompute checks against the stored ones
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_syndrome
    localparam logic [DATA_W-1:0] Mask = check_mask(k);
    assign syndrome[k] = (^(data & Mask)) ^ stored[k];
  end

  // Locate a single flipped data bit
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [HAMMING_W-1:0] Position = HAMMING_W'(data_position(i));
    assign flip[i] = overall && (syndrome == Position);
  end

  // An odd overall parity is a single error, unless the syndrome points past the code
  assign data_o = data ^ flip;
  assign corrected_o = overall;
  assign uncorrectable_o = (!overall && (syndrome != '0))
      || (overall && (syndrome > HAMMING_W'(CODE_W - 1)));

endmodule
