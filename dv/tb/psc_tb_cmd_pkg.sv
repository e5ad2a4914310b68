// Command controller reference model

package psc_tb_cmd_pkg;

  import psc_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned RESULT_SLOT_W = 5;
  localparam round_t HALF_ROUNDS = round_t'(1) << (ROUND_W - 1);
  localparam round_t HORIZON_ROUNDS = round_t'(1) << 22;

  // Round r is after round x
  function automatic bit round_after(input round_t r, input round_t x);
    round_t difference;
    difference = r - x;
    return difference != 0 && difference < HALF_ROUNDS;
  endfunction

  // Round r has been reached by round x
  function automatic bit round_reached(input round_t r, input round_t x);
    return r == x || round_after(x, r);
  endfunction

  // Round r lies after current + lead and before the horizon
  function automatic bit round_in_lead_window(input round_t r, input round_t current,
                                              input logic [7:0] lead);
    round_t ahead;
    ahead = r - current;
    return ahead > round_t'(lead) && ahead < HORIZON_ROUNDS;
  endfunction

  function automatic string error_name(input logic [3:0] code);
    case (code)
      ERR_NONE: return "NONE";
      ERR_BAD_OPCODE: return "BAD_OPCODE";
      ERR_BAD_FIELD: return "BAD_FIELD";
      ERR_BAD_DISTANCE: return "BAD_DISTANCE";
      ERR_NOT_ADJACENT: return "NOT_ADJACENT";
      ERR_BAD_BASIS: return "BAD_BASIS";
      ERR_TILE_BUSY: return "TILE_BUSY";
      ERR_NOT_ALLOCATED: return "NOT_ALLOCATED";
      ERR_NOT_MERGED: return "NOT_MERGED";
      ERR_PAST_ROUND: return "PAST_ROUND";
      ERR_QUEUE_FULL: return "QUEUE_FULL";
      ERR_UNSUPPORTED: return "UNSUPPORTED";
      default: return $sformatf("code%0d", code);
    endcase
  endfunction

  function automatic string command_text(input cmd_word_t command);
    string name;
    case (command.opcode)
      OP_ALLOC: name = "ALLOC";
      OP_MERGE: name = "MERGE";
      OP_SPLIT: name = "SPLIT";
      OP_MEASURE: name = "MEASURE";
      OP_FRAME: name = "FRAME";
      OP_FENCE: name = "FENCE";
      default: name = $sformatf("OP%0d", command.opcode);
    endcase
    return $sformatf(
        "%s a%0d b%0d basis %0d d %0d L %0d round %0d res %h id %0d (word %h)",
        name,
        command.tile_a,
        command.tile_b,
        command.basis,
        command.distance,
        command.length,
        command.round,
        command.reserved,
        command.id,
        command
    );
  endfunction

  // Word builders
  function automatic cmd_word_t make_command(
      input logic [3:0] opcode, input int tile_a, input int tile_b, input logic [1:0] basis,
      input int distance, input int length, input round_t round);
    cmd_word_t command;
    command = '0;
    command.opcode = opcode;
    command.tile_a = 4'(tile_a);
    command.tile_b = 4'(tile_b);
    command.basis = basis;
    command.distance = 4'(distance);
    command.length = 6'(length);
    command.round = round;
    command.id = 8'($urandom);
    return command;
  endfunction

  function automatic cmd_word_t alloc_command(input int tile, input int distance,
                                              input logic [1:0] basis, input round_t round);
    return make_command(OP_ALLOC, tile, 0, basis, distance, 0, round);
  endfunction

  function automatic cmd_word_t merge_command(input int tile_a, input int tile_b,
                                              input logic [1:0] basis, input int length,
                                              input round_t round);
    return make_command(OP_MERGE, tile_a, tile_b, basis, 0, length, round);
  endfunction

  function automatic cmd_word_t split_command(input int tile_a, input int tile_b,
                                              input logic [1:0] basis, input round_t round);
    return make_command(OP_SPLIT, tile_a, tile_b, basis, 0, 0, round);
  endfunction

  function automatic cmd_word_t measure_command(input int tile, input logic [1:0] basis,
                                                input round_t round);
    return make_command(OP_MEASURE, tile, 0, basis, 0, 0, round);
  endfunction

  function automatic cmd_word_t frame_command(input int tile, input round_t round);
    return make_command(OP_FRAME, tile, 0, 0, 0, 0, round);
  endfunction

  function automatic cmd_word_t fence_command(input int tile_a, input int tile_b,
                                              input round_t round);
    return make_command(OP_FENCE, tile_a, tile_b, 0, 0, 0, round);
  endfunction

  // Timed queue entry, also the shadow record at the head
  typedef struct packed {
    logic [3:0] opcode;
    round_t round;
    logic [1:0] basis;
    distance_t distance;
    tile_t partner;
    round_t merge_end;
  } layout_entry_t;

  // Active record of a tile
  typedef struct packed {
    logic live;
    distance_t distance;
    logic [1:0] basis;
    round_t first_round;
    logic merge_valid;
    logic split_valid;
    tile_t partner;
    logic [1:0] merged_side;
    logic seam_owner;
    logic [1:0] seam_slot;
    logic [1:0] merge_basis;
    round_t merge_start;
    round_t merge_end;
    logic [1:0] split_basis;
    logic readout_valid;
    logic [1:0] readout_basis;
    round_t readout_round;
  } active_record_t;

  // Live range that the link receiver sees
  typedef struct packed {
    logic   live;
    round_t alloc_round;
    logic   measure_valid;
    round_t measure_round;
    link_patch_t [LATER_PATCHES-1:0] later;
  } link_view_t;

  // Projected state of a tile
  typedef struct packed {
    logic live;
    distance_t distance;
    logic merge_open;
    tile_t partner;
    round_t merge_end;
    logic closed_valid;
    tile_t closed_partner;
    round_t closed_end;
    logic last_valid;
    round_t last_round;
  } projected_t;

  function automatic string active_text(input active_record_t record);
    return $sformatf(
        "live %b d %0d basis %0d A %0d merge %b split %b partner %0d side %0d owner %b slot %0d merge basis %0d S %0d E %0d split basis %0d readout %b basis %0d M %0d",
        record.live,
        record.distance,
        record.basis,
        record.first_round,
        record.merge_valid,
        record.split_valid,
        record.partner,
        record.merged_side,
        record.seam_owner,
        record.seam_slot,
        record.merge_basis,
        record.merge_start,
        record.merge_end,
        record.split_basis,
        record.readout_valid,
        record.readout_basis,
        record.readout_round
    );
  endfunction

  function automatic string link_text(input link_view_t view);
    string text;
    text = $sformatf(
        "live %b A %0d measure %b M %0d",
        view.live,
        view.alloc_round,
        view.measure_valid,
        view.measure_round
    );
    for (int p = 0; p < LATER_PATCHES; p++) begin
      text = {
        text,
        $sformatf(
            ", later %0d: %b A %0d measure %b M %0d",
            p,
            view.later[p].valid,
            view.later[p].alloc_round,
            view.later[p].measure_valid,
            view.later[p].measure_round
        )
      };
    end
    return text;
  endfunction

  // Command checks, projected state, timed queues and layout records
  class psc_cmd_model;
    bit surgery_en;
    int grid_rows;
    int grid_cols;
    projected_t projected[NUM_TILES];
    longint last_retire_cycle[NUM_TILES];
    layout_entry_t queue[NUM_TILES][$];
    active_record_t active[NUM_TILES];

    // What the last check saw: merges that it closes, and TILE_BUSY from the same-pair rule
    bit check_closes;
    bit check_same_pair;

    function new(input bit surgery_en, input int grid_rows, input int grid_cols);
      this.surgery_en = surgery_en;
      this.grid_rows  = grid_rows;
      this.grid_cols  = grid_cols;
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < NUM_TILES; t++) begin
        projected[t] = '0;
        last_retire_cycle[t] = -1;
        queue[t].delete();
        active[t] = '0;
      end
    endfunction

    function int tile_count();
      return grid_rows * grid_cols;
    endfunction

    // 0 not neighbours, 1 horizontal, 2 vertical
    function int neighbour_kind(input int a, input int b);
      int row_a;
      int row_b;
      int col_a;
      int col_b;
      row_a = a / grid_cols;
      row_b = b / grid_cols;
      col_a = a % grid_cols;
      col_b = b % grid_cols;
      if (row_a == row_b && (col_a - col_b == 1 || col_b - col_a == 1)) begin
        return 1;
      end
      if (col_a == col_b && (row_a - row_b == 1 || row_b - row_a == 1)) begin
        return 2;
      end
      return 0;
    endfunction

    // Merge slot of a pair: rank of its tile with odd row + column
    function int seam_slot(input int a, input int b);
      int odd_tile;
      int rank;
      odd_tile = ((a / grid_cols + a % grid_cols) % 2 == 1) ? a : b;
      rank = 0;
      for (int t = 0; t < odd_tile; t++) begin
        if ((t / grid_cols + t % grid_cols) % 2 == 1) begin
          rank++;
        end
      end
      return rank;
    endfunction

    function logic [1:0] merged_side(input int tile, input int partner);
      if (neighbour_kind(tile, partner) == 1) begin
        return tile < partner ? SIDE_EAST : SIDE_WEST;
      end
      return tile < partner ? SIDE_SOUTH : SIDE_NORTH;
    endfunction

    // Projected state of a tile as a command at a round sees it: a merge whose E is before
    // the round has ended, SPLIT or not
    function projected_t state_at(input int tile, input round_t round);
      projected_t state;
      state = projected[tile];
      if (state.merge_open && round_after(round, state.merge_end)) begin
        state.merge_open = 1'b0;
        state.closed_valid = 1'b1;
        state.closed_partner = state.partner;
        state.closed_end = state.merge_end;
      end
      return state;
    endfunction

    // Close the merge of a tile on both of its tiles
    function void close_merge(input int tile, input round_t merge_end);
      int partner;
      partner = int'(projected[tile].partner);
      projected[tile].merge_open = 1'b0;
      projected[tile].closed_valid = 1'b1;
      projected[tile].closed_partner = tile_t'(partner);
      projected[tile].closed_end = merge_end;
      projected[partner].merge_open = 1'b0;
      projected[partner].closed_valid = 1'b1;
      projected[partner].closed_partner = tile_t'(tile);
      projected[partner].closed_end = merge_end;
    endfunction

    // Close an open merge of a tile that ended before a round. Both tiles also take E as
    // their last command round, as the SPLIT would have given them, so that the partner
    // takes no command at a round of the merge.
    function void close_ended(input int tile, input round_t round);
      int partner;
      round_t merge_end;
      if (projected[tile].merge_open && round_after(round, projected[tile].merge_end)) begin
        partner = int'(projected[tile].partner);
        merge_end = projected[tile].merge_end;
        close_merge(tile, merge_end);
        projected[tile].last_valid = 1'b1;
        projected[tile].last_round = merge_end;
        projected[partner].last_valid = 1'b1;
        projected[partner].last_round = merge_end;
      end
    endfunction

    // Last command round of a tile takes part in the check
    function bit last_round_counts(input int tile, input round_t current, input longint taken);
      bit pending;
      pending = projected[tile].last_valid || last_retire_cycle[tile] > taken;
      return pending && !round_reached(projected[tile].last_round, current);
    endfunction

    // Check one command in spec order; queue counts are those of the check cycle
    function error_e check(input cmd_word_t command, input round_t current, input logic [7:0] lead,
                           input longint taken);
      logic [3:0] opcode;
      int a;
      int b;
      int kind;
      bit two_tiles;
      bit uses_tile_b;
      bit uses_basis;
      projected_t state_a;
      projected_t state_b;
      round_t previous_round;
      opcode = command.opcode;
      a = int'(command.tile_a);
      b = int'(command.tile_b);
      check_closes = 1'b0;
      check_same_pair = 1'b0;

      if (opcode < OP_ALLOC || opcode > OP_FENCE) begin
        return ERR_BAD_OPCODE;
      end
      two_tiles = opcode == OP_MERGE || opcode == OP_SPLIT;
      if (two_tiles && !surgery_en) begin
        return ERR_UNSUPPORTED;
      end

      // Field checks
      uses_tile_b = two_tiles || opcode == OP_FENCE;
      uses_basis  = opcode <= OP_MEASURE;
      if (command.reserved != 0) return ERR_BAD_FIELD;
      if (!uses_tile_b && command.tile_b != 0) return ERR_BAD_FIELD;
      if (!uses_basis && command.basis != 0) return ERR_BAD_FIELD;
      if (opcode != OP_ALLOC && command.distance != 0) return ERR_BAD_FIELD;
      if (opcode != OP_MERGE && command.length != 0) return ERR_BAD_FIELD;
      if (a >= tile_count()) return ERR_BAD_FIELD;
      if (uses_tile_b && b >= tile_count()) return ERR_BAD_FIELD;
      if (command.basis > 1) return ERR_BAD_FIELD;
      if (two_tiles && a == b) return ERR_BAD_FIELD;
      if (opcode == OP_FRAME || opcode == OP_FENCE) begin
        return ERR_NONE;
      end

      // Distance and merge length
      if (opcode == OP_ALLOC && (int'(command.distance) % 2 == 0 ||
                                 int'(command.distance) < MIN_DISTANCE ||
                                 int'(command.distance) > MAX_DISTANCE)) begin
        return ERR_BAD_DISTANCE;
      end
      if (opcode == OP_MERGE && projected[a].live && projected[b].live &&
          projected[a].distance != projected[b].distance) begin
        return ERR_BAD_DISTANCE;
      end
      if (opcode == OP_MERGE) begin
        if (int'(command.length) < (projected[a].live ? int'(projected[a].distance) :
                                                          MIN_DISTANCE)) begin
          return ERR_BAD_FIELD;
        end
      end

      // Geometry
      if (two_tiles) begin
        kind = neighbour_kind(a, b);
        if (kind == 0) return ERR_NOT_ADJACENT;
        if (opcode == OP_MERGE && (kind == 2) == (command.basis == BASIS_Z)) return ERR_BAD_BASIS;
        if (opcode == OP_SPLIT && (kind == 1) == (command.basis == BASIS_Z)) return ERR_BAD_BASIS;
      end

      // Close the merges that a MERGE or MEASURE finds ended
      state_a = projected[a];
      state_b = two_tiles ? projected[b] : '0;
      if (opcode == OP_MERGE || opcode == OP_MEASURE) begin
        state_a = state_at(a, command.round);
        check_closes = state_a.merge_open != projected[a].merge_open;
      end
      if (opcode == OP_MERGE) begin
        state_b = state_at(b, command.round);
        check_closes |= state_b.merge_open != projected[b].merge_open;
      end

      // Tile state
      if (opcode != OP_ALLOC && !projected[a].live) return ERR_NOT_ALLOCATED;
      if (two_tiles && !projected[b].live) return ERR_NOT_ALLOCATED;
      if (opcode == OP_ALLOC && projected[a].live) return ERR_TILE_BUSY;
      if (opcode == OP_MERGE && (state_a.merge_open || state_b.merge_open)) begin
        return ERR_TILE_BUSY;
      end
      if (opcode == OP_MEASURE && state_a.merge_open) return ERR_TILE_BUSY;

      // The same pair again at E + 1, as seen from either tile's last closed merge
      previous_round = command.round - 1;
      if (opcode == OP_MERGE && ((state_a.closed_valid && int'(state_a.closed_partner) == b &&
                                  state_a.closed_end == previous_round) ||
                                 (state_b.closed_valid && int'(state_b.closed_partner) == a &&
                                  state_b.closed_end == previous_round))) begin
        check_same_pair = 1'b1;
        return ERR_TILE_BUSY;
      end
      if (opcode == OP_SPLIT) begin
        if (!projected[a].merge_open || !projected[b].merge_open ||
            int'(projected[a].partner) != b || int'(projected[b].partner) != a) begin
          return ERR_NOT_MERGED;
        end
        if (command.round != projected[a].merge_end) return ERR_NOT_MERGED;
      end

      // Rounds
      if (!round_in_lead_window(command.round, current, lead)) return ERR_PAST_ROUND;
      if (last_round_counts(
              a, current, taken
          ) && !round_after(
              command.round, projected[a].last_round
          )) begin
        return ERR_PAST_ROUND;
      end
      if (two_tiles && last_round_counts(
              b, current, taken
          ) && !round_after(
              command.round, projected[b].last_round
          )) begin
        return ERR_PAST_ROUND;
      end

      // Queue room
      if (queue[a].size() >= QUEUE_DEPTH) return ERR_QUEUE_FULL;
      if (two_tiles && queue[b].size() >= QUEUE_DEPTH) return ERR_QUEUE_FULL;
      return ERR_NONE;
    endfunction

    // Apply an accepted command to the projected state
    function void accept(input cmd_word_t command);
      int a;
      int b;
      a = int'(command.tile_a);
      b = int'(command.tile_b);
      if (command.opcode == OP_FRAME || command.opcode == OP_FENCE) begin
        return;
      end
      // Close the merges that ended before the round, as the SPLIT would have
      if (command.opcode == OP_MERGE || command.opcode == OP_MEASURE) begin
        close_ended(a, command.round);
      end
      if (command.opcode == OP_MERGE) begin
        close_ended(b, command.round);
      end
      case (command.opcode)
        OP_ALLOC: begin
          projected[a].live = 1'b1;
          projected[a].distance = command.distance;
          projected[a].merge_open = 1'b0;
        end
        OP_MERGE: begin
          projected[a].merge_open = 1'b1;
          projected[a].partner = tile_t'(b);
          projected[a].merge_end = command.round + round_t'(command.length);
          projected[b].merge_open = 1'b1;
          projected[b].partner = tile_t'(a);
          projected[b].merge_end = command.round + round_t'(command.length);
        end
        OP_SPLIT: begin
          close_merge(a, command.round);
        end
        default: begin
          projected[a].live = 1'b0;
        end
      endcase
      projected[a].last_valid = 1'b1;
      projected[a].last_round = command.round;
      if (command.opcode == OP_MERGE || command.opcode == OP_SPLIT) begin
        projected[b].last_valid = 1'b1;
        projected[b].last_round = command.round;
      end
    endfunction

    // Queue an accepted timed command on every tile that it names
    function void enqueue(input cmd_word_t command);
      int a;
      int b;
      bit two_tiles;
      layout_entry_t entry;
      a = int'(command.tile_a);
      b = int'(command.tile_b);
      if (command.opcode == OP_FRAME || command.opcode == OP_FENCE) begin
        return;
      end
      two_tiles = command.opcode == OP_MERGE || command.opcode == OP_SPLIT;
      entry = '0;
      entry.opcode = command.opcode;
      entry.round = command.round;
      entry.basis = command.basis;
      if (command.opcode == OP_ALLOC) entry.distance = command.distance;
      if (command.opcode == OP_MERGE) entry.merge_end = command.round + round_t'(command.length);
      entry.partner = two_tiles ? tile_t'(b) : '0;
      queue[a].push_back(entry);
      if (two_tiles) begin
        entry.partner = tile_t'(a);
        queue[b].push_back(entry);
      end
    endfunction

    // Retire last command rounds that the current round has reached
    function void retire(input round_t current, input longint cycle);
      for (int t = 0; t < NUM_TILES; t++) begin
        if (projected[t].last_valid && round_reached(projected[t].last_round, current)) begin
          projected[t].last_valid = 1'b0;
          last_retire_cycle[t] = cycle;
        end
      end
    endfunction

    // Would a promote request for round r move the shadow record
    function bit promote_due(input int tile, input round_t round);
      return queue[tile].size() != 0 && round_reached(queue[tile][0].round, round);
    endfunction

    // Move the shadow record into the active record
    function layout_entry_t promote(input int tile);
      layout_entry_t entry;
      entry = queue[tile].pop_front();
      case (entry.opcode)
        OP_ALLOC: begin
          active[tile].live = 1'b1;
          active[tile].distance = entry.distance;
          active[tile].basis = entry.basis;
          active[tile].first_round = entry.round;
          active[tile].merge_valid = 1'b0;
          active[tile].split_valid = 1'b0;
          active[tile].readout_valid = 1'b0;
        end
        OP_MERGE: begin
          active[tile].merge_valid = 1'b1;
          active[tile].split_valid = 1'b0;
          active[tile].partner = entry.partner;
          active[tile].merged_side = merged_side(tile, int'(entry.partner));
          active[tile].seam_owner = tile < int'(entry.partner);
          active[tile].seam_slot = 2'(seam_slot(tile, int'(entry.partner)));
          active[tile].merge_basis = entry.basis;
          active[tile].merge_start = entry.round;
          active[tile].merge_end = entry.merge_end;
        end
        OP_SPLIT: begin
          active[tile].split_valid = 1'b1;
          active[tile].split_basis = entry.basis;
        end
        default: begin
          active[tile].readout_valid = 1'b1;
          active[tile].readout_basis = entry.basis;
          active[tile].readout_round = entry.round;
        end
      endcase
      return entry;
    endfunction

    // Live range of the active patch, else of the first queued ALLOC
    function link_view_t link_view(input int tile);
      link_view_t view;
      view = '0;
      if (active[tile].live && !active[tile].readout_valid) begin
        view.live = 1'b1;
        view.alloc_round = active[tile].first_round;
      end else begin
        for (int i = 0; i < queue[tile].size(); i++) begin
          if (queue[tile][i].opcode == OP_ALLOC) begin
            view.live = 1'b1;
            view.alloc_round = queue[tile][i].round;
            break;
          end
        end
      end
      for (int i = 0; i < queue[tile].size(); i++) begin
        if (queue[tile][i].opcode == OP_MEASURE) begin
          view.measure_valid = 1'b1;
          view.measure_round = queue[tile][i].round;
          break;
        end
      end
      view.later = later_patches(tile);
      return view;
    endfunction

    // Patches opened by queued ALLOCs, less the one that the first live range already shows
    function link_patch_t [LATER_PATCHES-1:0] later_patches(input int tile);
      link_patch_t patches[$];
      link_patch_t patch;
      link_patch_t [LATER_PATCHES-1:0] later;
      foreach (queue[tile][i]) begin
        if (queue[tile][i].opcode == OP_ALLOC) begin
          patch = '0;
          patch.valid = 1'b1;
          patch.alloc_round = queue[tile][i].round;
          patches.push_back(patch);
        end else if (queue[tile][i].opcode == OP_MEASURE && patches.size() != 0) begin
          patches[$].measure_valid = 1'b1;
          patches[$].measure_round = queue[tile][i].round;
        end
      end
      if (!(active[tile].live && !active[tile].readout_valid) && patches.size() != 0) begin
        void'(patches.pop_front());
      end
      later = '0;
      foreach (patches[p]) begin
        if (p < LATER_PATCHES) begin
          later[p] = patches[p];
        end
      end
      return later;
    endfunction
  endclass

  // Control processor: commands mostly valid for the projected state, some broken
  class psc_cmd_source;
    psc_cmd_model model;
    int span;

    function new(input psc_cmd_model model);
      this.model = model;
      span = 40;
    endfunction

    // First round that a command for these tiles may name, plus a random skew
    function round_t pick_round(input int a, input int b, input round_t current,
                                input logic [7:0] lead);
      round_t base;
      int pick;
      base = current + round_t'(lead) + 1;
      foreach (model.projected[t]) begin
        if ((t == a || t == b) && model.projected[t].last_valid && !round_after(
                base, model.projected[t].last_round
            ) && !round_reached(
                model.projected[t].last_round, current
            )) begin
          base = model.projected[t].last_round + 1;
        end
      end
      pick = $urandom_range(99);
      if (pick < 60) return base + round_t'($urandom_range(3));
      if (pick < 90) return base + round_t'($urandom_range(12));
      return base + round_t'($urandom_range(span));
    endfunction

    function int random_distance();
      int pick;
      pick = $urandom_range(9);
      if (pick < 4) return 3;
      if (pick < 7) return 5;
      return 2 * $urandom_range(3, 6) + 1;
    endfunction

    function int random_neighbour(input int tile);
      int candidates[$];
      for (int t = 0; t < model.tile_count(); t++) begin
        if (model.neighbour_kind(tile, t) != 0) candidates.push_back(t);
      end
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction

    // A MERGE or MEASURE of a merged tile at or after E, with the SPLIT left out
    function cmd_word_t after_merge(input int tile, input projected_t state, input round_t current,
                                    input logic [7:0] lead);
      int other;
      int kind;
      int pick;
      int candidates[$];
      round_t round;
      round_t base;
      pick = $urandom_range(99);
      if (pick < 35) begin
        round = state.merge_end + 1;
      end else if (pick < 55) begin
        round = state.merge_end + 2;
      end else if (pick < 65) begin
        round = state.merge_end;
      end else begin
        round = state.merge_end + 1 + round_t'($urandom_range(12));
        base = pick_round(tile, tile, current, lead);
        if (round_after(base, round)) round = base;
      end
      if ($urandom_range(99) < 40) begin
        return measure_command(tile, 2'($urandom_range(1)), round);
      end

      // A live neighbour of the same distance with queue room and no merge at the round, the
      // old partner too
      for (int t = 0; t < model.tile_count(); t++) begin
        if (model.neighbour_kind(tile, t) != 0 && model.projected[t].live &&
            model.projected[t].distance == state.distance &&
            model.queue[t].size() < QUEUE_DEPTH &&
            (t == int'(state.partner) || !model.state_at(t, round).merge_open)) begin
          candidates.push_back(t);
        end
      end
      other = candidates.size() != 0 ? candidates[$urandom_range(candidates.size()-1)] :
          random_neighbour(tile);
      kind = model.neighbour_kind(tile, other);
      if ($urandom_range(1) == 1) begin
        return merge_command(other, tile, kind == 1 ? BASIS_Z : BASIS_X,
                             int'(state.distance) + $urandom_range(3), round);
      end
      return merge_command(tile, other, kind == 1 ? BASIS_Z : BASIS_X,
                           int'(state.distance) + $urandom_range(3), round);
    endfunction

    // A command that the projected state should accept
    function cmd_word_t planned(input round_t current, input logic [7:0] lead);
      int tile;
      int other;
      int kind;
      int candidates[$];
      projected_t state;
      // Prefer a tile with room in its queue
      for (int attempt = 0; attempt < 4; attempt++) begin
        tile = $urandom_range(model.tile_count() - 1);
        if (model.queue[tile].size() < QUEUE_DEPTH) break;
      end
      state = model.projected[tile];
      if (!state.live) begin
        return alloc_command(tile, random_distance(), 2'($urandom_range(1)),
                             pick_round(tile, tile, current, lead));
      end
      if (state.merge_open) begin
        if ($urandom_range(99) < 35) begin
          return after_merge(tile, state, current, lead);
        end
        other = int'(state.partner);
        kind  = model.neighbour_kind(tile, other);
        return split_command(tile, other, kind == 1 ? BASIS_X : BASIS_Z, state.merge_end);
      end
      // The pair of the last closed merge again at E + 1 or E + 2, while those lie ahead
      other = int'(state.closed_partner);
      if (model.surgery_en && state.closed_valid && model.projected[other].live &&
          round_after(state.closed_end + 1, current + round_t'(lead)) &&
          $urandom_range(99) < 30) begin
        kind = model.neighbour_kind(tile, other);
        return merge_command(tile, other, kind == 1 ? BASIS_Z : BASIS_X,
                             int'(state.distance) + $urandom_range(3),
                             state.closed_end + 1 + round_t'($urandom_range(1)));
      end
      if (model.surgery_en && $urandom_range(99) < 60) begin
        for (int t = 0; t < model.tile_count(); t++) begin
          if (model.neighbour_kind(
                  tile, t
              ) != 0 && model.projected[t].live && !model.projected[t].merge_open &&
                  model.projected[t].distance == state.distance) begin
            candidates.push_back(t);
          end
        end
        if (candidates.size() != 0) begin
          other = candidates[$urandom_range(candidates.size()-1)];
          kind  = model.neighbour_kind(tile, other);
          return merge_command(
              tile,
              other,
              kind == 1 ? BASIS_Z : BASIS_X,
              int'(state.distance) + $urandom_range(
                  3
              ),
              pick_round(
                  tile, other, current, lead)
          );
        end
        other = random_neighbour(tile);
        if (!model.projected[other].live) begin
          return alloc_command(
              other,
              int'(state.distance),
              2'($urandom_range(
                  1
              )),
              pick_round(
                  other, other, current, lead)
          );
        end
      end
      return measure_command(tile, 2'($urandom_range(1)), pick_round(tile, tile, current, lead));
    endfunction

    // Any opcode with fields in range, whatever the state
    function cmd_word_t loose(input round_t current, input logic [7:0] lead);
      logic [3:0] opcode;
      int tile_a;
      int tile_b;
      round_t round;
      if (model.surgery_en) begin
        opcode = 4'($urandom_range(int'(OP_ALLOC), int'(OP_FENCE)));
      end else begin
        opcode = $urandom_range(1) == 0 ? OP_ALLOC : OP_MEASURE;
      end
      tile_a = $urandom_range(model.tile_count() - 1);
      tile_b = $urandom_range(1) == 1 ? random_neighbour(tile_a) :
          $urandom_range(model.tile_count() - 1);
      round = current + round_t'(lead) + round_t'($urandom_range(20)) - 2;
      case (opcode)
        OP_ALLOC: return alloc_command(tile_a, random_distance(), 2'($urandom_range(1)), round);
        OP_MERGE:
        return merge_command(tile_a, tile_b, 2'($urandom_range(1)), $urandom_range(2, 15), round);
        OP_SPLIT: return split_command(tile_a, tile_b, 2'($urandom_range(1)), round);
        OP_MEASURE: return measure_command(tile_a, 2'($urandom_range(1)), round);
        OP_FRAME: return frame_command(tile_a, round_t'($urandom));
        default:
        return fence_command(tile_a, $urandom_range(1) == 1 ? tile_a : tile_b, round_t'($urandom));
      endcase
    endfunction

    // Break one rule of a command
    function cmd_word_t mutate(input cmd_word_t command, input round_t current,
                               input logic [7:0] lead);
      case ($urandom_range(
          13
      ))
        0: command.reserved[$urandom_range(7)] = 1'b1;
        1: command.tile_b = 4'($urandom_range(1, 15));
        2: command.length = 6'($urandom_range(1, 63));
        3: command.distance = 4'($urandom_range(15));
        4: command.tile_a = 4'($urandom_range(8, 15));
        5: command.basis = 2'($urandom_range(2, 3));
        6: command.tile_b = command.tile_a;
        7: command.round = current + round_t'(lead) - round_t'($urandom_range(3));
        8: command.round = command.round - round_t'($urandom_range(1, 4));
        9: command.round = command.round + 1;
        10: command.opcode = 4'($urandom_range(1) == 1 ? 0 : $urandom_range(7, 15));
        11: command.basis = ~command.basis & 2'b01;
        // Anywhere from the horizon to the wrap, also more than 2^23 ahead
        12:
        command.round = current + HORIZON_ROUNDS +
            round_t'($urandom_range(8, 3 * int'(HORIZON_ROUNDS) - 1));
        default: command.opcode = 4'($urandom_range(int'(OP_ALLOC), int'(OP_FENCE)));
      endcase
      return command;
    endfunction

    // A planned command a few rounds before or at and beyond the horizon. The round
    // drifts closer to current until the transfer, so both sides stay covered.
    function cmd_word_t near_horizon(input round_t current, input logic [7:0] lead);
      cmd_word_t command;
      command = planned(current, lead);
      if ($urandom_range(1) == 1) begin
        command.round = current + HORIZON_ROUNDS - round_t'($urandom_range(1, 8));
      end else begin
        command.round = current + HORIZON_ROUNDS + round_t'($urandom_range(0, 8));
      end
      return command;
    endfunction

    function cmd_word_t next(input round_t current, input logic [7:0] lead);
      int pick;
      cmd_word_t command;
      pick = $urandom_range(199);
      if (pick < 2) begin
        command = near_horizon(current, lead);
      end else if (pick < 110) begin
        command = planned(current, lead);
      end else if (pick < 128) begin
        command = $urandom_range(1) == 1 ? frame_command($urandom_range(7), round_t'($urandom)) :
            fence_command($urandom_range(7), $urandom_range(7), round_t'($urandom));
      end else if (pick < 160) begin
        command = mutate(planned(current, lead), current, lead);
      end else if (pick < 192) begin
        command = loose(current, lead);
      end else begin
        command = {$urandom, $urandom};
      end
      command.id = 8'($urandom);
      return command;
    endfunction
  endclass

endpackage
