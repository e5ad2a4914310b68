// Readout front-end model of the top-level bench

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module psc_top_frontend
  import psc_pkg::*;
  import psc_frontend_pkg::crc32_packet;
  import psc_tb_top_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,

    // Syndrome stream
    output logic                  syn_tvalid_o,
    input  logic                  syn_tready_i,
    output logic [SYN_DATA_W-1:0] syn_tdata_o,
    output logic                  syn_tlast_o,

    // Replay request stream
    input  logic                replay_tvalid_i,
    output logic                replay_tready_o,
    input  logic [REPLAY_W-1:0] replay_tdata_i
);

  localparam int unsigned HistoryRounds = 8;
  localparam int unsigned JitterCycles = 15;
  localparam int unsigned TileSpacing = 20;
  localparam int unsigned IdleMax = 3;
  localparam int unsigned ReplayDelayMin = 4;
  localparam int unsigned ReplayDelayMax = 40;
  localparam int unsigned ReplayReadyPermille = 900;

  typedef struct {
    packet_bits_t bits;
    longint release_cycle;
    bit replay;
    bit damaged;
    int unsigned tile;
    round_t round;
  } transmission_t;

  // Scenario and timing
  scenario_c sc;
  bit running;
  longint start_cycle;
  int unsigned next_pkt;
  int unsigned corrupt_permille;
  int unsigned replay_block_until_round;

  // Outgoing transmissions, ordered by release cycle
  transmission_t outgoing[$];
  transmission_t current;
  bit active;
  int unsigned beat;
  longint idle_until;

  // First transmissions kept for replays, the last rounds of each tile
  packet_bits_t history[longint];
  round_t history_rounds[NUM_TILES][$];
  bit in_scenario[longint];

  // Cycle of the last beat of each tile-round's first undamaged transmission
  longint delivered_cycle[longint];

  // Tile-rounds whose first transmission was damaged
  bit damaged_keys[longint];

  // Statistics
  int unsigned packets_sent;
  int unsigned first_sent;
  int unsigned replays_sent;
  int unsigned corrupted;
  int unsigned requests_seen;
  int unsigned requests_ignored;
  int unsigned drop_requests;

  // Forget everything, as the front end must after a reset of the block
  function automatic void flush();
    running = 1'b0;
    outgoing.delete();
    history.delete();
    in_scenario.delete();
    delivered_cycle.delete();
    damaged_keys.delete();
    for (int t = 0; t < NUM_TILES; t++) begin
      history_rounds[t].delete();
    end
    next_pkt = 0;
    packets_sent = 0;
    first_sent = 0;
    replays_sent = 0;
    corrupted = 0;
    requests_seen = 0;
    requests_ignored = 0;
    drop_requests = 0;
  endfunction

  // Start the packets of a scenario, timed from the START write
  function automatic void start(scenario_c scenario, longint start_at, int unsigned permille);
    sc = scenario;
    start_cycle = start_at;
    corrupt_permille = permille;
    if (!$value$plusargs("replay_block_until_round=%d", replay_block_until_round)) begin
      replay_block_until_round = 0;
    end
    next_pkt = 0;
    foreach (sc.pkts[i]) begin
      in_scenario[tile_round_key(sc.pkts[i].tile, sc.pkts[i].round)] = 1'b1;
    end
    running = 1'b1;
  endfunction

  // Queue one packet to go out at once, before everything else
  function automatic void inject(packet_bits_t bits);
    transmission_t item;
    item.bits = bits;
    item.release_cycle = 0;
    item.replay = 1'b0;
    item.damaged = 1'b0;
    item.tile = NUM_TILES;
    item.round = '0;
    outgoing.push_front(item);
  endfunction

  // Cycle of the last beat of a tile-round's packet as the block first took it whole, or -1
  function automatic longint delivered(int unsigned tile, round_t round);
    return delivered_cycle.exists(tile_round_key(tile, round)) ?
        delivered_cycle[tile_round_key(tile, round)] : -1;
  endfunction

  function automatic bit done();
    return !running || (next_pkt == sc.pkts.size() && outgoing.size() == 0 && !active);
  endfunction

  function automatic bit mid_packet();
    return active && beat inside {[1 : PKT_BEATS - 2]};
  endfunction

  function automatic void enqueue(transmission_t item);
    int position;
    position = outgoing.size();
    for (int i = 0; i < outgoing.size(); i++) begin
      if (outgoing[i].release_cycle > item.release_cycle) begin
        position = i;
        break;
      end
    end
    outgoing.insert(position, item);
  endfunction

  // Release every scenario packet whose send cycle has come; a dropped packet never goes out
  function automatic void schedule(longint now);
    transmission_t item;
    longint due;
    while (running && next_pkt < sc.pkts.size()) begin
      due = start_cycle + (longint'(sc.pkts[next_pkt].round) + 1) * RoundCycles +
          longint'(TileSpacing * sc.pkts[next_pkt].tile);
      if (due > now) begin
        break;
      end
      if (sc.drop_keys.exists(tile_round_key(sc.pkts[next_pkt].tile, sc.pkts[next_pkt].round)))
      begin
        next_pkt++;
        continue;
      end
      item.bits = sc.pkts[next_pkt].bits;
      item.release_cycle = due + longint'($urandom_range(JitterCycles));
      item.replay = 1'b0;
      item.damaged = 1'b0;
      item.tile = sc.pkts[next_pkt].tile;
      item.round = sc.pkts[next_pkt].round;
      enqueue(item);
      next_pkt++;
    end
  endfunction

  // Keep a first transmission and flip one bit of it when the scenario marks it, else at the
  // configured rate
  function automatic void first_transmission(ref transmission_t item);
    longint entry;
    int unsigned position;
    entry = tile_round_key(item.tile, item.round);
    history[entry] = item.bits;
    history_rounds[item.tile].push_back(item.round);
    if (history_rounds[item.tile].size() > HistoryRounds) begin
      history.delete(tile_round_key(item.tile, history_rounds[item.tile].pop_front()));
    end
    first_sent++;
    if (sc.corrupt_keys.exists(entry) || sc.corrupt_all_keys.exists(entry) ||
        $urandom_range(999) < corrupt_permille) begin
      position = $urandom_range(PKT_BITS - 1);
      item.bits[position] = ~item.bits[position];
      item.damaged = 1'b1;
      damaged_keys[entry] = 1'b1;
      corrupted++;
    end
  endfunction

  // Flip one bit of a transmission after its CRC has been formed
  function automatic void damage(ref transmission_t item);
    int unsigned position;
    position = $urandom_range(PKT_BITS - 1);
    item.bits[position] = ~item.bits[position];
    item.damaged = 1'b1;
    corrupted++;
  endfunction

  // Answer one replay request
  function automatic void request(longint now, replay_req_t word);
    longint entry;
    transmission_t item;
    packet_header_t header;
    requests_seen++;
    if (word.reserved != '0 || word.tile >= NUM_TILES) begin
      report_c::fail($sformatf("replay request %08h has a bad tile or reserved field", word));
      return;
    end
    entry = tile_round_key(word.tile, word.round);
    if (sc != null && sc.drop_keys.exists(entry)) begin
      drop_requests++;
      return;
    end
    if (!in_scenario.exists(entry)) begin
      report_c::fail($sformatf("replay request for tile %0d round %0d, which the scenario never sends",
                               word.tile, word.round));
      return;
    end
    if (!history.exists(entry)) begin
      requests_ignored++;
      return;
    end
    item.bits = history[entry];
    header = item.bits[PKT_HEADER_W-1:0];
    header.replay = 1'b1;
    item.bits[PKT_HEADER_W-1:0] = header;
    item.bits[PKT_CRC_LSB+:PKT_CRC_W] = crc32_packet(item.bits);
    item.release_cycle = now + longint'($urandom_range(ReplayDelayMax, ReplayDelayMin));
    item.replay = 1'b1;
    item.damaged = 1'b0;
    item.tile = word.tile;
    item.round = word.round;
    if (sc.corrupt_all_keys.exists(entry)) begin
      damage(item);
    end
    replays_sent++;
    enqueue(item);
  endfunction

  initial begin
    running = 1'b0;
    active = 1'b0;
    beat = 0;
    idle_until = 0;
    replay_block_until_round = 0;
    flush();
  end

  // Hold the replay port until a round, so that the requests fill the replay queue
  function automatic bit replay_blocked(longint now);
    return replay_block_until_round != 0 &&
        (!running || now < start_cycle + longint'(replay_block_until_round) * RoundCycles);
  endfunction

  // Replay requests
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_tready_o <= 1'b0;
    end else begin
      if (replay_tvalid_i && replay_tready_o) begin
        request(cycle_i, replay_tdata_i);
      end
      replay_tready_o <= !replay_blocked(cycle_i) && $urandom_range(999) < ReplayReadyPermille;
    end
  end

  // Syndrome stream
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_tvalid_o <= 1'b0;
      syn_tlast_o <= 1'b0;
      active = 1'b0;
      beat = 0;
    end else begin
      // Advance on a taken beat
      if (active && syn_tvalid_o && syn_tready_i) begin
        if (beat == PKT_BEATS - 1) begin
          active = 1'b0;
          packets_sent++;
          if (current.tile < NUM_TILES && !current.damaged &&
              !delivered_cycle.exists(tile_round_key(current.tile, current.round))) begin
            delivered_cycle[tile_round_key(current.tile, current.round)] = cycle_i;
          end
          idle_until = cycle_i + longint'($urandom_range(IdleMax));
        end else begin
          beat++;
        end
      end

      // Start the next packet that is due
      schedule(cycle_i);
      if (!active && cycle_i >= idle_until && outgoing.size() != 0 &&
          outgoing[0].release_cycle <= cycle_i) begin
        current = outgoing.pop_front();
        if (!current.replay && current.tile < NUM_TILES) begin
          first_transmission(current);
        end
        active = 1'b1;
        beat = 0;
      end

      syn_tvalid_o <= active;
      syn_tlast_o <= active && beat == PKT_BEATS - 1;
      if (active) begin
        syn_tdata_o <= current.bits[SYN_DATA_W*beat+:SYN_DATA_W];
      end
    end
  end

endmodule
