// Readout front-end model

package psc_frontend_pkg;
  import psc_pkg::*;

  typedef logic [PKT_BITS-1:0] packet_bits_t;
  typedef logic [PKT_PAYLOAD_W-1:0] payload_t;

  localparam int unsigned CrcBytes = (PKT_HEADER_W + PKT_PAYLOAD_W) / 8;

  // Framing of one transmission
  typedef enum int {
    FRAME_NORMAL,
    FRAME_EARLY_LAST,
    FRAME_MISSING_LAST
  } framing_e;

  // Update a reflected CRC-32 with one byte, least significant bit first
  function automatic logic [31:0] crc32_update(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] next;
    next = crc;
    for (int b = 0; b < 8; b++) begin
      if (next[0] ^ data[b]) begin
        next = (next >> 1) ^ CRC32_POLY_REFLECTED;
      end else begin
        next = next >> 1;
      end
    end
    return next;
  endfunction

  // CRC-32 of a byte string
  function automatic logic [31:0] crc32_bytes(input byte unsigned data[$]);
    logic [31:0] crc;
    crc = CRC32_INIT;
    foreach (data[i]) begin
      crc = crc32_update(crc, data[i]);
    end
    return crc ^ CRC32_XOROUT;
  endfunction

  // CRC-32 of packet bytes 0 to 59
  function automatic logic [31:0] crc32_packet(input packet_bits_t bits);
    byte unsigned data[$];
    for (int k = 0; k < CrcBytes; k++) begin
      data.push_back(bits[8*k+:8]);
    end
    return crc32_bytes(data);
  endfunction

  function automatic bit crc_good(input packet_bits_t bits);
    return crc32_packet(bits) == bits[PKT_CRC_LSB+:PKT_CRC_W];
  endfunction

  // Assemble header, payload and CRC
  function automatic packet_bits_t build_packet_bits(
      input logic [3:0] tile, input logic [3:0] kind, input logic replay,
      input logic [PKT_ROUND_W-1:0] round16, input payload_t payload);
    packet_header_t header;
    packet_bits_t   bits;
    header = '0;
    header.tile = tile;
    header.kind = packet_kind_e'(kind);
    header.replay = replay;
    header.round = round16;
    bits = '0;
    bits[PKT_HEADER_W-1:0] = header;
    bits[PKT_HEADER_W+:PKT_PAYLOAD_W] = payload;
    bits[PKT_CRC_LSB+:PKT_CRC_W] = crc32_packet(bits);
    return bits;
  endfunction

  // Random SYNDROME payload of distance d, zero outside the fields of d
  function automatic payload_t random_syndrome_payload(input int unsigned d);
    payload_t payload;
    payload = '0;
    for (int row = 0; row <= int'(d); row++) begin
      for (int h = 0; h <= (int'(d) - 3) / 2; h++) begin
        payload[PAY_STAB_Z_LSB+PKT_STAB_STRIDE*row+h] = 1'($urandom_range(1));
        payload[PAY_STAB_X_LSB+PKT_STAB_STRIDE*row+h] = 1'($urandom_range(1));
      end
    end
    for (int i = 0; i < int'(d); i++) begin
      for (int j = 0; j < int'(d); j++) begin
        payload[PAY_ERASURE_LSB+MAX_DISTANCE*i+j] = ($urandom_range(99) == 0);
      end
    end
    return payload;
  endfunction

  // Random READOUT payload of distance d
  function automatic payload_t random_readout_payload(input int unsigned d);
    payload_t payload;
    payload = '0;
    for (int i = 0; i < int'(d); i++) begin
      for (int j = 0; j < int'(d); j++) begin
        payload[PAY_READOUT_LSB+MAX_DISTANCE*i+j] = 1'($urandom_range(1));
        payload[PAY_READOUT_ERASURE_LSB+MAX_DISTANCE*i+j] = ($urandom_range(99) == 0);
      end
    end
    return payload;
  endfunction

  // Directed faults of one tile-round
  typedef struct {
    bit lose;
    bit corrupt;
    bit duplicate;
    longint delay;
    longint hold;
    bit lose_replays;
  } plan_t;

  // One transmission on the syndrome stream
  class packet_c;
    int unsigned id;
    logic [3:0] tile;
    logic [3:0] kind;
    logic replay;
    round_t round;
    payload_t payload;
    packet_bits_t bits;
    framing_e framing;
    int unsigned beats;
    int unsigned extra_beats;
    bit corrupted;
    bit first_transmission;
    longint release_cycle;
    longint beat_cycle[PKT_BEATS];

    function new(input logic [3:0] tile, input logic [3:0] kind, input logic replay,
                 input round_t round, input payload_t payload);
      this.tile = tile;
      this.kind = kind;
      this.replay = replay;
      this.round = round;
      this.payload = payload;
      this.framing = FRAME_NORMAL;
      this.beats = PKT_BEATS;
      this.extra_beats = 0;
      this.corrupted = 1'b0;
      this.first_transmission = 1'b0;
      foreach (beat_cycle[b]) begin
        beat_cycle[b] = 0;
      end
      this.bits = build_packet_bits(tile, kind, replay, round[PKT_ROUND_W-1:0], payload);
    endfunction

    // Flip one random bit of the packet, CRC field included
    function void corrupt();
      int unsigned position;
      position = $urandom_range(PKT_BITS - 1);
      bits[position] = ~bits[position];
      corrupted = 1'b1;
    endfunction

    function void set_early_last(input int unsigned beats);
      framing = FRAME_EARLY_LAST;
      this.beats = beats;
    endfunction

    // Send four beats without TLAST, then extra beats of which the last has TLAST
    function void set_missing_last(input int unsigned extra);
      framing = FRAME_MISSING_LAST;
      beats = PKT_BEATS;
      extra_beats = extra;
    endfunction

    function int unsigned total_beats();
      return beats + extra_beats;
    endfunction

    function logic [SYN_DATA_W-1:0] beat_data(input int unsigned b);
      if (b < PKT_BEATS) begin
        return bits[SYN_DATA_W*b+:SYN_DATA_W];
      end
      return {$urandom, $urandom, $urandom, $urandom};
    endfunction

    // Test whether beat b may be driven now
    function bit beat_allowed(input int unsigned b, input longint now);
      return b >= PKT_BEATS || beat_cycle[b] <= now;
    endfunction

    function logic beat_last(input int unsigned b);
      return b == total_beats() - 1;
    endfunction

    function string describe();
      return $sformatf(
          "tile %0d kind %0d round %0h%s%s",
          tile,
          kind,
          round,
          replay ? " replay" : "",
          corrupted ? " corrupted" : ""
      );
    endfunction
  endclass

  // Front end: one packet per live tile and round, faults, and the replay service
  class frontend_c;
    // Round period of the front end in chip cycles
    real period_cycles;
    int unsigned jitter_cycles;
    longint start_cycle;

    // Tiles: distance 0 means free
    int unsigned distance[NUM_TILES];
    round_t alloc_round[NUM_TILES];
    bit measure_valid[NUM_TILES];
    round_t measure_round[NUM_TILES];

    // Next patch of a tile, opened after its MEASURE and not yet measured
    bit next_valid[NUM_TILES];
    round_t next_alloc_round[NUM_TILES];

    // Faults of first transmissions, in parts per thousand
    int unsigned corrupt_ppt;
    int unsigned lose_ppt;
    int unsigned duplicate_ppt;
    int unsigned delay_ppt;
    int unsigned delay_min;
    int unsigned delay_max;

    // Replay service
    int unsigned replay_delay_min;
    int unsigned replay_delay_max;
    int unsigned replay_lose_ppt;
    int unsigned replay_corrupt_ppt;

    // Directed faults, and a gap of rounds that are never sent
    plan_t plan[longint];
    bit gap_enable;
    round_t gap_first;
    round_t gap_last;

    // Rounds emitted, from first_round up to next_round - 1
    round_t first_round;
    round_t next_round;
    round_t last_round;
    bit stopped;

    // Outgoing packets, ordered by release cycle
    packet_c outgoing[$];
    int unsigned next_id;

    // First transmissions that have left, and their payloads
    bit sent[longint];
    payload_t history[longint];
    logic [3:0] history_kind[longint];

    // Statistics
    int unsigned requests_seen;
    int unsigned requests_ignored;
    int unsigned requests_lost;
    int unsigned replays_sent;
    int unsigned faults_injected;

    function new();
      period_cycles = 480.0;
      jitter_cycles = 0;
      start_cycle = 0;
      corrupt_ppt = 0;
      lose_ppt = 0;
      duplicate_ppt = 0;
      delay_ppt = 0;
      delay_min = 0;
      delay_max = 0;
      replay_delay_min = 40;
      replay_delay_max = 100;
      replay_lose_ppt = 0;
      replay_corrupt_ppt = 0;
      first_round = '0;
      next_round = '0;
      last_round = '0;
      stopped = 1'b0;
      gap_enable = 1'b0;
      gap_first = '0;
      gap_last = '0;
      next_id = 0;
      requests_seen = 0;
      requests_ignored = 0;
      requests_lost = 0;
      replays_sent = 0;
      faults_injected = 0;
      for (int t = 0; t < NUM_TILES; t++) begin
        distance[t] = 0;
        alloc_round[t] = '0;
        measure_valid[t] = 1'b0;
        measure_round[t] = '0;
        next_valid[t] = 1'b0;
        next_alloc_round[t] = '0;
      end
    endfunction

    static function longint key(input int unsigned tile, input round_t round);
      return (longint'(tile) << ROUND_W) | longint'(round);
    endfunction

    function bit live(input int unsigned tile, input round_t round);
      round_t since_alloc;
      round_t until_measure;
      round_t since_next;
      since_next = round - next_alloc_round[tile];
      if (next_valid[tile] && !since_next[ROUND_W-1]) begin
        return 1'b1;
      end
      if (distance[tile] == 0) begin
        return 1'b0;
      end
      since_alloc = round - alloc_round[tile];
      if (since_alloc[ROUND_W-1]) begin
        return 1'b0;
      end
      if (measure_valid[tile]) begin
        until_measure = measure_round[tile] - round;
        if (until_measure[ROUND_W-1]) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function logic [3:0] kind_of(input int unsigned tile, input round_t round);
      if (measure_valid[tile] && round == measure_round[tile]) begin
        return PKT_READOUT;
      end
      return PKT_SYNDROME;
    endfunction

    // Emission cycle of a round without jitter
    function longint round_cycle(input round_t round);
      return start_cycle + longint'($rtoi(real'(round - first_round) * period_cycles));
    endfunction

    // Queue a packet by release cycle, after packets of the same cycle
    function void enqueue(input packet_c packet);
      int position;
      packet.id = next_id++;
      position  = outgoing.size();
      for (int i = 0; i < outgoing.size(); i++) begin
        if (outgoing[i].release_cycle > packet.release_cycle) begin
          position = i;
          break;
        end
      end
      outgoing.insert(position, packet);
    endfunction

    function packet_c make_first(input int unsigned tile, input round_t round);
      packet_c packet;
      payload_t payload;
      logic [3:0] kind;
      kind = kind_of(tile, round);
      if (kind == PKT_READOUT) begin
        payload = random_readout_payload(distance[tile]);
      end else begin
        payload = random_syndrome_payload(distance[tile]);
      end
      history[key(tile, round)] = payload;
      history_kind[key(tile, round)] = kind;
      packet = new(4'(tile), kind, 1'b0, round, payload);
      return packet;
    endfunction

    function bit in_gap(input round_t round);
      return gap_enable && (round - gap_first) <= (gap_last - gap_first);
    endfunction

    // Emit one round of every live tile with the configured faults
    function void emit_round(input longint now, input round_t round);
      for (int unsigned t = 0; t < NUM_TILES; t++) begin
        packet_c packet;
        plan_t fault;
        int unsigned draw;
        if (!live(t, round) || in_gap(round)) begin
          continue;
        end
        packet = make_first(t, round);
        packet.first_transmission = 1'b1;
        packet.release_cycle = now + longint'($urandom_range(jitter_cycles));

        // Draw a fault unless the plan names one
        fault = '{
            lose: 1'b0,
            corrupt: 1'b0,
            duplicate: 1'b0,
            delay: 0,
            hold: 0,
            lose_replays: 1'b0
        };
        if (plan.exists(key(t, round))) begin
          fault = plan[key(t, round)];
        end else begin
          draw = $urandom_range(999);
          if (draw < lose_ppt) begin
            fault.lose = 1'b1;
          end else if (draw < lose_ppt + corrupt_ppt) begin
            fault.corrupt = 1'b1;
          end else if (draw < lose_ppt + corrupt_ppt + duplicate_ppt) begin
            fault.duplicate = 1'b1;
          end else if (draw < lose_ppt + corrupt_ppt + duplicate_ppt + delay_ppt) begin
            fault.delay = longint'($urandom_range(delay_max, delay_min));
          end
        end
        if (fault.lose || fault.corrupt || fault.duplicate || fault.delay != 0 || fault.hold != 0)
        begin
          faults_injected++;
        end

        // A lost or delayed packet has left the front end, a held one has not
        if (fault.hold == 0) begin
          sent[key(t, round)] = 1'b1;
        end
        if (fault.lose) begin
          continue;
        end
        if (fault.corrupt) begin
          packet.corrupt();
        end
        if (fault.duplicate) begin
          packet_c copy;
          copy = new(packet.tile, packet.kind, 1'b0, round, packet.payload);
          copy.release_cycle = packet.release_cycle + longint'($urandom_range(200));
          enqueue(copy);
        end
        packet.release_cycle += fault.delay + fault.hold;
        enqueue(packet);
      end
    endfunction

    // Emit every round that is due
    function void tick(input longint now);
      while (!stopped && next_round != last_round + 1 && round_cycle(
          next_round
      ) <= now) begin
        emit_round(now, next_round);
        next_round++;
      end
    endfunction

    function bit done();
      return next_round == last_round + 1 && outgoing.size() == 0;
    endfunction

    // Take the next packet that is due
    function packet_c next_packet(input longint now);
      if (outgoing.size() != 0 && outgoing[0].release_cycle <= now) begin
        return outgoing.pop_front();
      end
      return null;
    endfunction

    // Record that a packet has left
    function void packet_left(input packet_c packet);
      if (packet.first_transmission) begin
        sent[key(int'(packet.tile), packet.round)] = 1'b1;
      end
    endfunction

    // Answer one replay request
    function void request(input longint now, input replay_req_t word);
      longint  entry;
      packet_c packet;
      requests_seen++;
      entry = key(int'(word.tile), word.round);
      if (!sent.exists(entry)) begin
        requests_ignored++;
        return;
      end
      if ($urandom_range(
              999
          ) < replay_lose_ppt || (plan.exists(
              entry
          ) && plan[entry].lose_replays)) begin
        requests_lost++;
        return;
      end
      packet = new(4'(word.tile), history_kind[entry], 1'b1, word.round, history[entry]);
      packet.release_cycle = now + longint'($urandom_range(replay_delay_max, replay_delay_min));
      if ($urandom_range(999) < replay_corrupt_ppt) begin
        packet.corrupt();
      end
      replays_sent++;
      enqueue(packet);
    endfunction

    // Forget everything, as after a reset of the block
    function void clear();
      plan.delete();
      gap_enable = 1'b0;
      stopped = 1'b0;
      outgoing.delete();
      sent.delete();
      history.delete();
      history_kind.delete();
    endfunction
  endclass

endpackage
