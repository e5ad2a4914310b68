// Touched list, upset words, clear pass, sweep and scrubber

module psc_uf_clear
  import psc_pkg::*;
  import psc_uf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A new decode empties the list
    input logic job_clear_i,

    // Words written for the first time in this decode
    input logic       touch_valid_i,
    input node_addr_t touch_addr_i,

    // Reads that needed a correction or found an uncorrectable word
    input logic       upset_valid_i,
    input node_addr_t upset_addr_i,

    // Layers whose words take no entry, stable during a decode
    input logic [MAX_LAYERS-1:0] full_layers_i,

    // Start the clear pass at the end of a decode or after a stop
    input phase_e phase_i,
    input logic   clear_start_i,
    input logic   restart_start_i,

    // Clean-word writes into the node table, and scrub reads of the same address
    output logic       write_valid_o,
    output logic       read_valid_o,
    output node_addr_t write_addr_o,
    output logic       done_o,
    output logic       overflow_o,
    output logic       scrub_busy_o,

    // Touched-list words read with a correction or found uncorrectable
    output logic ecc_corrected_o,
    output logic ecc_uncorrectable_o
);

  localparam int unsigned LayerWordW = ROW_W + HCOL_W;
  localparam int unsigned UpsetDepth = 4;
  localparam int unsigned UpsetCountW = $clog2(UpsetDepth + 1);

  logic [TOUCHED_ADDR_W:0] count_q;
  logic overflow_q;
  logic [MAX_LAYERS-1:0] full_layers_q;
  logic [MAX_LAYERS-1:0] layers_hit_q;
  logic [MAX_LAYERS-1:0] layers_left_q;
  logic [LayerWordW-1:0] layer_word_q;
  logic [LAYER_W-1:0] layer_next;
  logic layer_write;
  logic list_done;
  logic layers_done;
  logic [LAYER_W-1:0] touch_layer;
  logic [NODE_ADDR_W:0] index_q;
  logic read_q;
  logic write_q;
  logic sweep_q;
  logic sweep_mode;
  logic list_write;
  logic list_read;
  logic [TOUCHED_ENTRY_W-1:0] list_low_q;
  logic list_word_read;
  logic [TOUCHED_WORD_ADDR_W-1:0] list_word_addr;
  logic [TOUCHED_DATA_W-1:0] list_wdata;
  logic [TOUCHED_CODE_W-1:0] list_wcode;
  logic [TOUCHED_CODE_W-1:0] list_rcode;
  logic [TOUCHED_DATA_W-1:0] list_rdata;
  logic list_corrected;
  logic list_uncorrectable;
  logic list_word_arrives;
  logic list_read_high_q;
  logic list_write_high_q;
  logic [TOUCHED_DATA_W-1:0] list_pair_q;
  logic list_pair_bad_q;
  logic [TOUCHED_ENTRY_W-1:0] list_entry;
  logic list_bad;
  logic sweep_next;

  node_addr_t [UpsetDepth-1:0] upset_q;
  logic [UpsetCountW-1:0] upset_count_q;
  logic [UpsetCountW-1:0] upset_index_q;
  logic upset_overflow_q;
  logic upset_known;
  logic upset_add;
  logic upset_lost;
  logic upset_write;

  logic pass_write;
  node_addr_t pass_addr;
  logic pass_write_q;
  node_addr_t pass_addr_q;
  logic pass_phase;

  logic [TABLE_SCRUB_W-1:0] scrub_timer_q;
  logic [2:0] scrub_step_q;
  node_addr_t scrub_addr_q;
  logic scrub_start;
  logic scrub_fix;

  // Append until the list is full; past that the clear pass sweeps the whole table. A word of a
  // layer that the pass sweeps whole needs no entry.
  assign touch_layer = touch_addr_i[NODE_ADDR_W-1-:LAYER_W];
  assign list_write = touch_valid_i && !overflow_q && !full_layers_q[touch_layer]
      && (count_q != (TOUCHED_ADDR_W + 1)'(TOUCHED_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (job_clear_i) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (touch_valid_i && !full_layers_q[touch_layer]) begin
      if (list_write) begin
        count_q <= count_q + 1'b1;
      end else begin
        overflow_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_layers_q <= '0;
    end else begin
      full_layers_q <= full_layers_i;
    end
  end

  // Sweep only the whole layers that took a word without an entry, so that a decode stopped
  // before growth sweeps none
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers_hit_q <= '0;
    end else if (job_clear_i) begin
      layers_hit_q <= '0;
    end else if (touch_valid_i && full_layers_q[touch_layer]) begin
      layers_hit_q[touch_layer] <= 1'b1;
    end
  end

  // Note each word that a read found upset, once. An uncorrectable word stays so until it is
  // written, and a flush may drop the write-back of a corrected one, so the clear pass rewrites
  // them all, touched or not.
  always_comb begin
    upset_known = 1'b0;
    for (int unsigned i = 0; i < UpsetDepth; i++) begin
      if ((UpsetCountW'(i) < upset_count_q) && (upset_q[i] == upset_addr_i)) begin
        upset_known = 1'b1;
      end
    end
  end

  assign upset_add = upset_valid_i && !upset_known
      && (upset_count_q != UpsetCountW'(UpsetDepth));
  assign upset_lost = upset_valid_i && !upset_known
      && (upset_count_q == UpsetCountW'(UpsetDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_count_q <= '0;
      upset_overflow_q <= 1'b0;
    end else if (job_clear_i) begin
      upset_count_q <= '0;
      upset_overflow_q <= 1'b0;
    end else if (upset_add) begin
      upset_count_q <= upset_count_q + 1'b1;
    end else if (upset_lost) begin
      upset_overflow_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upset_add) begin
      upset_q[upset_count_q[UpsetCountW-2:0]] <= upset_addr_i;
    end
  end

  // Two entries share a RAM word under one SECDED code. Every append writes the word of its
  // entry, an odd entry with the even one before it from a register, so the RAM holds the whole
  // list at any time. The clear pass reads a word for each even entry.
  assign list_wdata = count_q[0] ? {touch_addr_i, list_low_q} : {TOUCHED_ENTRY_W'(0), touch_addr_i};
  assign list_word_read = list_read && !index_q[0];
  assign list_word_addr = list_write ? TOUCHED_WORD_ADDR_W'(count_q[TOUCHED_ADDR_W:1])
      : TOUCHED_WORD_ADDR_W'(index_q[NODE_ADDR_W:1]);

  always_ff @(posedge clk_i) begin
    if (list_write && !count_q[0]) begin
      list_low_q <= touch_addr_i;
    end
  end

  psc_secded_enc #(
      .DATA_WIDTH(TOUCHED_DATA_W)
  ) u_encode (
      .data_i(list_wdata),
      .code_o(list_wcode)
  );

  psc_ram_sp #(
      .DEPTH(TOUCHED_WORDS),
      .WIDTH(TOUCHED_CODE_W)
  ) u_touched (
      .clk_i  (clk_i),
      .req_i  (list_write || list_word_read),
      .we_i   (list_write),
      .addr_i (list_word_addr),
      .wdata_i(list_wcode),
      .rdata_o(list_rcode)
  );

  psc_secded_dec #(
      .DATA_WIDTH(TOUCHED_DATA_W)
  ) u_decode (
      .code_i         (list_rcode),
      .data_o         (list_rdata),
      .corrected_o    (list_corrected),
      .uncorrectable_o(list_uncorrectable)
  );

  // Register the decoded pair, so that the decoder stays off the node-table address. The even
  // entry is written in the cycle after its word arrives, the odd one in the cycle after that.
  assign list_word_arrives = read_q && !list_read_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_read_high_q  <= 1'b0;
      list_write_high_q <= 1'b0;
    end else begin
      list_read_high_q  <= list_read && index_q[0];
      list_write_high_q <= list_read_high_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_word_arrives) begin
      list_pair_q <= list_rdata;
      list_pair_bad_q <= list_uncorrectable;
    end
  end

  assign list_entry = list_write_high_q ? list_pair_q[TOUCHED_DATA_W-1-:TOUCHED_ENTRY_W]
      : list_pair_q[TOUCHED_ENTRY_W-1:0];

  // An uncorrectable pair could name any word, so the pass falls back to the sweep
  assign list_bad = (phase_i == PH_CLEAR) && !sweep_q && write_q && list_pair_bad_q;

  // Report every word that the pass reads
  assign ecc_corrected_o = list_word_arrives && list_corrected && !list_uncorrectable;
  assign ecc_uncorrectable_o = list_word_arrives && list_uncorrectable;

  // Sweep the whole table when the list overflowed, and after a stop also when an upset word went
  // unnoted. A corrected word beyond the notes at the end of a decode is still written back.
  assign sweep_next = overflow_q || (restart_start_i && (upset_overflow_q || upset_lost));

  // Read the list one entry a cycle and write the clean word one cycle later, then sweep the
  // whole layers lowest first, then rewrite the upset words. No read follows the start of the
  // pass, so the last upset note is in place before the pass reaches the notes.
  assign sweep_mode = (phase_i == PH_SWEEP) || ((phase_i == PH_CLEAR) && sweep_q);
  assign list_read  = (phase_i == PH_CLEAR) && !sweep_q && (index_q < (NODE_ADDR_W + 1)'(count_q));
  assign list_done = (phase_i == PH_CLEAR) && !sweep_q && !list_read && !read_q && !write_q;
  assign layer_write = list_done && (layers_left_q != '0);
  assign layers_done = list_done && (layers_left_q == '0);
  assign upset_write = layers_done && (upset_index_q != upset_count_q);

  always_comb begin
    layer_next = '0;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (layers_left_q[l]) begin
        layer_next = LAYER_W'(l);
      end
    end
  end

  always_comb begin
    pass_write = 1'b0;
    pass_addr  = index_q[NODE_ADDR_W-1:0];
    if (sweep_mode) begin
      pass_write = !index_q[NODE_ADDR_W];
    end else if (layer_write) begin
      pass_write = 1'b1;
      pass_addr  = {layer_next, layer_word_q};
    end else if (upset_write) begin
      pass_write = 1'b1;
      pass_addr  = upset_q[upset_index_q[UpsetCountW-2:0]];
    end else if (phase_i == PH_CLEAR) begin
      pass_write = write_q && !list_bad;
      pass_addr  = list_entry;
    end
  end

  // Register the pass's writes, so that the table port's address mux starts from a flop. Every
  // write leaves a cycle late, the last one in the cycle of done_o, while the phase still holds.
  // A stop drops the write in flight, since the pass after the restart writes the word again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_write_q <= 1'b0;
    end else begin
      pass_write_q <= pass_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_write) begin
      pass_addr_q <= pass_addr;
    end
  end

  // Merge the pass's writes with the scrubber's
  assign pass_phase = (phase_i == PH_CLEAR) || (phase_i == PH_SWEEP);
  assign write_valid_o = (pass_write_q && pass_phase) || ((phase_i == PH_IDLE) && scrub_fix);
  assign write_addr_o = pass_write_q ? pass_addr_q : scrub_addr_q;

  assign done_o = sweep_mode ? index_q[NODE_ADDR_W] : (layers_done && !upset_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers_left_q <= '0;
      layer_word_q  <= '0;
      upset_index_q <= '0;
    end else if (clear_start_i || restart_start_i) begin
      layers_left_q <= sweep_next ? '0 : layers_hit_q;
      layer_word_q  <= '0;
      upset_index_q <= '0;
    end else if (upset_write) begin
      upset_index_q <= upset_index_q + 1'b1;
    end else if (layer_write) begin
      layer_word_q <= layer_word_q + 1'b1;
      if (layer_word_q == '1) begin
        layers_left_q[layer_next] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      sweep_q <= 1'b0;
    end else if (clear_start_i || restart_start_i) begin
      index_q <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      sweep_q <= sweep_next;
    end else if (list_bad) begin
      index_q <= '0;
      read_q  <= 1'b0;
      write_q <= 1'b0;
      sweep_q <= 1'b1;
    end else begin
      read_q  <= list_read;
      write_q <= read_q;
      if (sweep_mode ? pass_write : list_read) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign overflow_o = overflow_q;

  // Scrubber: between decodes read one word every TABLE_SCRUB_INTERVAL idle cycles; a job taken
  // at the timer's wrap skips that turn. The read's ECC event arrives two cycles later. An idle
  // table holds only clean words, so an upset word, corrected or not, is rewritten as the clean
  // word in that cycle, which also cancels the pipe's own write-back. The graph is not ready from
  // the read to the rewrite, so a job waits at most three cycles. A stop in between leaves the word
  // to its upset note.
  assign scrub_start = (phase_i == PH_IDLE) && !job_clear_i && (scrub_step_q == '0)
      && (scrub_timer_q == '1);
  assign read_valid_o = scrub_step_q[0] && (phase_i == PH_IDLE);
  assign scrub_fix = scrub_step_q[2] && upset_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_timer_q <= '0;
      scrub_step_q  <= '0;
      scrub_addr_q  <= '0;
    end else begin
      scrub_step_q <= {scrub_step_q[1], read_valid_o, scrub_start};
      if (phase_i == PH_IDLE) begin
        scrub_timer_q <= scrub_timer_q + 1'b1;
      end
      if (scrub_step_q[2]) begin
        scrub_addr_q <= scrub_addr_q + 1'b1;
      end
    end
  end

  assign scrub_busy_o = scrub_step_q != '0;

endmodule
