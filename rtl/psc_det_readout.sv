// Readout stabilizer network

module psc_det_readout
  import psc_pkg::*;
(
    input  logic [DATA_QUBITS-1:0]                readout_i,
    output logic [ NUM_GRAPHS-1:0][STAB_BITS-1:0] stab_o
);

  // Fold the readouts of each corner's data qubits
  // Readouts outside the distance must already be zero, so only the fixed 13 x 13 edge clips.
  for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_graph
    for (genvar row = 0; row < MAX_ROWS; row++) begin : g_row
      for (genvar h = 0; h < PKT_STAB_STRIDE; h++) begin : g_hcol
        localparam int Pos = 2 * h + 1 + ((row + g) % 2);
        localparam int CornerRow = (g == 0) ? row : Pos;
        localparam int CornerCol = (g == 0) ? Pos : row;
        logic [3:0] support;

        for (genvar k = 0; k < 4; k++) begin : g_qubit
          localparam int I = CornerRow - 1 + k / 2;
          localparam int J = CornerCol - 1 + k % 2;
          if ((I >= 0) && (I < MAX_DISTANCE) && (J >= 0) && (J < MAX_DISTANCE)) begin : g_in
            assign support[k] = readout_i[I*MAX_DISTANCE+J];
          end else begin : g_out
            assign support[k] = 1'b0;
          end
        end

        assign stab_o[g][row*PKT_STAB_STRIDE+h] = ^support;
      end
    end
  end

endmodule
