// Detector row forming

module psc_det_row
  import psc_pkg::*;
(
    // Payload and layout of the round
    input logic [PAY_READOUT_USED-1:0]                build_row_payload_i,
    input logic                                       build_row_readout_i,
    input logic                                       build_row_starting_i,
    input logic [      NUM_GRAPHS-1:0]                build_row_absent_i,
    input logic                                       build_row_blank_i,
    input logic [      NUM_GRAPHS-1:0][STAB_BITS-1:0] build_row_last_good_i,

    // Masks of the distance
    input logic [       MAX_ROWS-1:0] build_row_row_mask_i,
    input logic [PKT_STAB_STRIDE-1:0] build_row_hcol_mask_i,
    input logic [   MAX_DISTANCE-1:0] build_row_qubit_mask_i,

    // Formed row; the seam word is left zero
    output logic [ NUM_GRAPHS-1:0][STAB_BITS-1:0] row_build_stab_o,
    output logic [DATA_QUBITS-1:0]                row_build_erasure_o,
    output logic [DATA_QUBITS-1:0]                row_build_readout_o,
    output logic [  STAB_BITS-1:0]                row_build_stab_mask_o,
    output logic [  ROW_WORDS-1:1][   WORD_W-1:0] row_build_det_word_o
);

  localparam int unsigned ErasureBits = ERASURE_WORDS * WORD_W;

  // Check that the syndrome fields lie within the readout fields' bits
  if (PAY_SEAM_LSB > PAY_READOUT_USED) begin : g_width_check
    $error("syndrome fields overrun the row forming payload");
  end

  logic [DATA_QUBITS-1:0] qubit_mask;
  logic [STAB_BITS-1:0] stab_mask;
  logic [DATA_QUBITS-1:0] readout_masked;
  logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] closing;
  logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] stab;
  logic [DATA_QUBITS-1:0] erasure;

  // Expand the qubit and stabilizer masks
  always_comb begin
    for (int i = 0; i < MAX_DISTANCE; i++) begin
      for (int j = 0; j < MAX_DISTANCE; j++) begin
        qubit_mask[i*MAX_DISTANCE+j] = build_row_qubit_mask_i[i] && build_row_qubit_mask_i[j];
      end
    end
    for (int row = 0; row < MAX_ROWS; row++) begin
      for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
        stab_mask[row*PKT_STAB_STRIDE+h] = build_row_row_mask_i[row] && build_row_hcol_mask_i[h];
      end
    end
  end

  // Close the stabilizers with the data readouts
  assign readout_masked = build_row_payload_i[PAY_READOUT_LSB+:DATA_QUBITS] & qubit_mask;

  psc_det_readout u_readout (
      .readout_i(readout_masked),
      .stab_o   (closing)
  );

  // Select the stabilizer source
  always_comb begin
    if (build_row_readout_i) begin
      stab = closing;
      erasure = build_row_payload_i[PAY_READOUT_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
    end else begin
      stab = build_row_payload_i[PAY_STAB_Z_LSB+:NUM_GRAPHS*STAB_BITS];
      erasure = build_row_payload_i[PAY_ERASURE_LSB+:DATA_QUBITS] & qubit_mask;
    end
  end

  // Compare with the last good row and place the row words
  always_comb begin
    logic [NUM_GRAPHS-1:0][STAB_BITS-1:0] det;
    logic [ErasureBits-1:0] erasure_field;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      det[g] = stab[g] & stab_mask;
      if (!build_row_starting_i) begin
        det[g] = det[g] ^ (build_row_last_good_i[g] & stab_mask);
      end
      if (build_row_absent_i[g] || build_row_blank_i) begin
        det[g] = '0;
      end
    end
    erasure_field = ErasureBits'(erasure);
    if (build_row_blank_i) begin
      erasure_field = '0;
    end
    row_build_det_word_o = '0;
    for (int g = 0; g < NUM_GRAPHS; g++) begin
      for (int row = 0; row < MAX_ROWS; row++) begin
        for (int h = 0; h < PKT_STAB_STRIDE; h++) begin
          row_build_det_word_o[ROW_WORD_DET_Z+DET_WORDS*g+row/4][DET_STRIDE*(row%4)+h] =
              det[g][row*PKT_STAB_STRIDE+h];
        end
      end
    end
    for (int w = 0; w < ERASURE_WORDS; w++) begin
      row_build_det_word_o[ROW_WORD_ERASURE+w] = erasure_field[w*WORD_W+:WORD_W];
    end
  end

  assign row_build_stab_o = stab;
  assign row_build_erasure_o = erasure;
  assign row_build_readout_o = readout_masked;
  assign row_build_stab_mask_o = stab_mask;

endmodule
