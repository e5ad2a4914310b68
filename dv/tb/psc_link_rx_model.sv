// Link receiver reference model

package psc_link_rx_model_pkg;
  import psc_pkg::*;
  import psc_frontend_pkg::*;

  typedef enum int {
    VERDICT_NONE,
    VERDICT_GOOD,
    VERDICT_CRC,
    VERDICT_STRAY,
    VERDICT_DUPLICATE,
    VERDICT_LATE
  } verdict_e;

  typedef enum int {
    SLOT_EMPTY,
    SLOT_FILLING,
    SLOT_VALID,
    SLOT_ERASED
  } slot_state_e;

  typedef enum int {
    ITEM_REQUEST,
    ITEM_ERASE
  } item_kind_e;

  // Verdict pulses come in cycle e + 4, sampled at the edge after it
  localparam longint VerdictDelay = 5;

  // Cycles before a boundary in which a packet of the round makes its rule optional
  localparam int unsigned NearBefore = 8;

  // Cycles after a boundary in which a packet of the round makes its rule optional
  localparam int unsigned NearAfter = 32;

  // Cycles after a boundary within which its requests and erasures must be issued
  localparam int unsigned IssueWindow = 96;

  // Largest anchor latency from the last beat to the new round value
  localparam longint MaxAnchorDelay = 8;

  // Free ticks after which the timer coasts and any first transmission realigns it
  localparam int unsigned CoastTicks = 2;

  // Writes of one tile may wait this long while the store is ready
  localparam int unsigned WriteStallLimit = 64;

  // Optional requests that no word has matched are forgotten after this many cycles
  localparam longint OptionalRequestAge = 200000;

  localparam int unsigned HistoryDepth = 256;
  localparam int unsigned MaxTimerStates = 64;
  localparam int unsigned MaxPrintedErrors = 40;

  typedef logic [RING_SLOTS-1:0] slot_bits_t;

  // Stimulus and block outputs seen at one clock edge
  typedef struct {
    longint cycle;
    bit in_reset;
    bit init_done;
    bit syn_fire;
    logic [SYN_DATA_W-1:0] syn_data;
    bit syn_last;
    bit syn_ready;
    bit replay_fire;
    logic [REPLAY_W-1:0] replay_data;
    round_t round;
    bit tick;
    bit running;
    int unsigned period;
    int unsigned miss_rounds;
    int unsigned retry_rounds;
    int unsigned replay_deadline;
    int unsigned ahead_rounds;
    bit live[NUM_TILES];
    round_t alloc_round[NUM_TILES];
    bit measure_valid[NUM_TILES];
    round_t measure_round[NUM_TILES];
    link_patch_t [LATER_PATCHES-1:0] later[NUM_TILES];
    round_t released[NUM_TILES];
    bit abort[NUM_TILES];
    round_t abort_round[NUM_TILES];
    bit write_fire[NUM_TILES];
    bit write_ready[NUM_TILES];
    bit write_valid[NUM_TILES];
    logic [BANK_ADDR_W-1:0] write_addr[NUM_TILES];
    logic [WORD_W-1:0] write_data[NUM_TILES];
    slot_bits_t build_valid[NUM_TILES];
    slot_bits_t build_erased[NUM_TILES];
    bit pkt_good;
    bit pkt_crc;
    bit pkt_stray;
    bit pkt_duplicate;
    bit pkt_late;
    bit replay_request;
    bit replay_drop;
    bit round_erased;
  } sample_t;

  // One packet as the block sees it on the stream
  class rx_packet_c;
    int unsigned id;
    longint header_cycle;
    longint end_cycle;
    packet_bits_t bits;
    bit malformed;
    int unsigned tile;
    logic [3:0] kind;
    bit replay;
    logic [PKT_ROUND_W-1:0] round16;
    round_t round;
    bit filling;
    bit may_wait;
    verdict_e seen;
  endclass

  // A request or erasure that a round boundary makes due
  class item_c;
    item_kind_e kind;
    int unsigned tile;
    round_t round;
    longint boundary;
    bit finalized;
    bit optional;
    bit matched;
    longint matched_cycle;
    bit forbidden;
    slot_state_e state_at_boundary;
  endclass

  // One expected raw log write
  typedef struct {
    logic [BANK_ADDR_W-1:0] addr;
    logic [WORD_W-1:0] data;
    bit last;
    round_t round;
  } write_t;

  // Verdict of one packet, for directed checks
  typedef struct {
    int unsigned tile;
    round_t round;
    bit replay;
    verdict_e verdict;
    longint end_cycle;
    round_t cur_at_end;
  } verdict_log_t;

  // One possible state of the current-round timer
  typedef struct {
    round_t cur;
    bit anchored;
    int unsigned free_ticks;
    int unsigned wait_periods;
    longint phase_start;
    int delay;
  } timer_state_t;

  // Packet that can anchor the timer, in the receive window or only while the timer coasts
  typedef struct {
    longint end_cycle;
    round_t target;
    round_t cur_at_end;
    bit in_window;
    bit maybe;
  } anchor_t;

  // What an anchor does to one timer state
  typedef enum int {
    ANCHOR_NONE,
    ANCHOR_JUMP,
    ANCHOR_RESTART,
    ANCHOR_HOLD
  } anchor_action_e;

  // Touch of a tile-round by a packet on the stream
  typedef struct {
    longint key;
    longint first;
    longint last;
  } touch_t;

  class link_model_c;
    int unsigned queue_depth;
    int errors;
    int checks;
    bit quiet;
    bit expect_no_abort;
    bit verbose;

    // Statistics of the run
    int unsigned verdict_count[verdict_e];
    int unsigned requests_issued;
    int unsigned requests_dropped;
    int unsigned erasures;
    int unsigned anchors;
    int unsigned words_out;
    int unsigned erased_rises;
    int unsigned valid_rises;
    int unsigned boundaries;
    int unsigned ambiguous;
    int unsigned optional_items;
    int unsigned required_requests;
    int unsigned required_erasures;
    longint issue_latency;
    longint boundary_cycle;

    verdict_log_t verdict_log[$];

    // Histories indexed by cycle modulo HistoryDepth
    round_t round_history[HistoryDepth];
    round_t released_history[HistoryDepth][NUM_TILES];

    // Stream monitor
    int unsigned beat_index;
    bit discarding;
    packet_bits_t beats;
    longint header_cycle;
    rx_packet_c header_packet;
    int unsigned next_packet_id;
    rx_packet_c verdicts[$];
    bit waiting_mode;

    // Receiver state
    slot_state_e slot_state[longint];
    int unsigned filling_owner[longint];
    item_c items[$];
    touch_t touches[$];
    write_t writes[NUM_TILES][$];
    int unsigned write_stall[NUM_TILES];
    longint valid_due[NUM_TILES][$];
    int unsigned valid_due_slot[NUM_TILES][$];
    slot_bits_t prev_valid[NUM_TILES];
    slot_bits_t prev_erased[NUM_TILES];
    round_t slot_round[NUM_TILES][RING_SLOTS];
    longint clear_due[NUM_TILES][RING_SLOTS];

    // Request and erasure counts
    int unsigned request_pulses;
    int unsigned drop_pulses;
    int unsigned erase_pulses;
    int unsigned items_total[item_kind_e];
    int unsigned items_required_final[item_kind_e];

    // Timer
    timer_state_t timer_states[$];
    anchor_t anchor_list[$];
    round_t prev_round;
    bit prev_running;
    longint running_cycle;
    bit first_tick_seen;
    int learned_delay;
    longint last_change_cycle;
    longint last_anchor_end;

    // Configuration of the last sample
    int unsigned period;
    int unsigned prev_period;
    int unsigned miss_rounds;
    int unsigned retry_rounds;
    int unsigned deadline;
    int unsigned ahead;
    bit live[NUM_TILES];
    round_t alloc_round[NUM_TILES];
    bit measure_valid[NUM_TILES];
    round_t measure_round[NUM_TILES];
    link_patch_t [LATER_PATCHES-1:0] later[NUM_TILES];
    round_t released[NUM_TILES];
    longint cycle;

    function new(input int unsigned queue_depth);
      this.queue_depth = queue_depth;
      errors = 0;
      checks = 0;
      quiet = 1'b0;
      verbose = 1'b0;
      reset();
    endfunction

    // Forget everything, as the block does at reset
    function void reset();
      beat_index = 0;
      discarding = 1'b0;
      beats = '0;
      header_packet = null;
      next_packet_id = 0;
      verdicts.delete();
      waiting_mode = 1'b0;
      slot_state.delete();
      filling_owner.delete();
      items.delete();
      touches.delete();
      for (int t = 0; t < NUM_TILES; t++) begin
        writes[t].delete();
        write_stall[t] = 0;
        valid_due[t].delete();
        valid_due_slot[t].delete();
        prev_valid[t]  = '0;
        prev_erased[t] = '0;
        for (int s = 0; s < RING_SLOTS; s++) begin
          slot_round[t][s] = '0;
          clear_due[t][s]  = -1;
        end
        released[t] = '1;
      end
      request_pulses = 0;
      words_out = 0;
      drop_pulses = 0;
      erase_pulses = 0;
      items_total[ITEM_REQUEST] = 0;
      items_total[ITEM_ERASE] = 0;
      items_required_final[ITEM_REQUEST] = 0;
      items_required_final[ITEM_ERASE] = 0;
      timer_states.delete();
      begin
        timer_state_t state;
        state.cur = '0;
        state.anchored = 1'b0;
        state.free_ticks = 0;
        state.wait_periods = 0;
        state.phase_start = -1;
        state.delay = 0;
        timer_states.push_back(state);
      end
      anchor_list.delete();
      prev_round = '0;
      boundary_cycle = 0;
      prev_running = 1'b0;
      running_cycle = -1;
      first_tick_seen = 1'b0;
      learned_delay = 0;
      last_change_cycle = -1;
      last_anchor_end = -1;
      expect_no_abort = 1'b1;
      for (int i = 0; i < HistoryDepth; i++) begin
        round_history[i] = '0;
        for (int t = 0; t < NUM_TILES; t++) begin
          released_history[i][t] = '1;
        end
      end
    endfunction

    // Clear the statistics of a test
    function void clear_stats();
      errors = 0;
      checks = 0;
      for (int v = VERDICT_NONE; v <= VERDICT_LATE; v++) begin
        verdict_count[verdict_e'(v)] = 0;
      end
      requests_issued = 0;
      requests_dropped = 0;
      erasures = 0;
      anchors = 0;
      erased_rises = 0;
      valid_rises = 0;
      boundaries = 0;
      ambiguous = 0;
      optional_items = 0;
      required_requests = 0;
      required_erasures = 0;
      issue_latency = 0;
      verdict_log.delete();
    endfunction

    function void fail(input string message);
      errors++;
      if (!quiet && errors <= MaxPrintedErrors) begin
        $display("ERROR cycle %0d: %s", cycle, message);
      end
    endfunction

    function void check(input bit condition, input string message);
      checks++;
      if (!condition) begin
        fail(message);
      end
    endfunction

    // Round arithmetic modulo 2^24
    static function bit newer(input round_t a, input round_t b);
      round_t difference;
      difference = a - b;
      return difference != 0 && !difference[ROUND_W-1];
    endfunction

    static function bit reached(input round_t r, input round_t x);
      return r == x || newer(x, r);
    endfunction

    static function longint key(input int unsigned tile, input round_t round);
      return (longint'(tile) << ROUND_W) | longint'(round);
    endfunction

    static function string verdict_name(input verdict_e verdict);
      case (verdict)
        VERDICT_GOOD: return "good";
        VERDICT_CRC: return "crc";
        VERDICT_STRAY: return "stray";
        VERDICT_DUPLICATE: return "duplicate";
        VERDICT_LATE: return "late";
        default: return "none";
      endcase
    endfunction

    static function int unsigned history_index(input longint at);
      return int'(at % longint'(HistoryDepth));
    endfunction

    function round_t round_at(input longint at);
      return round_history[history_index(at)];
    endfunction

    function round_t released_at(input longint at, input int unsigned tile);
      return released_history[history_index(at)][tile];
    endfunction

    // A round is live in the first patch or in a patch queued behind it
    function bit tile_live(input int unsigned tile, input round_t round);
      foreach (later[tile][p]) begin
        if (later[tile][p].valid && reached(
                later[tile][p].alloc_round, round
            ) && (!later[tile][p].measure_valid || reached(
                round, later[tile][p].measure_round
            ))) begin
          return 1'b1;
        end
      end
      if (!live[tile] || !reached(alloc_round[tile], round)) begin
        return 1'b0;
      end
      return !measure_valid[tile] || reached(round, measure_round[tile]);
    endfunction

    function logic [3:0] expected_kind(input int unsigned tile, input round_t round);
      if (measure_valid[tile] && round == measure_round[tile]) begin
        return PKT_READOUT;
      end
      foreach (later[tile][p]) begin
        if (later[tile][p].valid && later[tile][p].measure_valid &&
            round == later[tile][p].measure_round) begin
          return PKT_READOUT;
        end
      end
      return PKT_SYNDROME;
    endfunction

    // Expand 16 round bits to the round nearest to cur
    static function round_t expand_nearest(input logic [PKT_ROUND_W-1:0] round16,
                                           input round_t cur);
      logic [PKT_ROUND_W-1:0] distance;
      distance = round16 - cur[PKT_ROUND_W-1:0];
      return cur + {{(ROUND_W - PKT_ROUND_W) {distance[PKT_ROUND_W-1]}}, distance};
    endfunction

    // Expand 16 round bits into the receive window of cur
    function bit expand_round(input logic [PKT_ROUND_W-1:0] round16, input round_t cur,
                              output round_t round);
      round_t low;
      logic [PKT_ROUND_W-1:0] offset;
      low = cur - round_t'(deadline);
      offset = round16 - low[PKT_ROUND_W-1:0];
      round = low + round_t'(offset);
      return int'(offset) <= int'(deadline + ahead);
    endfunction

    function slot_state_e state_of(input int unsigned tile, input round_t round);
      longint entry;
      entry = key(tile, round);
      if (slot_state.exists(entry)) begin
        return slot_state[entry];
      end
      return SLOT_EMPTY;
    endfunction

    function void set_state(input int unsigned tile, input round_t round, input slot_state_e state);
      longint entry;
      entry = key(tile, round);
      if (state == SLOT_EMPTY) begin
        if (slot_state.exists(entry)) begin
          slot_state.delete(entry);
        end
      end else begin
        slot_state[entry] = state;
      end
    endfunction

    // Test whether a round lies at or before the release pointer of its tile
    static function bit consumed(input int unsigned tile, input round_t round,
                                 input round_t pointer);
      return reached(round, pointer);
    endfunction

    // Test whether the slot of a round still holds an older round that is not released
    static function bit slot_held(input int unsigned tile, input round_t round,
                                  input round_t pointer);
      return newer(round - round_t'(RING_SLOTS), pointer);
    endfunction

    // Record that a packet of a tile-round is on the stream
    function void touch(input int unsigned tile, input round_t round, input longint first,
                        input longint last);
      touch_t entry;
      entry.key   = key(tile, round);
      entry.first = first;
      entry.last  = last;
      touches.push_back(entry);
    endfunction

    function bit touched_near(input longint entry, input longint boundary);
      foreach (touches[i]) begin
        if (touches[i].key == entry && touches[i].last + longint'(NearBefore) >= boundary
            && touches[i].first <= boundary + longint'(NearAfter)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Advance the model by one clock edge
    function void step(input sample_t s);
      cycle = s.cycle;
      if (s.in_reset) begin
        reset();
        return;
      end
      prev_period = period;
      period = (s.period < 2) ? 2 : s.period;
      miss_rounds = (s.miss_rounds == 0) ? 1 : s.miss_rounds;
      retry_rounds = (s.retry_rounds == 0) ? 1 : s.retry_rounds;
      deadline = (s.replay_deadline == 0) ? 1 : s.replay_deadline;
      ahead = s.ahead_rounds;
      for (int t = 0; t < NUM_TILES; t++) begin
        live[t] = s.live[t];
        alloc_round[t] = s.alloc_round[t];
        measure_valid[t] = s.measure_valid[t];
        measure_round[t] = s.measure_round[t];
        later[t] = s.later[t];
        released[t] = s.released[t];
        released_history[history_index(cycle)][t] = s.released[t];
      end
      round_history[history_index(cycle)] = s.round;

      monitor_step(s);
      verdict_step(s);
      timer_step(s);
      if (s.round != prev_round) begin
        boundary_step(s.round);
      end
      write_step(s);
      bitmap_step(s);
      replay_step(s);
      finalize_step();
      abort_step(s);
      prev_round = s.round;
    endfunction

    // Rebuild packets from the stream and apply the framing rule
    function void monitor_step(input sample_t s);
      if (!s.syn_fire) begin
        return;
      end
      if (discarding) begin
        if (s.syn_last) begin
          discarding = 1'b0;
          beat_index = 0;
        end
        return;
      end
      beats[SYN_DATA_W*beat_index+:SYN_DATA_W] = s.syn_data;
      if (beat_index == 0) begin
        if (verbose) begin
          $display("model cycle %0d: header %h", cycle, s.syn_data[PKT_HEADER_W-1:0]);
        end
        header_cycle = cycle;
        header_step(s.syn_data[PKT_HEADER_W-1:0]);
      end
      if (s.syn_last && beat_index < PKT_BEATS - 1) begin
        end_packet(1'b1);
        beat_index = 0;
      end else if (beat_index == PKT_BEATS - 1) begin
        end_packet(!s.syn_last);
        discarding = !s.syn_last;
        beat_index = 0;
      end else begin
        beat_index++;
      end
    endfunction

    // Reserve a slot at the header, as the block does before the CRC is known
    function void header_step(input packet_header_t header);
      rx_packet_c packet;
      round_t round;
      int unsigned tile;
      packet = new();
      packet.id = next_packet_id++;
      packet.header_cycle = cycle;
      packet.tile = int'(header.tile);
      packet.kind = header.kind;
      packet.replay = header.replay;
      packet.round16 = header.round;
      packet.filling = 1'b0;
      header_packet = packet;
      tile = int'(header.tile);
      if (tile >= NUM_TILES || !(header.kind inside {PKT_SYNDROME, PKT_READOUT})) begin
        return;
      end
      if (!expand_round(header.round, round_at(cycle), round)) begin
        return;
      end
      if (!tile_live(tile, round) || header.kind != expected_kind(tile, round)) begin
        return;
      end
      if (consumed(tile, round, released[tile]) || state_of(tile, round) != SLOT_EMPTY) begin
        return;
      end
      packet.filling = 1'b1;
      packet.round   = round;
      touch(tile, round, cycle, cycle + longint'(PKT_BEATS) + VerdictDelay);
      set_state(tile, round, SLOT_FILLING);
      filling_owner[key(tile, round)] = packet.id;
    endfunction

    // Queue the verdict of a packet that ends at this edge
    function void end_packet(input bit malformed);
      rx_packet_c packet;
      packet = header_packet;
      packet.end_cycle = cycle;
      packet.bits = beats;
      packet.malformed = malformed;
      packet.may_wait = 1'b0;
      header_packet = null;
      if (!malformed && packet.tile < NUM_TILES && crc_good(beats)) begin
        round_t round;
        if (!expand_round(packet.round16, round_at(packet.header_cycle), round)) begin
          anchor_candidate(packet, expand_nearest(packet.round16, round_at(packet.header_cycle)),
                           cycle, 1'b0, 1'b0);
        end else begin
          touch(packet.tile, round, packet.header_cycle, cycle + VerdictDelay);
          if (tile_live(
                  packet.tile, round
              ) && slot_held(
                  packet.tile, round, released[packet.tile]
              )) begin
            packet.may_wait = 1'b1;
            waiting_mode = 1'b1;
          end else begin
            bit consumed_now;
            bit consumed_at_header;
            consumed_now = consumed(packet.tile, round, released[packet.tile]);
            consumed_at_header =
                consumed(packet.tile, round, released_at(packet.header_cycle, packet.tile));
            anchor_candidate(packet, round, cycle, !consumed_now,
                             consumed_now != consumed_at_header);
          end
        end
      end else if (packet.filling) begin
        touch(packet.tile, packet.round, packet.header_cycle, cycle + VerdictDelay);
      end
      verdicts.push_back(packet);
    endfunction

    // Offer a packet to the timer when it may anchor
    function void anchor_candidate(input rx_packet_c packet, input round_t round,
                                   input longint end_cycle, input bit in_window, input bit maybe);
      anchor_t anchor;
      if (packet.replay || !(packet.kind inside {PKT_SYNDROME, PKT_READOUT}) || !prev_running) begin
        return;
      end
      if (!tile_live(packet.tile, round)) begin
        return;
      end
      anchor.end_cycle = end_cycle;
      anchor.target = round + 1;
      anchor.cur_at_end = round_at(end_cycle);
      anchor.in_window = in_window;
      anchor.maybe = maybe || packet.kind != expected_kind(packet.tile, round);
      anchor_list.push_back(anchor);
    endfunction

    // Add a timer state unless it is already held
    function void add_state(ref timer_state_t states[$], input timer_state_t state);
      foreach (states[i]) begin
        if (states[i] == state) begin
          return;
        end
      end
      if (states.size() < MaxTimerStates) begin
        states.push_back(state);
      end
    endfunction

    // Decide an anchor against one timer state
    static function anchor_action_e anchor_action(input anchor_t anchor, input round_t cur,
                                                  input bit anchored,
                                                  input int unsigned free_ticks);
      bit coasting;
      coasting = free_ticks >= CoastTicks;
      if (!anchor.in_window && !coasting) begin
        return ANCHOR_NONE;
      end
      if (newer(anchor.target, cur)) begin
        return ANCHOR_JUMP;
      end
      if (anchor.target == cur) begin
        return anchored ? ANCHOR_NONE : ANCHOR_RESTART;
      end
      return coasting ? ANCHOR_HOLD : ANCHOR_NONE;
    endfunction

    // Apply an anchor's action: the round moves forward only, and a hold restarts the phase and
    // skips the period ends until the stream reaches the round
    function void apply_action(ref timer_state_t next[$], input timer_state_t state,
                               input anchor_t anchor, input anchor_action_e action);
      timer_state_t moved;
      moved = state;
      case (action)
        ANCHOR_JUMP, ANCHOR_RESTART: begin
          if (newer(anchor.target, state.cur)) begin
            moved.cur = anchor.target;
          end
          moved.anchored = 1'b1;
          moved.free_ticks = 0;
          moved.wait_periods = 0;
          moved.phase_start = cycle;
        end
        ANCHOR_HOLD: begin
          moved.wait_periods = int'(PKT_ROUND_W'(state.cur - anchor.target));
          moved.phase_start  = cycle;
        end
        default: begin
        end
      endcase
      add_state(next, moved);
    endfunction

    // Apply one anchor to a timer state at the cycle in which it takes effect
    function void apply_anchor(ref timer_state_t next[$], input timer_state_t state,
                               input anchor_t anchor);
      anchor_action_e action_now;
      anchor_action_e action_end;

      // Decide with the round now, and with the round of the last beat if a tick came between
      action_now = anchor_action(anchor, state.cur, state.anchored, state.free_ticks);
      apply_action(next, state, anchor, action_now);
      if (state.cur != anchor.cur_at_end) begin
        action_end = anchor_action(anchor, anchor.cur_at_end, 1'b0,
                                   (state.free_ticks == 0) ? 0 : state.free_ticks - 1);
        apply_action(next, state, anchor, action_end);
      end
      if (anchor.maybe) begin
        add_state(next, state);
      end
    endfunction

    // Follow every timer state that the rules allow and keep those that match the block
    function void timer_step(input sample_t s);
      timer_state_t next[$];
      timer_state_t work[$];
      if (s.running && !prev_running) begin
        running_cycle = cycle;
      end
      prev_running = s.running;
      if (s.tick != (s.round != prev_round)) begin
        fail($sformatf(
             "round tick %0d while the round goes from %0h to %0h", s.tick, prev_round, s.round));
      end
      if (s.round != prev_round) begin
        last_change_cycle = cycle;
      end

      // Apply anchors whose delay ends now
      work = timer_states;
      foreach (work[i]) begin
        timer_state_t state;
        timer_state_t branches[$];
        state = work[i];
        branches.push_back(state);
        foreach (anchor_list[a]) begin
          timer_state_t after[$];
          int delay;
          delay = int'(cycle - anchor_list[a].end_cycle);
          foreach (branches[b]) begin
            if (branches[b].delay == 0 && delay >= 1 && delay <= int'(MaxAnchorDelay)) begin
              timer_state_t learned;
              learned = branches[b];
              learned.delay = delay;
              apply_anchor(after, learned, anchor_list[a]);
              if (delay < int'(MaxAnchorDelay)) begin
                add_state(after, branches[b]);
              end
            end else if (branches[b].delay != 0 && delay == branches[b].delay) begin
              apply_anchor(after, branches[b], anchor_list[a]);
            end else begin
              add_state(after, branches[b]);
            end
          end
          branches = after;
        end
        foreach (branches[b]) begin
          add_state(next, branches[b]);
        end
      end

      // Tick at the end of the phase
      work = next;
      next.delete();
      foreach (work[i]) begin
        timer_state_t state;
        state = work[i];
        if (!s.running) begin
          state.phase_start = -1;
          add_state(next, state);
        end else if ((state.phase_start >= 0 && cycle - state.phase_start == longint'(period))
                     || (state.phase_start < 0 && s.round == state.cur + 1)
                     || (state.phase_start >= 0 && period != prev_period
                     && cycle - state.phase_start == longint'(prev_period))) begin
          timer_state_t ticked;
          ticked = state;
          if (state.wait_periods != 0) begin
            ticked.wait_periods--;
          end else begin
            ticked.cur = state.cur + 1;
            ticked.anchored = 1'b0;
            if (ticked.free_ticks < CoastTicks) begin
              ticked.free_ticks++;
            end
          end
          ticked.phase_start = cycle;
          add_state(next, ticked);

          // A period that changes at the tick may or may not count yet
          if (state.phase_start < 0 || period != prev_period) begin
            add_state(next, state);
          end
        end else begin
          add_state(next, state);
        end
      end

      // Keep the states that show the round of the block
      work = next;
      next.delete();
      foreach (work[i]) begin
        if (work[i].cur == s.round) begin
          add_state(next, work[i]);
        end
      end
      checks++;
      if (next.size() == 0) begin
        string seen;
        seen = "";
        foreach (work[i]) begin
          seen = {seen, $sformatf(" %0h(phase from %0d)", work[i].cur, work[i].phase_start)};
        end
        fail($sformatf("current round %0h, model allows%s", s.round, seen));
        begin
          timer_state_t state;
          state.cur = s.round;
          state.anchored = 1'b1;
          state.free_ticks = 0;
          state.wait_periods = 0;
          state.phase_start = -1;
          state.delay = (work.size() != 0) ? work[0].delay : 0;
          next.push_back(state);
        end
      end
      timer_states = next;
      if (timer_states.size() == 1 && timer_states[0].delay != 0) begin
        learned_delay = timer_states[0].delay;
      end

      // The first tick after the start comes one period after the timer starts
      if (s.running && !first_tick_seen && s.round != prev_round) begin
        first_tick_seen = 1'b1;
        if (running_cycle >= 0 && last_anchor_end < running_cycle && anchor_list.size() == 0) begin
          check(
              cycle >= running_cycle + longint'(period) - 3
                && cycle <= running_cycle + longint'(period) + 3,
              $sformatf(
              "first tick %0d cycles after the start, expected %0d", cycle - running_cycle, period
              ));
        end
      end
      while (anchor_list.size() != 0 && cycle - anchor_list[0].end_cycle >= MaxAnchorDelay) begin
        last_anchor_end = anchor_list[0].end_cycle;
        void'(anchor_list.pop_front());
      end
      if (!s.running && s.round != prev_round) begin
        fail("current round changes while the timer is stopped");
      end
    endfunction

    // Make the requests and erasures of a new current round
    function void boundary_step(input round_t cur);
      if (verbose) begin
        $display("model cycle %0d: current round %0h", cycle, cur);
      end
      boundaries++;
      boundary_cycle = cycle;
      for (int unsigned t = 0; t < NUM_TILES; t++) begin
        for (int unsigned age = miss_rounds; age <= deadline + 16; age++) begin
          round_t round;
          slot_state_e state;
          bit near;
          round = cur - round_t'(age);
          if (!tile_live(t, round) || consumed(t, round, released[t])) begin
            continue;
          end
          state = state_of(t, round);
          near  = touched_near(key(t, round), cycle);
          if (age >= deadline) begin
            if (state == SLOT_EMPTY || (near && state != SLOT_ERASED)) begin
              if (!has_item(ITEM_ERASE, t, round)) begin
                add_item(ITEM_ERASE, t, round, state);
              end
            end
          end else if ((age - miss_rounds) % retry_rounds == 0) begin
            if (state == SLOT_EMPTY || (near && state != SLOT_ERASED)) begin
              add_item(ITEM_REQUEST, t, round, state);
            end
          end
        end
      end
    endfunction

    function bit has_item(input item_kind_e kind, input int unsigned tile, input round_t round);
      foreach (items[i]) begin
        if (items[i].kind == kind && items[i].tile == tile && items[i].round == round
            && !items[i].forbidden) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void add_item(input item_kind_e kind, input int unsigned tile, input round_t round,
                           input slot_state_e state);
      item_c item;
      item = new();
      item.kind = kind;
      item.tile = tile;
      item.round = round;
      item.boundary = cycle;
      item.finalized = 1'b0;
      item.optional = (state != SLOT_EMPTY);
      item.matched = 1'b0;
      item.forbidden = 1'b0;
      item.state_at_boundary = state;
      items.push_back(item);
      items_total[kind]++;
      if (verbose) begin
        $display("model cycle %0d: %s due for tile %0d round %0h%s", cycle,
                 kind == ITEM_REQUEST ? "request" : "erasure", tile, round,
                 item.optional ? " (optional)" : "");
      end
    endfunction

    // Find the pending erasure of a tile-round that the block has not made yet
    function item_c pending_erase(input int unsigned tile, input round_t round);
      foreach (items[i]) begin
        if (items[i].kind == ITEM_ERASE && items[i].tile == tile && items[i].round == round
            && !items[i].matched && !items[i].forbidden) begin
          return items[i];
        end
      end
      return null;
    endfunction

    // Verdicts that the rules allow for a packet, with the slot state of now
    function int unsigned candidates(input rx_packet_c packet, output round_t round);
      round_t cur;
      int unsigned tile;
      slot_state_e state;
      item_c erase;
      round = '0;
      if (packet.malformed || !crc_good(packet.bits)) begin
        void'(expand_round(packet.round16, round_at(packet.end_cycle), round));
        return 1 << VERDICT_CRC;
      end
      if (packet.tile >= NUM_TILES || !(packet.kind inside {PKT_SYNDROME, PKT_READOUT})) begin
        return 1 << VERDICT_STRAY;
      end
      tile = packet.tile;
      cur  = round_at(packet.header_cycle);
      if (!expand_round(packet.round16, cur, round)) begin
        return 1 << VERDICT_LATE;
      end
      if (!tile_live(tile, round) || packet.kind != expected_kind(tile, round)) begin
        return 1 << VERDICT_STRAY;
      end
      if (consumed(tile, round, released_at(packet.end_cycle, tile))) begin
        return 1 << VERDICT_LATE;
      end
      state = state_of(tile, round);
      if (state == SLOT_VALID) begin
        return 1 << VERDICT_DUPLICATE;
      end
      if (state == SLOT_ERASED) begin
        return 1 << VERDICT_LATE;
      end
      if (state == SLOT_FILLING && filling_owner[key(tile, round)] != packet.id) begin
        return (1 << VERDICT_GOOD) | (1 << VERDICT_DUPLICATE);
      end
      erase = pending_erase(tile, round);
      if (erase != null) begin
        return (1 << VERDICT_GOOD) | (1 << VERDICT_LATE);
      end
      return 1 << VERDICT_GOOD;
    endfunction

    // Compare the verdict pulses with the packets that end
    function void verdict_step(input sample_t s);
      verdict_e seen;
      int unsigned pulses;
      pulses = $countones({s.pkt_good, s.pkt_crc, s.pkt_stray, s.pkt_duplicate, s.pkt_late});
      seen   = VERDICT_NONE;
      if (s.pkt_good) seen = VERDICT_GOOD;
      if (s.pkt_crc) seen = VERDICT_CRC;
      if (s.pkt_stray) seen = VERDICT_STRAY;
      if (s.pkt_duplicate) seen = VERDICT_DUPLICATE;
      if (s.pkt_late) seen = VERDICT_LATE;
      if (pulses > 1) begin
        fail($sformatf("%0d verdict pulses in one cycle", pulses));
      end
      if (verdicts.size() == 0) begin
        waiting_mode = 1'b0;
        if (seen != VERDICT_NONE) begin
          fail($sformatf("verdict %s with no packet", verdict_name(seen)));
        end
        return;
      end
      if (seen == VERDICT_NONE) begin
        if (!waiting_mode && verdicts[0].end_cycle + VerdictDelay <= cycle) begin
          fail($sformatf(
               "no verdict for packet %0d (tile %0d round %0h) ended at cycle %0d",
               verdicts[0].id,
               verdicts[0].tile,
               verdicts[0].round16,
               verdicts[0].end_cycle
               ));
          resolve(verdicts.pop_front(), VERDICT_NONE);
        end
        return;
      end
      if (verdicts[0].end_cycle + VerdictDelay > cycle) begin
        fail($sformatf(
             "verdict %s %0d cycles after the last beat, expected %0d",
             verdict_name(
                 seen
             ),
             cycle - verdicts[0].end_cycle,
             VerdictDelay
             ));
      end else if (!waiting_mode && verdicts[0].end_cycle + VerdictDelay < cycle) begin
        fail($sformatf(
             "verdict %s %0d cycles after the last beat, expected %0d",
             verdict_name(
                 seen
             ),
             cycle - verdicts[0].end_cycle,
             VerdictDelay
             ));
      end
      resolve(verdicts.pop_front(), seen);
    endfunction

    // Check one verdict and follow the block where the rules allow either
    function void resolve(input rx_packet_c packet, input verdict_e seen);
      int unsigned allowed;
      round_t round;
      verdict_e adopted;
      int unsigned tile;
      round_t age;
      allowed = candidates(packet, round);
      tile = packet.tile;
      checks++;
      if ($countones(allowed) > 1) begin
        ambiguous++;
      end
      if (seen == VERDICT_NONE || !allowed[seen]) begin
        string names;
        names = "";
        for (int v = VERDICT_GOOD; v <= VERDICT_LATE; v++) begin
          if (allowed[v]) begin
            names = {names, " ", verdict_name(verdict_e'(v))};
          end
        end
        fail($sformatf(
             "packet %0d tile %0d kind %0d round %0h%s ended at %0d: verdict %s, expected%s",
             packet.id,
             packet.tile,
             packet.kind,
             packet.round16,
             packet.replay ? " replay" : "",
             packet.end_cycle,
             verdict_name(
                 seen
             ),
             names
             ));
        // Follow the block after a mismatch so that one fault is reported once
        adopted = seen;
        if (seen == VERDICT_NONE) begin
          for (int v = VERDICT_GOOD; v <= VERDICT_LATE; v++) begin
            if (allowed[v]) begin
              adopted = verdict_e'(v);
              break;
            end
          end
        end else if (seen != VERDICT_GOOD && seen != VERDICT_DUPLICATE) begin
          anchor_t keep[$];
          foreach (anchor_list[i]) begin
            if (anchor_list[i].end_cycle != packet.end_cycle) begin
              keep.push_back(anchor_list[i]);
            end
          end
          anchor_list = keep;
        end
      end else begin
        adopted = seen;
      end
      verdict_count[adopted]++;
      packet.seen = adopted;

      // A packet that waited for its slot anchors when it is checked, if at all
      if (packet.may_wait && (adopted == VERDICT_GOOD || adopted == VERDICT_DUPLICATE)) begin
        anchor_candidate(packet, round, cycle - VerdictDelay, 1'b1, 1'b1);
      end
      begin
        verdict_log_t entry;
        entry.tile = tile;
        entry.round = round;
        entry.replay = packet.replay;
        entry.verdict = adopted;
        entry.end_cycle = packet.end_cycle;
        entry.cur_at_end = round_at(packet.end_cycle);
        verdict_log.push_back(entry);
      end

      // Release a reservation that did not lead to a good packet
      if (packet.filling && adopted != VERDICT_GOOD) begin
        if (state_of(
                packet.tile, packet.round
            ) == SLOT_FILLING && filling_owner[key(
                packet.tile, packet.round
            )] == packet.id) begin
          set_state(packet.tile, packet.round, SLOT_EMPTY);
          filling_owner.delete(key(packet.tile, packet.round));
          age = round_at(packet.end_cycle) - packet.round;
          if (!consumed(
                  packet.tile, packet.round, released[packet.tile]
              ) && age >= round_t'(deadline) && age < round_t'(deadline + RING_SLOTS) && !has_item(
                  ITEM_ERASE, packet.tile, packet.round
              )) begin
            add_item(ITEM_ERASE, packet.tile, packet.round, SLOT_EMPTY);
          end
        end
      end

      if (adopted == VERDICT_GOOD) begin
        item_c erase;
        if (packet.filling && packet.round != round) begin
          set_state(packet.tile, packet.round, SLOT_EMPTY);
        end
        set_state(tile, round, SLOT_VALID);
        if (filling_owner.exists(key(tile, round))) begin
          filling_owner.delete(key(tile, round));
        end
        erase = pending_erase(tile, round);
        if (erase != null) begin
          erase.forbidden = 1'b1;
        end
        for (int unsigned k = 1; k <= RAW_PAYLOAD_WORDS; k++) begin
          write_t write;
          write.addr  = bank_addr(RING_RAW, round[SLOT_W-1:0], ROW_WORD_W'(k));
          write.data  = packet.bits[PKT_HEADER_W+WORD_W*(k-1)+:WORD_W];
          write.last  = (k == RAW_PAYLOAD_WORDS);
          write.round = round;
          writes[tile].push_back(write);
        end
      end else if (adopted == VERDICT_LATE && !packet.malformed && tile < NUM_TILES) begin
        item_c erase;
        erase = pending_erase(tile, round);
        if (erase != null && allowed[VERDICT_GOOD]) begin
          erase.optional = 1'b0;
        end
      end
      if (verbose) begin
        $display("model cycle %0d: packet %0d tile %0d round %0h verdict %s", cycle, packet.id,
                 packet.tile, round, verdict_name(adopted));
      end
    endfunction

    // Compare raw log writes, in acceptance order per tile
    function void write_step(input sample_t s);
      for (int t = 0; t < NUM_TILES; t++) begin
        if (s.write_fire[t]) begin
          write_t write;
          checks++;
          if (writes[t].size() == 0) begin
            fail($sformatf(
                 "tile %0d raw write %h to %h with no good packet",
                 t,
                 s.write_data[t],
                 s.write_addr[t]
                 ));
            continue;
          end
          write = writes[t].pop_front();
          if (s.write_addr[t] !== write.addr || s.write_data[t] !== write.data) begin
            fail($sformatf(
                 "tile %0d raw write %h to %h, expected %h to %h (round %0h)",
                 t,
                 s.write_data[t],
                 s.write_addr[t],
                 write.data,
                 write.addr,
                 write.round
                 ));
          end
          if (slot_held(t, write.round, released[t])) begin
            fail(
                $sformatf(
                "tile %0d writes round %0h over an older round that is not released", t, write.round
                ));
          end
          write_stall[t] = 0;
          if (write.last) begin
            valid_due[t].push_back(cycle + 1);
            valid_due_slot[t].push_back(int'(write.round[SLOT_W-1:0]));
            slot_round[t][write.round[SLOT_W-1:0]] = write.round;
          end
        end else if (writes[t].size() != 0 && s.write_ready[t]) begin
          write_stall[t]++;
          if (write_stall[t] == WriteStallLimit) begin
            fail($sformatf(
                 "tile %0d: %0d raw writes wait %0d cycles with the store ready",
                 t,
                 writes[t].size(),
                 WriteStallLimit
                 ));
          end
        end
      end
    endfunction

    // Follow the valid and erased bitmaps of the builder
    function void bitmap_step(input sample_t s);
      for (int t = 0; t < NUM_TILES; t++) begin
        slot_bits_t rise_valid;
        slot_bits_t fall_valid;
        slot_bits_t rise_erased;
        slot_bits_t fall_erased;
        slot_bits_t active;
        rise_valid  = s.build_valid[t] & ~prev_valid[t];
        fall_valid  = prev_valid[t] & ~s.build_valid[t];
        rise_erased = s.build_erased[t] & ~prev_erased[t];
        fall_erased = prev_erased[t] & ~s.build_erased[t];
        if ((s.build_valid[t] & s.build_erased[t]) != '0) begin
          fail($sformatf(
               "tile %0d slots %h both valid and erased", t, s.build_valid[t] & s.build_erased[t]));
        end

        // Visit the slots set now or at the last edge
        // Every other slot has no edge and already has no clear pending.
        active = s.build_valid[t] | s.build_erased[t] | prev_valid[t] | prev_erased[t];
        for (int slot = 0; slot < RING_SLOTS; slot++) begin
          if (!active[slot]) begin
            continue;
          end

          // Valid rises in the cycle after the last word
          if (rise_valid[slot]) begin
            checks++;
            valid_rises++;
            if (valid_due[t].size() != 0 && valid_due[t][0] == cycle
                && valid_due_slot[t][0] == slot) begin
              void'(valid_due[t].pop_front());
              void'(valid_due_slot[t].pop_front());
            end else begin
              fail($sformatf("tile %0d slot %0d becomes valid unexpectedly", t, slot));
            end
          end
          if (fall_valid[slot]) begin
            checks++;
            if (!consumed(
                    t, slot_round[t][slot], released_at(cycle - 1, t)
                ) && !consumed(
                    t, slot_round[t][slot], released[t]
                )) begin
              fail($sformatf(
                   "tile %0d slot %0d (round %0h) loses valid before its release",
                   t,
                   slot,
                   slot_round[t][slot]
                   ));
            end
          end
          if (rise_erased[slot]) begin
            erased_rise(t, slot);
          end
          if (fall_erased[slot]) begin
            checks++;
            if (!consumed(
                    t, slot_round[t][slot], released_at(cycle - 1, t)
                ) && !consumed(
                    t, slot_round[t][slot], released[t]
                )) begin
              fail($sformatf(
                   "tile %0d slot %0d (round %0h) loses erased before its release",
                   t,
                   slot,
                   slot_round[t][slot]
                   ));
            end
          end

          // A released slot is cleared within a few cycles
          if ((s.build_valid[t][slot] || s.build_erased[t][slot]) && consumed(
                  t, slot_round[t][slot], released[t]
              )) begin
            if (clear_due[t][slot] < 0) begin
              clear_due[t][slot] = cycle + 4;
            end else if (clear_due[t][slot] == cycle) begin
              fail($sformatf(
                   "tile %0d slot %0d (round %0h) still set after its release",
                   t,
                   slot,
                   slot_round[t][slot]
                   ));
            end
          end else begin
            clear_due[t][slot] = -1;
          end
        end
        if (valid_due[t].size() != 0 && valid_due[t][0] < cycle) begin
          fail($sformatf(
               "tile %0d slot %0d not valid in the cycle after its last word",
               t,
               valid_due_slot[t][0]
               ));
          void'(valid_due[t].pop_front());
          void'(valid_due_slot[t].pop_front());
        end
        prev_valid[t]  = s.build_valid[t];
        prev_erased[t] = s.build_erased[t];
      end
      if (s.round_erased) begin
        erase_pulses++;
        checks++;
        if (erase_pulses > items_total[ITEM_ERASE]) begin
          fail("round erased pulse with no erasure due");
        end
      end
    endfunction

    // Match one new erased slot with an erasure that is due
    function void erased_rise(input int unsigned tile, input int unsigned slot);
      item_c found;
      found = null;
      checks++;
      erased_rises++;
      foreach (items[i]) begin
        if (items[i].kind == ITEM_ERASE && items[i].tile == tile
            && int'(items[i].round[SLOT_W-1:0]) == slot && !items[i].matched) begin
          found = items[i];
          break;
        end
      end
      if (found == null) begin
        fail($sformatf("tile %0d slot %0d erased with no erasure due", tile, slot));
        return;
      end
      found.matched = 1'b1;
      erasures++;
      if (slot_held(tile, found.round, released[tile])) begin
        fail($sformatf(
             "tile %0d erases round %0h over an older round that is not released", tile, found.round
             ));
      end
      if (found.forbidden) begin
        fail($sformatf("tile %0d round %0h erased after a good packet", tile, found.round));
      end
      if (state_of(tile, found.round) == SLOT_VALID) begin
        fail($sformatf("tile %0d round %0h erased while it holds a good packet", tile, found.round
             ));
      end
      set_state(tile, found.round, SLOT_ERASED);
      slot_round[tile][slot] = found.round;
    endfunction

    // Check replay requests, drops and words
    function void replay_step(input sample_t s);
      int occupancy;
      occupancy = int'(request_pulses) - int'(words_out);
      if ((s.replay_request || s.replay_drop || s.round_erased)
          && cycle - boundary_cycle > issue_latency) begin
        issue_latency = cycle - boundary_cycle;
      end
      if (verbose && (s.replay_request || s.replay_drop || s.replay_fire || s.round_erased)) begin
        $display("model cycle %0d: request %0d drop %0d erased %0d word %0d tile %0d round %0h",
                 cycle, s.replay_request, s.replay_drop, s.round_erased, s.replay_fire,
                 s.replay_data[REPLAY_W-1-:TILE_FIELD_W], s.replay_data[ROUND_W-1:0]);
      end
      if (s.replay_request) begin
        request_pulses++;
        requests_issued++;
        checks++;
        if (request_pulses + drop_pulses > items_total[ITEM_REQUEST]) begin
          fail("replay request with no request due");
        end
        if (occupancy >= int'(queue_depth) + 1) begin
          fail($sformatf(
               "replay request placed while %0d requests wait in a queue of %0d",
               occupancy,
               queue_depth
               ));
        end
      end
      if (s.replay_drop) begin
        drop_pulses++;
        requests_dropped++;
        checks++;
        if (request_pulses + drop_pulses > items_total[ITEM_REQUEST]) begin
          fail("replay drop with no request due");
        end
        if (occupancy < int'(queue_depth) - 2) begin
          fail($sformatf(
               "replay request dropped while only %0d of %0d entries are used",
               occupancy,
               queue_depth
               ));
        end
      end
      if (s.replay_fire) begin
        replay_req_t word;
        item_c found;
        word = s.replay_data;
        words_out++;
        checks++;
        if (words_out > request_pulses) begin
          fail("replay word leaves before its request is counted");
        end
        if (word.reserved != '0) begin
          fail($sformatf("replay word %h has reserved bits set", word));
        end
        found = null;
        foreach (items[i]) begin
          if (items[i].kind == ITEM_REQUEST && items[i].tile == int'(word.tile)
              && items[i].round == word.round && !items[i].matched) begin
            found = items[i];
            break;
          end
        end
        if (found == null) begin
          fail($sformatf(
               "replay word for tile %0d round %0h, which is not due", word.tile, word.round));
        end else begin
          found.matched = 1'b1;
          found.matched_cycle = cycle;
        end
      end
    endfunction

    // Give a required request the word that an optional one of the same round took after it
    function void take_word(input item_c item);
      foreach (items[i]) begin
        if (items[i].kind == ITEM_REQUEST && items[i].optional && items[i].matched
            && items[i].tile == item.tile && items[i].round == item.round
            && items[i].matched_cycle >= item.boundary) begin
          items[i].matched = 1'b0;
          item.matched = 1'b1;
          item.matched_cycle = items[i].matched_cycle;
          return;
        end
      end
    endfunction

    // Close the items whose issue window has ended
    function void finalize_step();
      item_c keep[$];
      foreach (items[i]) begin
        item_c item;
        item = items[i];
        if (!item.finalized && item.boundary + longint'(IssueWindow) <= cycle) begin
          item.finalized = 1'b1;
          if (touched_near(key(item.tile, item.round), item.boundary)) begin
            item.optional = 1'b1;
          end
          if (item.kind == ITEM_REQUEST && !item.optional && !item.matched) begin
            take_word(item);
          end
          if (item.optional) begin
            optional_items++;
          end else begin
            items_required_final[item.kind]++;
            if (item.kind == ITEM_REQUEST) begin
              required_requests++;
            end else begin
              required_erasures++;
            end
          end
          checks++;
          if (item.kind == ITEM_ERASE && !item.optional && !item.matched && !item.forbidden
              && state_of(
                  item.tile, item.round
              ) != SLOT_ERASED) begin
            fail($sformatf(
                 "tile %0d round %0h not erased within %0d cycles of the boundary",
                 item.tile,
                 item.round,
                 IssueWindow
                 ));
          end
          if (item.kind == ITEM_REQUEST
              && request_pulses + drop_pulses < items_required_final[ITEM_REQUEST]) begin
            fail($sformatf(
                 "%0d requests and drops after %0d required requests (last tile %0d round %0h)",
                 request_pulses + drop_pulses,
                 items_required_final[ITEM_REQUEST],
                 item.tile,
                 item.round
                 ));
            items_required_final[ITEM_REQUEST] = request_pulses + drop_pulses;
          end
          if (item.kind == ITEM_ERASE && erase_pulses < items_required_final[ITEM_ERASE]) begin
            fail($sformatf(
                 "%0d erased pulses after %0d required erasures",
                 erase_pulses,
                 items_required_final[ITEM_ERASE]
                 ));
            items_required_final[ITEM_ERASE] = erase_pulses;
          end
        end
        // Keep open items, and requests that a word may still match
        if (!item.finalized || item.boundary + 4 * longint'(IssueWindow) > cycle
            || (item.matched && item.matched_cycle + 4 * longint'(IssueWindow) > cycle)) begin
          keep.push_back(item);
        end else if (item.kind == ITEM_REQUEST && !item.matched
                     && (!item.optional || item.boundary + OptionalRequestAge > cycle)) begin
          keep.push_back(item);
        end
      end
      items = keep;
      while (touches.size() != 0 && touches[0].last + 4 * longint'(IssueWindow) < cycle) begin
        void'(touches.pop_front());
      end
    endfunction

    // The ring abort request names the round that must be released
    function void abort_step(input sample_t s);
      for (int t = 0; t < NUM_TILES; t++) begin
        if (s.abort[t] && expect_no_abort) begin
          fail($sformatf(
               "tile %0d asks to abort through round %0h with no ring pressure", t, s.abort_round[t]
               ));
        end
      end
    endfunction

    // Requests that were due, were not output and are not covered by drops
    function int unsigned unmatched_required_requests();
      int unsigned count;
      count = 0;
      foreach (items[i]) begin
        if (items[i].kind == ITEM_REQUEST && items[i].finalized && !items[i].optional
            && !items[i].matched) begin
          count++;
        end
      end
      return count;
    endfunction

    // Number of verdicts of a kind for one tile-round
    function int unsigned verdicts_of(input int unsigned tile, input round_t round,
                                      input verdict_e verdict);
      int unsigned count;
      count = 0;
      foreach (verdict_log[i]) begin
        if (verdict_log[i].tile == tile && verdict_log[i].round == round
            && verdict_log[i].verdict == verdict) begin
          count++;
        end
      end
      return count;
    endfunction

    // Next free tick when the timer state is known
    function longint next_tick();
      if (timer_states.size() == 1) begin
        if (timer_states[0].phase_start >= 0) begin
          return timer_states[0].phase_start + longint'(period);
        end
      end
      return -1;
    endfunction

    function bit idle();
      for (int t = 0; t < NUM_TILES; t++) begin
        if (writes[t].size() != 0 || valid_due[t].size() != 0) begin
          return 1'b0;
        end
      end
      foreach (items[i]) begin
        if (!items[i].finalized) begin
          return 1'b0;
        end
      end
      return verdicts.size() == 0;
    endfunction

    // Checks at the end of a test, with the replay queue drained
    function void final_checks();
      check(verdicts.size() == 0, $sformatf("%0d packets without a verdict", verdicts.size()));
      for (int t = 0; t < NUM_TILES; t++) begin
        check(writes[t].size() == 0, $sformatf(
              "tile %0d: %0d raw writes missing", t, writes[t].size()));
      end
      check(words_out == request_pulses, $sformatf(
            "%0d replay words for %0d request pulses", words_out, request_pulses));
      check(erase_pulses == erased_rises, $sformatf(
            "%0d erased pulses for %0d erased slots", erase_pulses, erased_rises));
      foreach (items[i]) begin
        if (items[i].kind == ITEM_REQUEST && items[i].finalized && !items[i].optional
            && !items[i].matched && unmatched_required_requests() > drop_pulses) begin
          $display("  request for tile %0d round %0h due at cycle %0d never sent", items[i].tile,
                   items[i].round, items[i].boundary);
        end
      end
      check(
          unmatched_required_requests() <= drop_pulses, $sformatf(
          "%0d required requests never sent, %0d drops", unmatched_required_requests(), drop_pulses
          ));
    endfunction

    function string summary();
      return $sformatf(
          {
            "good %0d crc %0d stray %0d duplicate %0d late %0d, requests %0d ",
            "(required %0d) drops %0d, erasures %0d (required %0d), boundaries %0d, ",
            "optional items %0d, ambiguous verdicts %0d, anchor delay %0d, issue latency %0d"
          },
          verdict_count[VERDICT_GOOD],
          verdict_count[VERDICT_CRC],
          verdict_count[VERDICT_STRAY],
          verdict_count[VERDICT_DUPLICATE],
          verdict_count[VERDICT_LATE],
          requests_issued,
          required_requests,
          requests_dropped,
          erasures,
          required_erasures,
          boundaries,
          optional_items,
          ambiguous,
          learned_delay,
          issue_latency
      );
    endfunction
  endclass

endpackage
