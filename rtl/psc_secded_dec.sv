// SECDED decoder

module psc_secded_dec
  import psc_secded_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH = DATA_W,
    localparam int unsigned HammingW   = hamming_width(DATA_WIDTH),
    localparam int unsigned CodeW      = DATA_WIDTH + HammingW + 1
) (
    input  logic [     CodeW-1:0] code_i,
    output logic [DATA_WIDTH-1:0] data_o,
    output logic                  corrected_o,
    output logic                  uncorrectable_o
);

  logic [DATA_WIDTH-1:0] data;
  logic [HammingW-1:0] stored;
  logic [HammingW-1:0] syndrome;
  logic overall;
  logic [DATA_WIDTH-1:0] flip;

  assign data = code_i[DATA_WIDTH-1:0];
  assign stored = code_i[DATA_WIDTH+:HammingW];
  assign overall = ^code_i;

  // Recompute checks against the stored ones
  for (genvar k = 0; k < HammingW; k++) begin : g_syndrome
    localparam logic [DATA_W-1:0] FullMask = check_mask(k);
    localparam logic [DATA_WIDTH-1:0] Mask = FullMask[DATA_WIDTH-1:0];
    assign syndrome[k] = (^(data & Mask)) ^ stored[k];
  end

  // Locate a single flipped data bit
  for (genvar i = 0; i < DATA_WIDTH; i++) begin : g_flip
    localparam logic [HammingW-1:0] Position = HammingW'(data_position(i));
    assign flip[i] = overall && (syndrome == Position);
  end

  // An odd overall parity is a single error, unless the syndrome points past the code
  assign data_o = data ^ flip;
  assign corrected_o = overall;
  assign uncorrectable_o = (!overall && (syndrome != '0))
      || (overall && (syndrome > HammingW'(CodeW - 1)));

endmodule
