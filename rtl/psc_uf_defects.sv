// Detector words and defect stream

module psc_uf_defects
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Detector words of one graph, carry applied
    input logic                   write_valid_i,
    input logic [DET_INDEX_W-1:0] write_index_i,
    input logic [     WORD_W-1:0] write_data_i,

    // Ascending defect stream, closed by one end beat
    input  logic       start_i,
    output logic       stream_valid_o,
    input  logic       stream_ready_i,
    output node_addr_t stream_node_o,
    output logic       stream_end_o,

    // Reads that needed a correction or found an uncorrectable word
    output logic ecc_corrected_o,
    output logic ecc_uncorrectable_o
);

  typedef enum logic [2:0] {
    STREAM_IDLE,
    STREAM_SELECT,
    STREAM_LOAD,
    STREAM_EMIT,
    STREAM_END
  } stream_state_e;

  localparam int unsigned ScanGroupW = 8;
  localparam int unsigned ScanGroups = DET_ENTRIES / ScanGroupW;
  localparam int unsigned ScanBitW = $clog2(ScanGroupW);
  localparam int unsigned ScanGroupIndexW = DET_INDEX_W - ScanBitW;

  stream_state_e state_q;
  logic [DET_ENTRIES-1:0] nonzero_q;
  logic [DET_ENTRIES-1:0] remaining_q;
  logic [DET_INDEX_W-1:0] index_q;
  logic [WORD_W-1:0] word_q;
  logic [DET_ENTRIES-1:0] scan_d;
  logic [ScanGroups-1:0] scan_group_any;
  logic [ScanGroups-1:0][ScanBitW-1:0] scan_group_first;
  logic [ScanGroupIndexW-1:0] scan_group;
  logic [DET_INDEX_W-1:0] next_index_d;
  logic [DET_INDEX_W-1:0] next_index_q;
  logic [$clog2(WORD_W)-1:0] next_bit;
  logic [DET_CODE_W-1:0] write_code;
  logic [DET_CODE_W-1:0] read_code;
  logic [WORD_W-1:0] read_data;
  logic read_corrected;
  logic read_uncorrectable;
  logic read_select;
  logic beat_taken;

  // Words left after this cycle. A clear is left out: the stream is idle after it, and an idle
  // stream scans the nonzero words.
  always_comb begin
    scan_d = remaining_q;
    if (state_q == STREAM_IDLE) begin
      scan_d = nonzero_q;
    end else if (state_q == STREAM_SELECT) begin
      scan_d[next_index_q] = 1'b0;
    end
  end

  // Find the next nonzero word a cycle ahead, so that the word read starts at a register. The
  // search runs in groups of eight, which keeps it a tree rather than one chain over 128 words.
  always_comb begin
    for (int g = 0; g < ScanGroups; g++) begin
      scan_group_any[g] = (scan_d[g*ScanGroupW+:ScanGroupW] != '0);
      scan_group_first[g] = '0;
      for (int b = ScanGroupW - 1; b >= 0; b--) begin
        if (scan_d[g*ScanGroupW+b]) begin
          scan_group_first[g] = ScanBitW'(b);
        end
      end
    end
    scan_group = '0;
    for (int g = ScanGroups - 1; g >= 0; g--) begin
      if (scan_group_any[g]) begin
        scan_group = ScanGroupIndexW'(g);
      end
    end
  end

  assign next_index_d = {scan_group, scan_group_first[scan_group]};

  // Find the next set bit
  always_comb begin
    next_bit = '0;
    for (int b = WORD_W - 1; b >= 0; b--) begin
      if (word_q[b]) begin
        next_bit = $clog2(WORD_W)'(b);
      end
    end
  end

  assign read_select = (state_q == STREAM_SELECT) && (remaining_q != '0);

  // Store each word with its check bits
  psc_secded_enc u_encode (
      .data_i(write_data_i),
      .code_o(write_code)
  );

  psc_ram_sp #(
      .DEPTH(DET_ENTRIES),
      .WIDTH(DET_CODE_W)
  ) u_words (
      .clk_i  (clk_i),
      .req_i  (write_valid_i || read_select),
      .we_i   (write_valid_i),
      .addr_i (write_valid_i ? write_index_i : next_index_q),
      .wdata_i(write_code),
      .rdata_o(read_code)
  );

  psc_secded_dec u_decode (
      .code_i         (read_code),
      .data_o         (read_data),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  assign beat_taken = stream_valid_o && stream_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STREAM_IDLE;
      nonzero_q <= '0;
      remaining_q <= '0;
      next_index_q <= '0;
      index_q <= '0;
      word_q <= '0;
    end else if (clear_i) begin
      state_q <= STREAM_IDLE;
      nonzero_q <= '0;
      remaining_q <= '0;
    end else begin
      next_index_q <= next_index_d;
      if (write_valid_i) begin
        nonzero_q[write_index_i] <= (write_data_i != '0);
      end
      case (state_q)
        STREAM_IDLE: begin
          if (start_i) begin
            remaining_q <= nonzero_q;
            state_q <= STREAM_SELECT;
          end
        end
        STREAM_SELECT: begin
          if (remaining_q == '0) begin
            state_q <= STREAM_END;
          end else begin
            remaining_q[next_index_q] <= 1'b0;
            index_q <= next_index_q;
            state_q <= STREAM_LOAD;
          end
        end
        // Skip an uncorrectable word: the decode stops on it, and its bits could be zero
        STREAM_LOAD: begin
          word_q  <= read_data;
          state_q <= read_uncorrectable ? STREAM_SELECT : STREAM_EMIT;
        end
        STREAM_EMIT: begin
          if (beat_taken) begin
            word_q[next_bit] <= 1'b0;
            if ((word_q & (word_q - 1'b1)) == '0) begin
              state_q <= STREAM_SELECT;
            end
          end
        end
        STREAM_END: begin
          if (beat_taken) begin
            state_q <= STREAM_IDLE;
          end
        end
        default: state_q <= STREAM_IDLE;
      endcase
    end
  end

  // Word k of a layer holds plaquette rows 4k to 4k+3, one byte each
  assign stream_valid_o = (state_q == STREAM_EMIT) || (state_q == STREAM_END);
  assign stream_end_o   = (state_q == STREAM_END);
  assign stream_node_o  = {index_q[DET_INDEX_W-1:2], index_q[1:0], next_bit[4:3], next_bit[2:0]};

  // Report every read, also one that a stop or a clear makes moot. A corrected word is not
  // written back, because the next window writes it again.
  assign ecc_corrected_o = (state_q == STREAM_LOAD) && read_corrected && !read_uncorrectable;
  assign ecc_uncorrectable_o = (state_q == STREAM_LOAD) && read_uncorrectable;

endmodule
