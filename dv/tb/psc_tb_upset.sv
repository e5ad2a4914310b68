// SRAM upset injector

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Peeling queue RAM below a decoder; the one place that names its path
`define PSC_TB_PEEL_QUEUE(g) g_peel[g].u_peel.u_queue.u_queue_ram

// Tap of one RAM instance: note every access at the clock edge, flip queued bits between edges
// so that the flip lands after a write of the same edge and before the next read
`define PSC_UPSET_TAP(NAME, RAM, KIND, INDEX) \
  initial begin \
    present[KIND][INDEX] = 1'b1; \
    word_bits[KIND][INDEX] = $bits(RAM.wdata_i); \
    depth[KIND][INDEX] = 1 << $bits(RAM.addr_i); \
  end \
  always @(posedge clk_i) begin \
    if (rst_ni && running && RAM.req_i === 1'b1) begin \
      note_access(KIND, INDEX, RAM.we_i === 1'b1, int'(RAM.addr_i)); \
    end \
  end \
  always @(negedge clk_i) begin : NAME \
    flip_t item; \
    while (rst_ni && running && flips[KIND][INDEX].size() != 0) begin \
      item = flips[KIND][INDEX].pop_front(); \
      RAM.g_model.flip_bit(item.address, item.bit_index); \
    end \
  end

module psc_tb_upset
  import psc_pkg::*;
  import psc_tb_top_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i
);

  localparam int unsigned MaxIndex = 2 * NUM_TILES;
  localparam longint MillionCycles = 1000000;

  typedef struct {
    int unsigned address;
    int unsigned bit_index;
  } flip_t;

  // Instances present in this variant, their word width and depth
  bit present[NUM_UPSET_KINDS][MaxIndex];
  int unsigned word_bits[NUM_UPSET_KINDS][MaxIndex];
  int unsigned depth[NUM_UPSET_KINDS][MaxIndex];
  longint last_write[NUM_UPSET_KINDS][MaxIndex];

  // Upsets of the run, flips waiting for the next falling edge, and upsets live per instance
  upset_t upsets[$];
  flip_t flips[NUM_UPSET_KINDS][MaxIndex][$];
  int live[NUM_UPSET_KINDS][MaxIndex][$];
  int armed[$];

  bit running;
  longint start_cycle;
  int unsigned rate;
  longint next_random;
  int unsigned random_kind;

  // Reads of upset words, by bits flipped, with the cycle of each
  int unsigned single_reads;
  int unsigned double_reads;
  longint single_read_cycles[$];
  longint double_read_cycles[$];

  // Cycle of the last placement of each upset; its flips land at the falling edge after it
  longint placed_cycle[int];

  // Forget every upset, as after a reset of the block
  function automatic void flush();
    running = 1'b0;
    upsets.delete();
    armed.delete();
    for (int k = 0; k < NUM_UPSET_KINDS; k++) begin
      for (int i = 0; i < MaxIndex; i++) begin
        flips[k][i].delete();
        live[k][i].delete();
        last_write[k][i] = -1;
      end
    end
    single_reads = 0;
    double_reads = 0;
    single_read_cycles.delete();
    double_read_cycles.delete();
    placed_cycle.delete();
  endfunction

  // Take an upset in the form kind:index:address:bits:cycle[:mode]; false on a bad field
  function automatic bit add_text(string text);
    upset_t item;
    if (!parse_upset(text, item)) begin
      report_c::fail($sformatf("upset '%s': expected kind:index:address:bits:cycle[:mode]", text));
      return 1'b0;
    end
    return add(item);
  endfunction

  function automatic bit add(upset_t item);
`ifdef PSC_TB_NETLIST
    report_c::fail($sformatf("upset %s: the injector reaches RAMs by their RTL names, which a netlist lacks",
                             upset_text(item)));
    return 1'b0;
`endif
    if (item.kind >= NUM_UPSET_KINDS || item.index >= MaxIndex || !present[item.kind][item.index])
    begin
      report_c::fail($sformatf("upset %s: no such RAM in this variant", upset_text(item)));
      return 1'b0;
    end
    if (item.address >= depth[item.kind][item.index] || item.bits == '0 ||
        (word_bits[item.kind][item.index] < 64 &&
         (item.bits >> word_bits[item.kind][item.index]) != '0)) begin
      report_c::fail($sformatf("upset %s: address or bits outside the %0d x %0d RAM",
                               upset_text(item), depth[item.kind][item.index],
                               word_bits[item.kind][item.index]));
      return 1'b0;
    end
    item.placed = 0;
    item.reads = 0;
    item.first_read = -1;
    item.last_read = -1;
    upsets.push_back(item);
    armed.push_back(upsets.size() - 1);
    return 1'b1;
  endfunction

  // Start the upsets of a run, timed from the START write
  function automatic void start(longint start_at);
    string text;
    string plusarg;
    int unsigned count;
    start_cycle = start_at;
    running = 1'b1;
    count = 0;
    forever begin
      plusarg = count == 0 ? "upset=%s" : $sformatf("upset%0d=%%s", count);
      if (!$value$plusargs(plusarg, text)) begin
        break;
      end
      void'(add_text(text));
      count++;
    end
    if (!$value$plusargs("upset_rate=%d", rate)) begin
      rate = 0;
    end
`ifdef PSC_TB_NETLIST
    if (rate != 0) begin
      report_c::fail("random upsets need the RAMs by their RTL names, which a netlist lacks");
      rate = 0;
    end
`endif
    next_random = start_cycle + (rate == 0 ? 0 : MillionCycles / rate);
    random_kind = 0;
    $display("upsets: %0d armed, %0d random single-bit upsets per million cycles", upsets.size(),
             rate);
  endfunction

  // Queue the flips of upset u on its word
  function automatic void place(int u);
    flip_t item;
    item.address = upsets[u].address;
    for (int b = 0; b < 64; b++) begin
      if (upsets[u].bits[b]) begin
        item.bit_index = b;
        flips[upsets[u].kind][upsets[u].index].push_back(item);
      end
    end
    upsets[u].placed++;
    placed_cycle[u] = cycle_i;
    live[upsets[u].kind][upsets[u].index].push_back(u);
  endfunction

  function automatic int unsigned bits_of(int u);
    return $countones(upsets[u].bits);
  endfunction

  // Count a read of a live upset word; a write ends it, and a sticky upset is placed again
  function automatic void note_access(int kind, int index, bit write, int unsigned address);
    int u;
    if (write) begin
      last_write[kind][index] = longint'(address);
    end
    for (int i = live[kind][index].size() - 1; i >= 0; i--) begin
      u = live[kind][index][i];
      if (upsets[u].address != address) begin
        continue;
      end

      // Keep an upset placed at this edge: its flips land after the write and the read
      if (placed_cycle[u] == cycle_i) begin
        continue;
      end
      if (write) begin
        live[kind][index].delete(i);
        if (upsets[u].mode == UPSET_STICKY && upsets[u].reads == 0) begin
          armed.push_back(u);
        end
        continue;
      end
      upsets[u].reads++;
      if (upsets[u].first_read < 0) begin
        upsets[u].first_read = cycle_i;
      end
      upsets[u].last_read = cycle_i;
      if (bits_of(u) == 1) begin
        single_reads++;
        single_read_cycles.push_back(cycle_i);
      end else if (bits_of(u) == 2) begin
        double_reads++;
        double_read_cycles.push_back(cycle_i);
      end
    end

    // Place the upsets that wait for a read of this word; the read at this edge sees none
    if (!write) begin
      for (int i = armed.size() - 1; i >= 0; i--) begin
        u = armed[i];
        if (upsets[u].kind == kind && upsets[u].index == index && upsets[u].mode == UPSET_READ &&
            upsets[u].address == address && cycle_i >= start_cycle + upsets[u].cycle) begin
          armed.delete(i);
          place(u);
        end
      end
    end

    // Place the upsets that wait for a write of this word
    if (write) begin
      for (int i = armed.size() - 1; i >= 0; i--) begin
        u = armed[i];
        if (upsets[u].kind != kind || upsets[u].index != index ||
            upsets[u].mode inside {UPSET_NOW, UPSET_READ} ||
            cycle_i < start_cycle + upsets[u].cycle) begin
          continue;
        end
        if (upsets[u].mode == UPSET_FIRST) begin
          upsets[u].address = address;
          upsets[u].mode = UPSET_STICKY;
        end
        if (upsets[u].address == address) begin
          armed.delete(i);
          place(u);
        end
      end
    end
  endfunction

  // Reads with one or two bits flipped up to a cycle
  function automatic int unsigned reads_until(int unsigned bits, longint last);
    int unsigned count;
    count = 0;
    if (bits == 1) begin
      foreach (single_read_cycles[i]) begin
        count += single_read_cycles[i] <= last;
      end
    end else begin
      foreach (double_read_cycles[i]) begin
        count += double_read_cycles[i] <= last;
      end
    end
    return count;
  endfunction

  // Test whether a word holds a live upset
  function automatic bit word_live(int kind, int index, int unsigned address);
    for (int i = 0; i < live[kind][index].size(); i++) begin
      if (upsets[live[kind][index][i]].address == address) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Add one random single-bit upset to the word last written of an instance of the next kind
  function automatic void random_upset();
    upset_t item;
    int index;
    int candidates[$];
    for (int attempt = 0; attempt < NUM_UPSET_KINDS; attempt++) begin
      random_kind = (random_kind + 1) % NUM_UPSET_KINDS;
      candidates.delete();
      for (int i = 0; i < MaxIndex; i++) begin
        if (present[random_kind][i] && last_write[random_kind][i] >= 0 &&
            !word_live(random_kind, i, last_write[random_kind][i])) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) begin
        continue;
      end
      index = candidates[$urandom_range(candidates.size() - 1)];
      item.kind = upset_kind_e'(random_kind);
      item.index = index;
      item.address = last_write[random_kind][index];
      item.bits = 64'd1 << $urandom_range(word_bits[random_kind][index] - 1);
      item.cycle = cycle_i - start_cycle;
      item.mode = UPSET_NOW;
      item.random = 1'b1;
      if (add(item)) begin
        armed.delete(armed.size() - 1);
        place(upsets.size() - 1);
      end
      return;
    end
  endfunction

  // Place the upsets whose cycle has come, and the random ones
  always @(posedge clk_i) begin
    int u;
    if (rst_ni && running) begin
      for (int i = armed.size() - 1; i >= 0; i--) begin
        u = armed[i];
        if (upsets[u].mode == UPSET_NOW && cycle_i >= start_cycle + upsets[u].cycle) begin
          armed.delete(i);
          place(u);
        end
      end
      if (rate != 0 && cycle_i >= next_random) begin
        random_upset();
        next_random += MillionCycles / rate;
      end
    end
  end

`ifndef PSC_TB_NETLIST
  // Reach the RAMs by upward references to the block instance named dut beside the injector,
  // so the paths hold in every bench that instantiates the top-level harness
  // Window store banks and the seam store
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_bank
    `PSC_UPSET_TAP(b_bank, dut.u_win_store.g_bank[t].u_bank.u_ram, UPSET_BANK, t)
  end
  if (SURGERY_EN) begin : g_seam_store
    `PSC_UPSET_TAP(b_seam_store, dut.u_win_store.g_seam.u_seam_store.u_ram,
                   UPSET_SEAM_STORE, 0)
  end

  // Node tables, peeling queues, engine work lists, detector words and touched lists of the tile
  // decoders
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_graph
      `PSC_UPSET_TAP(b_node, dut.g_tile[t].u_decoder.u_engine.g_graph[g].u_table,
                     UPSET_NODE, 2 * t + g)
      `PSC_UPSET_TAP(b_peel, dut.g_tile[t].u_decoder.`PSC_TB_PEEL_QUEUE(g), UPSET_PEEL,
                     2 * t + g)
      `PSC_UPSET_TAP(b_queue,
                     dut.g_tile[t].u_decoder.u_engine.g_graph[g].u_graph.u_queue.u_list,
                     UPSET_QUEUE, 2 * t + g)
      `PSC_UPSET_TAP(b_parked,
                     dut.g_tile[t].u_decoder.u_engine.g_graph[g].u_graph.u_parked.u_list,
                     UPSET_PARKED, 2 * t + g)
      `PSC_UPSET_TAP(b_defects,
                     dut.g_tile[t].u_decoder.u_engine.g_graph[g].u_graph.u_defects.u_words,
                     UPSET_DEFECTS, 2 * t + g)
      `PSC_UPSET_TAP(b_touched,
                     dut.g_tile[t].u_decoder.u_engine.g_graph[g].u_graph.u_clear.u_touched,
                     UPSET_TOUCHED, 2 * t + g)
    end
  end

  // The same RAMs of the seam decoders
  if (SURGERY_EN) begin : g_seam
    for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
      for (genvar g = 0; g < NUM_GRAPHS; g++) begin : g_graph
        `PSC_UPSET_TAP(
            b_node,
            dut.g_seam.g_engine[e].u_seam_decoder.u_decoder.u_engine.g_graph[g].u_table,
            UPSET_SEAM_NODE, 2 * e + g)
        `PSC_UPSET_TAP(b_peel,
                       dut.g_seam.g_engine[e].u_seam_decoder.u_decoder.`PSC_TB_PEEL_QUEUE(g),
                       UPSET_SEAM_PEEL, 2 * e + g)
        `PSC_UPSET_TAP(
            b_queue,
            dut.g_seam.g_engine[e].u_seam_decoder.u_decoder.u_engine.g_graph[g].u_graph.u_queue.u_list,
            UPSET_SEAM_QUEUE, 2 * e + g)
        `PSC_UPSET_TAP(
            b_parked,
            dut.g_seam.g_engine[e].u_seam_decoder.u_decoder.u_engine.g_graph[g].u_graph.u_parked.u_list,
            UPSET_SEAM_PARKED, 2 * e + g)
        `PSC_UPSET_TAP(
            b_defects,
            dut.g_seam.g_engine[e].u_seam_decoder.u_decoder.u_engine.g_graph[g].u_graph.u_defects.u_words,
            UPSET_SEAM_DEFECTS, 2 * e + g)
        `PSC_UPSET_TAP(
            b_touched,
            dut.g_seam.g_engine[e].u_seam_decoder.u_decoder.u_engine.g_graph[g].u_graph.u_clear.u_touched,
            UPSET_SEAM_TOUCHED, 2 * e + g)
      end
    end
  end
`endif

  // Print what happened to every upset; a directed one that nothing read fails the run
  function automatic void report();
    int unsigned placed[NUM_UPSET_KINDS];
    int unsigned read[NUM_UPSET_KINDS];
    upset_kind_e kind;
    for (int k = 0; k < NUM_UPSET_KINDS; k++) begin
      placed[k] = 0;
      read[k] = 0;
    end
    foreach (upsets[u]) begin
      if (!upsets[u].random) begin
        $display("upset %s: placed %0d times, read %0d times, first read at cycle %0d, last at %0d",
                 upset_text(upsets[u]), upsets[u].placed, upsets[u].reads, upsets[u].first_read,
                 upsets[u].last_read);
        report_c::check(upsets[u].reads != 0, $sformatf(
                        "upset %s was never read, so the test does not exercise it",
                        upset_text(upsets[u])));
      end
      if (upsets[u].placed != 0) begin
        placed[upsets[u].kind]++;
      end
      if (upsets[u].reads != 0) begin
        read[upsets[u].kind]++;
      end
    end
    for (int k = 0; k < NUM_UPSET_KINDS; k++) begin
      kind = upset_kind_e'(k);
      if (placed[k] != 0) begin
        $display("upsets in %s RAMs: %0d placed, %0d read", kind.name(), placed[k], read[k]);
      end
    end
    $display("upset words read: %0d with one bit flipped, %0d with two", single_reads,
             double_reads);
    if (rate != 0) begin
      for (int k = 0; k < NUM_UPSET_KINDS; k++) begin
        kind = upset_kind_e'(k);
        if (SURGERY_EN || !upset_kind_seam(kind)) begin
          report_c::check(placed[k] != 0, $sformatf("no random upset placed in a %s RAM",
                                                    kind.name()));
        end
      end
    end
  endfunction

  initial begin
    rate = 0;
    flush();
  end

endmodule

`undef PSC_UPSET_TAP
`undef PSC_TB_PEEL_QUEUE
