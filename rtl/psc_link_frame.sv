// Syndrome beats, framing and CRC

module psc_link_frame
  import psc_pkg::*;
#(
    parameter  int unsigned POOL_ENTRIES = 8,
    localparam int unsigned EntryW       = $clog2(POOL_ENTRIES),
    localparam int unsigned BeatW        = $clog2(PKT_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Syndrome stream
    input  logic                  syn_tvalid_i,
    output logic                  syn_tready_o,
    input  logic [SYN_DATA_W-1:0] syn_tdata_i,
    input  logic                  syn_tlast_i,

    // Timer and registers of each beat's cycle
    input round_t       timer_frame_round_i,
    input logic   [7:0] csr_frame_deadline_i,
    input logic   [3:0] csr_frame_ahead_rounds_i,

    // Header checks full
    input logic check_frame_stall_i,

    // Packet buffers
    output logic              frame_buffer_alloc_o,
    input  logic [EntryW-1:0] buffer_frame_alloc_entry_i,
    input  logic [  EntryW:0] buffer_frame_free_count_i,

    // Beat stage
    output logic                    frame_beat_valid_o,
    output logic                    frame_beat_first_o,
    output logic                    frame_beat_end_o,
    output logic   [     BeatW-1:0] frame_beat_index_o,
    output logic   [    EntryW-1:0] frame_beat_entry_o,
    output logic   [SYN_DATA_W-1:0] frame_beat_data_o,
    output round_t                  frame_beat_round_o,
    output logic   [           7:0] frame_beat_late_o,
    output logic   [           3:0] frame_beat_ahead_o,

    // Packet ends in packet order, taken by the verdict
    output logic              frame_check_end_valid_o,
    output logic              frame_check_end_has_header_o,
    output logic              frame_check_end_good_o,
    output logic [EntryW-1:0] frame_buffer_end_entry_o,
    input  logic              check_frame_end_pop_i
);

  localparam int unsigned EndDepth = 4;
  localparam int unsigned EndAddrW = $clog2(EndDepth);

  // Register after a good packet's data and its own CRC
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;

  // End of a packet, from the CRC pipeline to the verdict
  typedef struct packed {
    logic              has_header;
    logic              good;
    logic [EntryW-1:0] entry;
  } packet_end_t;

  // Intake
  logic init_done_q;
  logic tready_q;
  logic tready_d;
  logic take;
  logic [BeatW-1:0] beat_index_q;
  logic discard_q;
  logic take_beat;
  logic take_first;
  logic take_end;
  logic take_malformed;

  // Beat stage
  logic beat_valid_q;
  logic beat_first_q;
  logic beat_end_q;
  logic beat_malformed_q;
  logic [BeatW-1:0] beat_index_stage_q;
  logic [EntryW-1:0] beat_entry_q;
  logic [SYN_DATA_W-1:0] beat_data_q;
  round_t beat_round_q;
  logic [7:0] beat_late_q;
  logic [3:0] beat_ahead_q;

  // CRC pipeline
  logic crc_valid;
  logic [31:0] crc_value;
  logic end1_valid_q;
  logic end1_malformed_q;
  logic end1_has_header_q;
  logic [EntryW-1:0] end1_entry_q;
  logic end2_valid_q;
  logic end2_malformed_q;
  logic end2_has_header_q;
  logic [EntryW-1:0] end2_entry_q;

  // End queue
  packet_end_t [EndDepth-1:0] end_queue_q;
  logic [EndAddrW-1:0] end_write_q;
  logic [EndAddrW-1:0] end_read_q;
  logic [EndAddrW:0] end_count_q;
  logic end_push;
  logic end_pop;
  packet_end_t end_head;
  packet_end_t end_new;

  // ---------------------------------------------------------------------------
  // Intake and framing
  // ---------------------------------------------------------------------------

  assign take = syn_tvalid_i && tready_q;
  assign take_beat = take && !discard_q;
  assign take_first = take_beat && (beat_index_q == '0);
  assign take_end = take_beat && (syn_tlast_i || (beat_index_q == BeatW'(PKT_BEATS - 1)));
  assign take_malformed = take_beat && (syn_tlast_i != (beat_index_q == BeatW'(PKT_BEATS - 1)));

  // Count beats, and drop up to TLAST after a fourth beat without it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      discard_q <= 1'b0;
    end else if (take) begin
      if (discard_q) begin
        discard_q <= !syn_tlast_i;
      end else if (take_end) begin
        beat_index_q <= '0;
        discard_q <= !syn_tlast_i;
      end else begin
        beat_index_q <= beat_index_q + BeatW'(1);
      end
    end
  end

  // Accept a first beat only with a free buffer, and nothing while a check waits
  always_comb begin
    logic next_discard;
    logic next_first;
    logic [EntryW:0] free_next;
    if (take) begin
      next_discard = discard_q ? !syn_tlast_i : (take_end && !syn_tlast_i);
      next_first   = !next_discard && (discard_q || take_end);
    end else begin
      next_discard = discard_q;
      next_first   = !discard_q && (beat_index_q == '0);
    end
    free_next = buffer_frame_free_count_i - ((EntryW + 1)'(take_first));
    tready_d = init_done_q && !check_frame_stall_i &&
        (end_count_q < (EndAddrW + 1)'(EndDepth - 1)) && (!next_first || (free_next != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      tready_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
      tready_q <= tready_d;
    end
  end

  assign syn_tready_o = tready_q;
  assign frame_buffer_alloc_o = take_first;

  // Register the beat with the timer and registers of its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_end_q <= 1'b0;
      beat_malformed_q <= 1'b0;
    end else begin
      beat_valid_q <= take_beat;
      beat_first_q <= take_first;
      beat_end_q <= take_end;
      beat_malformed_q <= take_malformed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat) begin
      beat_data_q <= syn_tdata_i;
      beat_index_stage_q <= beat_index_q;
      beat_entry_q <= take_first ? buffer_frame_alloc_entry_i : beat_entry_q;
      beat_round_q <= timer_frame_round_i;
      beat_late_q <= (csr_frame_deadline_i == '0) ? 8'd1 : csr_frame_deadline_i;
      beat_ahead_q <= csr_frame_ahead_rounds_i;
    end
  end

  assign frame_beat_valid_o = beat_valid_q;
  assign frame_beat_first_o = beat_first_q;
  assign frame_beat_end_o   = beat_end_q;
  assign frame_beat_index_o = beat_index_stage_q;
  assign frame_beat_entry_o = beat_entry_q;
  assign frame_beat_data_o  = beat_data_q;
  assign frame_beat_round_o = beat_round_q;
  assign frame_beat_late_o  = beat_late_q;
  assign frame_beat_ahead_o = beat_ahead_q;

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------

  psc_crc32 #(
      .DATA_W(SYN_DATA_W)
  ) u_crc32 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_q),
      .beat_first_i(beat_first_q),
      .beat_data_i (beat_data_q),
      .crc_valid_o (crc_valid),
      .crc_o       (crc_value)
  );

  // Carry the packet end alongside the CRC register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end1_valid_q <= 1'b0;
      end2_valid_q <= 1'b0;
    end else begin
      end1_valid_q <= beat_valid_q && beat_end_q;
      end2_valid_q <= end1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_end_q) begin
      end1_malformed_q <= beat_malformed_q;
      end1_has_header_q <= !beat_first_q;
      end1_entry_q <= beat_entry_q;
    end
    if (end1_valid_q) begin
      end2_malformed_q <= end1_malformed_q;
      end2_has_header_q <= end1_has_header_q;
      end2_entry_q <= end1_entry_q;
    end
  end

  // Queue the ends in packet order
  always_comb begin
    end_new.has_header = end2_has_header_q;
    end_new.good = !end2_malformed_q && crc_valid && (crc_value == CrcResidue);
    end_new.entry = end2_entry_q;
  end

  assign end_push = end2_valid_q;
  assign end_head = end_queue_q[end_read_q];
  assign end_pop  = check_frame_end_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_write_q <= '0;
      end_read_q  <= '0;
      end_count_q <= '0;
    end else begin
      if (end_push) begin
        end_write_q <= end_write_q + EndAddrW'(1);
      end
      if (end_pop) begin
        end_read_q <= end_read_q + EndAddrW'(1);
      end
      if (end_push && !end_pop) begin
        end_count_q <= end_count_q + (EndAddrW + 1)'(1);
      end else if (end_pop && !end_push) begin
        end_count_q <= end_count_q - (EndAddrW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_push) begin
      end_queue_q[end_write_q] <= end_new;
    end
  end

  assign frame_check_end_valid_o = (end_count_q != '0);
  assign frame_check_end_has_header_o = end_head.has_header;
  assign frame_check_end_good_o = end_head.good;
  assign frame_buffer_end_entry_o = end_head.entry;

endmodule
