// CRC-32 over wide beats

module psc_crc32
  import psc_pkg::*;
#(
    parameter int unsigned DATA_W = SYN_DATA_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat in, byte 0 in bits 7:0, least significant bit first
    input logic              beat_valid_i,
    input logic              beat_first_i,
    input logic [DATA_W-1:0] beat_data_i,

    // Register after the beat, two cycles later
    output logic        crc_valid_o,
    output logic [31:0] crc_o
);

  localparam int unsigned CrcW = 32;

  typedef logic [CrcW-1:0][DATA_W-1:0] data_rows_t;
  typedef logic [CrcW-1:0][CrcW-1:0] state_rows_t;

  // Shift bits through the register one at a time, for the tables only
  function automatic logic [CrcW-1:0] serial_update(logic [CrcW-1:0] state,
                                                    logic [DATA_W-1:0] data);
    logic [CrcW-1:0] crc;
    crc = state;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (crc[0] ^ data[i]) begin
        crc = (crc >> 1) ^ CRC32_POLY_REFLECTED;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  // Row o lists the data bits that feed bit o
  function automatic data_rows_t build_data_rows();
    data_rows_t rows;
    logic [CrcW-1:0] column;
    rows = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      column = serial_update('0, DATA_W'(1) << i);
      for (int unsigned o = 0; o < CrcW; o++) begin
        rows[o][i] = column[o];
      end
    end
    return rows;
  endfunction

  // Row o lists the register bits that feed bit o
  function automatic state_rows_t build_state_rows();
    state_rows_t rows;
    logic [CrcW-1:0] column;
    rows = '0;
    for (int unsigned j = 0; j < CrcW; j++) begin
      column = serial_update(32'd1 << j, '0);
      for (int unsigned o = 0; o < CrcW; o++) begin
        rows[o][j] = column[o];
      end
    end
    return rows;
  endfunction

  localparam data_rows_t DataRows = build_data_rows();
  localparam state_rows_t StateRows = build_state_rows();
  localparam logic [CrcW-1:0] InitTerm = serial_update(CRC32_INIT, '0);

  logic [CrcW-1:0] data_term_d;
  logic [CrcW-1:0] data_term_q;
  logic data_valid_q;
  logic data_first_q;
  logic [CrcW-1:0] state_term;
  logic [CrcW-1:0] crc_d;
  logic [CrcW-1:0] crc_q;
  logic crc_valid_q;

  // Fold the data of a beat
  for (genvar o = 0; o < CrcW; o++) begin : g_data_term
    assign data_term_d[o] = ^(beat_data_i & DataRows[o]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_first_q <= 1'b0;
    end else begin
      data_valid_q <= beat_valid_i;
      data_first_q <= beat_first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      data_term_q <= data_term_d;
    end
  end

  // Advance the register, from the initial value on a first beat
  for (genvar o = 0; o < CrcW; o++) begin : g_state_term
    assign state_term[o] = ^(crc_q & StateRows[o]);
  end

  assign crc_d = (data_first_q ? InitTerm : state_term) ^ data_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC32_INIT;
      crc_valid_q <= 1'b0;
    end else begin
      crc_valid_q <= data_valid_q;
      if (data_valid_q) begin
        crc_q <= crc_d;
      end
    end
  end

  assign crc_valid_o = crc_valid_q;
  assign crc_o = crc_q;

endmodule
