// Top-level bench classes

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package psc_tb_top_pkg;
  import psc_pkg::*;

  localparam int unsigned RoundCycles = 480;
  localparam int unsigned DrainRounds = 20;
  localparam int unsigned FailureLimit = 30;
  localparam int unsigned FaultLogDepth = 16;

  // A FRAME sent this soon after a commit handshake may still see the frame before that commit
  localparam longint FrameCommitMargin = 32;

  typedef logic [PKT_BITS-1:0] packet_bits_t;

  // Register port, manager side
  typedef struct packed {
    logic awvalid;
    logic [CSR_ADDR_W-1:0] awaddr;
    logic wvalid;
    logic [CSR_DATA_W-1:0] wdata;
    logic [3:0] wstrb;
    logic bready;
    logic arvalid;
    logic [CSR_ADDR_W-1:0] araddr;
    logic rready;
  } csr_request_t;

  // Number given by a plusarg, or a default where the run gives none
  function automatic longint plusarg_number(string name, longint default_value);
    longint value;
    if (!$value$plusargs({name, "=%d"}, value)) begin
      value = default_value;
    end
    return value;
  endfunction

  // Text given by a plusarg that the run needs
  function automatic string plusarg_text(string name, string usage);
    string value;
    if (!$value$plusargs({name, "=%s"}, value)) begin
      $fatal(1, "FAIL: no +%s=%s", name, usage);
    end
    return value;
  endfunction

  // Check counts and failures of the whole run
  class report_c;
    static int unsigned checks = 0;
    static int unsigned failures = 0;
    static longint cycle = 0;

    static function void fail(string what);
      failures++;
      $display("ERROR: cycle %0d: %s", cycle, what);
      if (failures >= FailureLimit) begin
        $fatal(1, "FAIL: stopped after %0d failures", failures);
      end
    endfunction

    // Print the verdict of the run and end it
    static function void finish();
      if (failures == 0 && checks > 0) begin
        $display("PASS: %0d checks", checks);
        $finish;
      end else begin
        $fatal(1, "FAIL: %0d of %0d checks failed", failures, checks);
      end
    endfunction

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        fail(what);
      end
    endfunction

    static function void check_equal(string what, logic [63:0] seen, logic [63:0] expected);
      check(seen === expected, $sformatf("%s: saw %0h, expected %0h", what, seen, expected));
    endfunction
  endclass

  // A command waits for the FENCE token of command after_id when after_id is not negative
  typedef struct {
    int unsigned send_round;
    int after_id;
    logic [CMD_W-1:0] word;
  } cmd_rec_t;

  typedef struct {
    int unsigned tile;
    round_t round;
    packet_bits_t bits;
  } pkt_rec_t;

  // Register write that goes out before the commands of its send round
  typedef struct {
    int unsigned send_round;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] data;
  } csr_rec_t;

  typedef struct {
    round_t first_round;
    int unsigned layers;
    int unsigned commit_layers;
    bit final_window;
  } window_rec_t;

  // Seam window and the last layer that its deadlines count from
  typedef struct {
    round_t first_round;
    round_t deadline_layer;
  } seam_deadline_t;

  // Late, hard and end rounds of a tile or seam window from the model's deadline plan;
  // end_round is the abort round of an aborted window and the earliest commit round of any
  // other
  typedef struct {
    bit seam;
    int unsigned tile;
    round_t first_round;
    round_t late_round;
    round_t hard_round;
    round_t end_round;
    bit aborted;
  } window_deadline_t;

  // Seam window commit record: owner, rounds, and the two parities that the frame unit takes
  typedef struct {
    int unsigned owner;
    round_t first_round;
    int unsigned commit_layers;
    bit final_window;
    bit outcome_cut;
    bit byproduct;
  } seam_rec_t;

  // Carry rows into and out of a committed seam window, bit k for seam or chain node k
  typedef struct {
    int unsigned owner;
    round_t first_round;
    logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] carry_in;
    logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] carry_out;
  } seam_carry_rec_t;

  // Merge of the plan; distance comes from the owner's last ALLOC at or before S
  typedef struct {
    int unsigned id;
    int unsigned owner;
    int unsigned partner;
    bit vertical;
    round_t start;
    round_t stop;
    int unsigned distance;
  } merge_rec_t;

  // Byproduct of a split at E into the owner's frame, and the owner's seam record that ends
  // the merge (-1 when the merge has none)
  typedef struct {
    int unsigned owner;
    round_t stop;
    bit z;
    bit x;
    int final_seam;
  } byproduct_rec_t;

  typedef struct {
    round_t through;
    bit live;
    bit untrusted;
    bit z;
    bit x;
  } frame_state_t;

  // RAM kinds of the upset injector; the index names the tile or seam engine, times two plus
  // the graph for the decoders' RAMs
  typedef enum int unsigned {
    UPSET_BANK,
    UPSET_SEAM_STORE,
    UPSET_NODE,
    UPSET_PEEL,
    UPSET_QUEUE,
    UPSET_PARKED,
    UPSET_SEAM_NODE,
    UPSET_SEAM_PEEL,
    UPSET_SEAM_QUEUE,
    UPSET_SEAM_PARKED,
    UPSET_DEFECTS,
    UPSET_TOUCHED,
    UPSET_SEAM_DEFECTS,
    UPSET_SEAM_TOUCHED
  } upset_kind_e;
  localparam int unsigned NUM_UPSET_KINDS = 14;
  localparam string UpsetKindNames[NUM_UPSET_KINDS] = '{
      "bank", "seam_store", "node", "peel", "queue", "parked", "seam_node", "seam_peel",
      "seam_queue", "seam_parked", "defects", "touched", "seam_defects", "seam_touched"};

  // Flip at the cycle, after the next write of the word from the cycle on, after every such
  // write until a read has seen the word, as sticky on the first word written from the cycle
  // on, whatever the address field says, or after the next read of the word from the cycle on
  typedef enum int unsigned {
    UPSET_NOW,
    UPSET_WRITE,
    UPSET_STICKY,
    UPSET_FIRST,
    UPSET_READ
  } upset_mode_e;
  localparam string UpsetModeNames[5] = '{"now", "write", "sticky", "first", "read"};

  // One upset: bits is the mask of flipped bits, cycle counts from the START write
  typedef struct {
    upset_kind_e kind;
    int unsigned index;
    int unsigned address;
    logic [63:0] bits;
    longint cycle;
    upset_mode_e mode;
    bit random;
    int unsigned placed;
    int unsigned reads;
    longint first_read;
    longint last_read;
  } upset_t;

  function automatic bit upset_kind_seam(upset_kind_e kind);
    return kind inside {UPSET_SEAM_STORE, UPSET_SEAM_NODE, UPSET_SEAM_PEEL, UPSET_SEAM_QUEUE,
                        UPSET_SEAM_PARKED, UPSET_SEAM_DEFECTS, UPSET_SEAM_TOUCHED};
  endfunction

  function automatic string upset_text(upset_t item);
    return $sformatf("%s:%0d:%0d:%0h:%0d:%s", UpsetKindNames[item.kind], item.index,
                     item.address, item.bits, item.cycle, UpsetModeNames[item.mode]);
  endfunction

  // Read kind:index:address:bits:cycle[:mode], decimal but bits, which is a hex mask
  function automatic bit parse_upset(input string text, output upset_t item);
    string fields[$];
    int start;
    int count;
    int unsigned value;
    bit found;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ":") begin
        fields.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
    if (!(fields.size() inside {5, 6})) begin
      return 1'b0;
    end
    found = 1'b0;
    for (int k = 0; k < NUM_UPSET_KINDS; k++) begin
      if (fields[0] == UpsetKindNames[k]) begin
        item.kind = upset_kind_e'(k);
        found = 1'b1;
      end
    end
    item.mode = UPSET_NOW;
    if (fields.size() == 6) begin
      found &= fields[5] inside {"now", "write", "sticky", "first", "read"};
      item.mode = fields[5] == "write" ? UPSET_WRITE : fields[5] == "sticky" ? UPSET_STICKY :
          fields[5] == "first" ? UPSET_FIRST : fields[5] == "read" ? UPSET_READ : UPSET_NOW;
    end
    count = $sscanf(fields[1], "%d", item.index);
    count += $sscanf(fields[2], "%d", item.address);
    count += $sscanf(fields[3], "%h", item.bits);
    count += $sscanf(fields[4], "%d", item.cycle);
    item.random = 1'b0;
    item.placed = 0;
    item.reads = 0;
    item.first_read = -1;
    item.last_read = -1;
    return found && count == 4;
  endfunction

  // Expected fault record; round_any accepts the first round of any window of the tile
  typedef struct {
    int unsigned kind;
    int unsigned tile;
    round_t round;
    bit round_any;
  } fault_expect_t;

  // Split a line at single spaces
  function automatic void split_fields(input string line, output string fields[$]);
    int start;
    fields.delete();
    start = 0;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " ") begin
        fields.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Read n decimal fields from fields[first] on; every field must be digits only
  function automatic bit read_decimals(input string fields[$], input int first, input int n,
                                       output int unsigned value[]);
    value = new[n];
    if (fields.size() < first + n) begin
      return 1'b0;
    end
    for (int i = 0; i < n; i++) begin
      if (fields[first+i].len() == 0 || fields[first+i].len() > 9) begin
        return 1'b0;
      end
      for (int c = 0; c < fields[first+i].len(); c++) begin
        if (!(fields[first+i][c] inside {["0" : "9"]})) begin
          return 1'b0;
        end
      end
      value[i] = fields[first+i].atoi();
    end
    return 1'b1;
  endfunction

  // Test that value[first] to value[last] are all 0 or 1
  function automatic bit flags_only(int unsigned value[], int first, int last);
    for (int i = first; i <= last; i++) begin
      if (value[i] > 1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic longint tile_round_key(int unsigned tile, round_t round);
    return (longint'(tile) << ROUND_W) | longint'(round);
  endfunction

  // Key of one committed flip: graph, node address and edge index
  function automatic int unsigned correction_key(int unsigned graph, int unsigned node,
                                                 int unsigned edge_index);
    return (graph << 20) | (node << 4) | edge_index;
  endfunction

  // Every field of a tile window's commit record
  function automatic string commit_text(commit_rec_t record);
    return $sformatf(
        "tile %0d first round %0d, %0d layers, final %0d, cuts x/z %b, segment %0d at layer %0d, late cuts x/z %b, facing %0d, offsets x/z %b, high cuts x/z %b, late high cuts x/z %b",
        record.tile, record.first_round, record.commit_layers, record.final_window,
        record.cut_parity, record.segment_valid, record.segment_layer, record.cut_parity_late,
        record.facing_parity, record.offset_parity, record.cut_high, record.cut_high_late);
  endfunction

  // Scenario file: every record, read before the run starts
  class scenario_c;
    string path;
    bit variant_seen;
    bit surgery_en;
    int unsigned rounds;
    bit rounds_seen;
    bit expect_hold;
    cmd_rec_t cmds[$];
    pkt_rec_t pkts[$];
    logic [RESULT_W-1:0] results[$];
    logic [RESULT_W-1:0] frame_words[$];
    frame_state_t frames[NUM_TILES][$];
    commit_rec_t commits[NUM_TILES][$];
    seam_rec_t seams[NUM_TILES][$];
    merge_rec_t merges[$];
    byproduct_rec_t byproducts[NUM_TILES][$];
    bit corrupt_keys[longint];
    bit drop_keys[longint];
    bit corrupt_all_keys[longint];
    bit erase_keys[longint];
    string upsets[$];
    bit check_faults;
    fault_expect_t faults[$];
    longint counters[int];
    longint counters_min[int];
    window_rec_t window_plan[NUM_TILES][$];
    seam_deadline_t seam_deadlines[NUM_TILES][$];
    window_deadline_t window_deadlines[$];
    int unsigned windows;
    csr_rec_t csrs[$];
    int expect_aborts;

    // Seam windows of the file's seam_carry and seam_correction records, by owner and first
    // round, and whether a carried window must move to the other seam decoder
    seam_carry_rec_t seam_carries[$];
    bit seam_corrections[longint][int unsigned];
    bit seam_handover = 1'b0;

    function new(string path);
      this.path = path;
      variant_seen = 1'b0;
      surgery_en = 1'b0;
      rounds = 0;
      rounds_seen = 1'b0;
      expect_hold = 1'b0;
      windows = 0;
      expect_aborts = -1;
      check_faults = 1'b0;
    endfunction

    function void bad_line(int number, string line, string why);
      report_c::fail($sformatf("%s line %0d: %s: '%s'", path, number, why, line));
    endfunction

    // Read the whole file; every line that does not parse is a failure
    function bit load();
      int fd;
      int number;
      string line;
      string fields[$];
      fd = $fopen(path, "r");
      if (fd == 0) begin
        report_c::fail($sformatf("cannot open scenario %s", path));
        return 1'b0;
      end
      number = 0;
      while ($fgets(line, fd) != 0) begin
        number++;
        // Compare byte codes: the simulator reads the literal "\r" as the letter r
        while (line.len() != 0 && (line[line.len()-1] == 8'h0a || line[line.len()-1] == 8'h0d)) begin
          line = line.substr(0, line.len() - 2);
        end
        if (line.len() == 0 || line[0] == "#") begin
          continue;
        end
        split_fields(line, fields);
        parse(number, line, fields);
      end
      $fclose(fd);
      if (!variant_seen) begin
        report_c::fail($sformatf("%s: no variant record", path));
      end
      if (!rounds_seen) begin
        report_c::fail($sformatf("%s: no rounds record", path));
      end
      check_references();
      check_merges();
      pkts.sort() with ((longint'(item.round) << 8) | longint'(item.tile));
      return variant_seen && rounds_seen;
    endfunction

    // Check that every held command and every exact FRAME word names a command of the file
    function void check_references();
      int found;
      cmd_word_t command;
      result_word_t reply;
      foreach (cmds[i]) begin
        if (cmds[i].after_id < 0) begin
          continue;
        end
        found = 0;
        for (int j = 0; j < i; j++) begin
          command = cmds[j].word;
          if (command.opcode == OP_FENCE && int'(command.id) == cmds[i].after_id) begin
            found++;
          end
        end
        if (found != 1) begin
          report_c::fail($sformatf("%s: command %016h waits for id %0d, which is not one earlier FENCE",
                                   path, cmds[i].word, cmds[i].after_id));
        end
      end
      foreach (frame_words[i]) begin
        reply = frame_words[i];
        found = 0;
        foreach (cmds[j]) begin
          command = cmds[j].word;
          if (command.opcode == OP_FRAME && command.id == reply.id) begin
            found++;
          end
        end
        if (found != 1) begin
          report_c::fail($sformatf("%s: frame_exact %016h names no single FRAME command", path,
                                   frame_words[i]));
        end
      end
    endfunction

    // Give every merge the distance of its owner and check that every seam record has a merge
    function void check_merges();
      cmd_word_t command;
      foreach (merges[i]) begin
        foreach (cmds[j]) begin
          command = cmds[j].word;
          if (command.opcode == OP_ALLOC && int'(command.tile_a) == merges[i].owner &&
              command.round <= merges[i].start) begin
            merges[i].distance = command.distance;
          end
        end
        if (merges[i].distance == 0) begin
          report_c::fail($sformatf("%s: merge id %0d of tile %0d at round %0d has no earlier ALLOC",
                                   path, merges[i].id, merges[i].owner, merges[i].start));
        end
      end
      for (int t = 0; t < NUM_TILES; t++) begin
        for (int j = 0; j < seams[t].size(); j++) begin
          if (merge_of_seam(seams[t][j]) < 0) begin
            report_c::fail($sformatf("%s: seam record of tile %0d at round %0d lies in no merge",
                                     path, t, seams[t][j].first_round));
          end
        end
        for (int i = 0; i < byproducts[t].size(); i++) begin
          for (int j = 0; j < seams[t].size(); j++) begin
            if (seams[t][j].final_window && merge_of_seam(seams[t][j]) >= 0 &&
                merges[merge_of_seam(seams[t][j])].stop == byproducts[t][i].stop) begin
              byproducts[t][i].final_seam = j;
            end
          end
        end
      end
    endfunction

    // Merge whose rounds S to E hold a seam window's first round
    function int merge_of_seam(seam_rec_t record);
      foreach (merges[i]) begin
        if (merges[i].owner == record.owner && record.first_round >= merges[i].start &&
            record.first_round <= merges[i].stop) begin
          return i;
        end
      end
      return -1;
    endfunction

    function void parse(int number, string line, string fields[$]);
      int unsigned value[];
      string name;
      name = fields[0];
      case (name)
        "variant": begin
          if (fields.size() != 2 || !(fields[1] inside {"A", "B"})) begin
            bad_line(number, line, "expected 'variant A' or 'variant B'");
            return;
          end
          variant_seen = 1'b1;
          surgery_en = fields[1] == "A";
        end
        "rounds": begin
          if (fields.size() != 2 || !read_decimals(fields, 1, 1, value)) begin
            bad_line(number, line, "expected 'rounds N'");
            return;
          end
          rounds = value[0];
          rounds_seen = 1'b1;
        end
        "expect_hold": begin
          if (fields.size() != 2 || !read_decimals(fields, 1, 1, value) || value[0] > 1) begin
            bad_line(number, line, "expected 'expect_hold 0|1'");
            return;
          end
          expect_hold = value[0] == 1;
        end
        "expect_aborts": begin
          if (fields.size() != 2 || !read_decimals(fields, 1, 1, value)) begin
            bad_line(number, line, "expected 'expect_aborts N'");
            return;
          end
          expect_aborts = value[0];
        end
        "csr": begin
          csr_rec_t record;
          int count;
          if (fields.size() != 4 || !read_decimals(fields, 1, 1, value) ||
              fields[2].len() > CSR_ADDR_W / 4 || fields[3].len() > CSR_DATA_W / 4) begin
            bad_line(number, line, "expected 'csr send_round address data'");
            return;
          end
          record.send_round = value[0];
          count = $sscanf(fields[2], "%h", record.addr);
          count += $sscanf(fields[3], "%h", record.data);
          if (count != 2 || record.addr[1:0] != 2'b00) begin
            bad_line(number, line, "unreadable field");
            return;
          end
          if (csrs.size() != 0 && csrs[$].send_round > record.send_round) begin
            bad_line(number, line, "csr send rounds go backwards");
            return;
          end
          csrs.push_back(record);
        end
        "cmd": begin
          cmd_rec_t record;
          if (fields.size() != 3 || !read_decimals(fields, 1, 1, value) ||
              fields[2].len() != 16 || $sscanf(fields[2], "%h", record.word) != 1) begin
            bad_line(number, line, "expected 'cmd send_round word'");
            return;
          end
          record.send_round = value[0];
          record.after_id = -1;
          cmds.push_back(record);
        end
        "cmd_after": begin
          cmd_rec_t record;
          if (fields.size() != 4 || !read_decimals(fields, 1, 2, value) || value[1] > 255 ||
              fields[3].len() != 16 || $sscanf(fields[3], "%h", record.word) != 1) begin
            bad_line(number, line, "expected 'cmd_after send_round fence_id word'");
            return;
          end
          record.send_round = value[0];
          record.after_id = value[1];
          cmds.push_back(record);
        end
        "frame_exact": begin
          logic [RESULT_W-1:0] word;
          if (fields.size() != 2 || fields[1].len() != 16 || $sscanf(fields[1], "%h", word) != 1)
          begin
            bad_line(number, line, "expected 'frame_exact word'");
            return;
          end
          if (word[63:60] != RES_FRAME) begin
            bad_line(number, line, "frame_exact word is not of kind FRAME");
            return;
          end
          frame_words.push_back(word);
        end
        "pkt": begin
          pkt_rec_t record;
          logic [SYN_DATA_W-1:0] beat;
          if (fields.size() != 7 || !read_decimals(fields, 1, 2, value) ||
              value[0] >= NUM_TILES) begin
            bad_line(number, line, "expected 'pkt tile round beat0 beat1 beat2 beat3'");
            return;
          end
          record.tile = value[0];
          record.round = round_t'(value[1]);
          for (int b = 0; b < PKT_BEATS; b++) begin
            if (fields[3+b].len() != SYN_DATA_W / 4 || $sscanf(fields[3+b], "%h", beat) != 1)
            begin
              bad_line(number, line, "beat is not 32 hex digits");
              return;
            end
            record.bits[SYN_DATA_W*b+:SYN_DATA_W] = beat;
          end
          pkts.push_back(record);
        end
        "result": begin
          logic [RESULT_W-1:0] word;
          if (fields.size() != 2 || fields[1].len() != 16 || $sscanf(fields[1], "%h", word) != 1)
          begin
            bad_line(number, line, "expected 'result word'");
            return;
          end
          if (!(word[63:60] inside {RES_OUTCOME, RES_FENCE, RES_ERROR})) begin
            bad_line(number, line, "result kind is not OUTCOME, FENCE or ERROR");
            return;
          end
          results.push_back(word);
        end
        "frame": begin
          frame_state_t state;
          if (fields.size() != 7 || !read_decimals(fields, 1, 6, value) ||
              value[0] >= NUM_TILES || !flags_only(value, 2, 5)) begin
            bad_line(number, line, "expected 'frame tile through live untrusted z x'");
            return;
          end
          state.through = round_t'(value[1]);
          state.live = value[2][0];
          state.untrusted = value[3][0];
          state.z = value[4][0];
          state.x = value[5][0];
          frames[value[0]].push_back(state);
        end
        "commit": begin
          commit_rec_t record;
          if (fields.size() != 18 || !read_decimals(fields, 1, 17, value) ||
              value[0] >= NUM_TILES || value[2] > MAX_LAYERS || value[7] >= MAX_LAYERS ||
              !flags_only(value, 3, 6) || !flags_only(value, 8, 16)) begin
            bad_line(number, line, {"expected 'commit tile first_round commit_layers final cut_z ",
                                    "cut_x segment_valid segment_layer cut_late_z cut_late_x ",
                                    "facing offset_z offset_x cut_high_z cut_high_x ",
                                    "cut_high_late_z cut_high_late_x'"});
            return;
          end
          record = '0;
          record.tile = tile_t'(value[0]);
          record.first_round = round_t'(value[1]);
          record.commit_layers = LAYER_COUNT_W'(value[2]);
          record.final_window = value[3][0];
          record.cut_parity = {value[5][0], value[4][0]};
          record.segment_valid = value[6][0];
          record.segment_layer = LAYER_W'(value[7]);
          record.cut_parity_late = {value[9][0], value[8][0]};
          record.facing_parity = value[10][0];
          record.offset_parity = {value[12][0], value[11][0]};
          record.cut_high = {value[14][0], value[13][0]};
          record.cut_high_late = {value[16][0], value[15][0]};
          commits[value[0]].push_back(record);
        end
        "seam": begin
          seam_rec_t record;
          if (fields.size() != 7 || !read_decimals(fields, 1, 6, value) || value[0] >= NUM_TILES ||
              value[2] == 0 || value[2] > MAX_LAYERS || !flags_only(value, 3, 5)) begin
            bad_line(number, line,
                     "expected 'seam owner first_round commit_layers final outcome_cut byproduct'");
            return;
          end
          record.owner = value[0];
          record.first_round = round_t'(value[1]);
          record.commit_layers = value[2];
          record.final_window = value[3][0];
          record.outcome_cut = value[4][0];
          record.byproduct = value[5][0];
          seams[value[0]].push_back(record);
        end
        "merge": begin
          merge_rec_t record;
          if (fields.size() != 7 || !read_decimals(fields, 1, 6, value) || value[0] > 255 ||
              value[1] >= NUM_TILES || value[2] >= NUM_TILES || value[3] > 1 ||
              value[5] <= value[4]) begin
            bad_line(number, line, "expected 'merge id owner partner vertical S E'");
            return;
          end
          record.id = value[0];
          record.owner = value[1];
          record.partner = value[2];
          record.vertical = value[3][0];
          record.start = round_t'(value[4]);
          record.stop = round_t'(value[5]);
          record.distance = 0;
          merges.push_back(record);
        end
        "byproduct": begin
          byproduct_rec_t record;
          if (fields.size() != 5 || !read_decimals(fields, 1, 4, value) || value[0] >= NUM_TILES ||
              !flags_only(value, 2, 3)) begin
            bad_line(number, line, "expected 'byproduct owner E z x'");
            return;
          end
          record.owner = value[0];
          record.stop = round_t'(value[1]);
          record.z = value[2][0];
          record.x = value[3][0];
          record.final_seam = -1;
          byproducts[value[0]].push_back(record);
        end
        "corrupt", "drop": begin
          if (fields.size() != 3 || !read_decimals(fields, 1, 2, value) ||
              value[0] >= NUM_TILES) begin
            bad_line(number, line, $sformatf("expected '%s tile round'", name));
            return;
          end
          if (name == "corrupt") begin
            corrupt_keys[tile_round_key(value[0], round_t'(value[1]))] = 1'b1;
          end else begin
            drop_keys[tile_round_key(value[0], round_t'(value[1]))] = 1'b1;
          end
        end
        "corrupt_all", "erase": begin
          if (fields.size() != 3 || !read_decimals(fields, 1, 2, value) ||
              value[0] >= NUM_TILES) begin
            bad_line(number, line, $sformatf("expected '%s tile round'", name));
            return;
          end
          if (name == "corrupt_all") begin
            corrupt_all_keys[tile_round_key(value[0], round_t'(value[1]))] = 1'b1;
          end
          erase_keys[tile_round_key(value[0], round_t'(value[1]))] = 1'b1;
        end
        "upset": begin
          upset_t item;
          if (fields.size() != 2 || !parse_upset(fields[1], item)) begin
            bad_line(number, line, "expected 'upset kind:index:address:bits:cycle[:mode]'");
            return;
          end
          upsets.push_back(fields[1]);
        end
        "check_faults": begin
          if (fields.size() != 1) begin
            bad_line(number, line, "expected 'check_faults'");
            return;
          end
          check_faults = 1'b1;
        end
        "fault": begin
          fault_expect_t record;
          if (fields.size() != 4 || !read_decimals(fields, 1, 2, value) ||
              value[0] > FAULT_ALLOC_ERASED || value[1] >= NUM_TILES) begin
            bad_line(number, line, "expected 'fault kind tile round|any'");
            return;
          end
          record.kind = value[0];
          record.tile = value[1];
          record.round_any = fields[3] == "any";
          record.round = '0;
          if (!record.round_any) begin
            if (!read_decimals(fields, 3, 1, value)) begin
              bad_line(number, line, "round is neither a number nor 'any'");
              return;
            end
            record.round = round_t'(value[0]);
          end
          faults.push_back(record);
          check_faults = 1'b1;
        end
        "counter", "counter_min": begin
          if (fields.size() != 3 || !read_decimals(fields, 1, 2, value) ||
              value[0] >= NUM_COUNTERS) begin
            bad_line(number, line, $sformatf("expected '%s index value'", name));
            return;
          end
          if (name == "counter") begin
            counters[value[0]] = value[1];
          end else begin
            counters_min[value[0]] = value[1];
          end
        end
        "window": begin
          window_rec_t record;
          if (fields.size() != 6 || !read_decimals(fields, 1, 5, value) ||
              value[0] >= NUM_TILES || value[2] == 0 || value[4] > 1) begin
            bad_line(number, line, "expected 'window tile first_round layers commit_layers final'");
            return;
          end
          record.first_round = round_t'(value[1]);
          record.layers = value[2];
          record.commit_layers = value[3];
          record.final_window = value[4][0];
          window_plan[value[0]].push_back(record);
          windows++;
        end
        "seam_deadline": begin
          seam_deadline_t record;
          if (fields.size() != 4 || !read_decimals(fields, 1, 3, value) ||
              value[0] >= NUM_TILES) begin
            bad_line(number, line, "expected 'seam_deadline owner first_round layer'");
            return;
          end
          record.first_round = round_t'(value[1]);
          record.deadline_layer = round_t'(value[2]);
          seam_deadlines[value[0]].push_back(record);
        end
        "seam_carry": begin
          seam_carry_rec_t record;
          if (fields.size() != 7 || !read_decimals(fields, 1, 6, value) ||
              value[0] >= NUM_TILES || value[2] >> MAX_ROWS != 0 || value[3] >> MAX_ROWS != 0 ||
              value[4] >> MAX_ROWS != 0 || value[5] >> MAX_ROWS != 0) begin
            bad_line(number, line, "expected 'seam_carry owner first_round in_z in_x out_z out_x'");
            return;
          end
          record.owner = value[0];
          record.first_round = round_t'(value[1]);
          record.carry_in[GRAPH_Z] = MAX_ROWS'(value[2]);
          record.carry_in[GRAPH_X] = MAX_ROWS'(value[3]);
          record.carry_out[GRAPH_Z] = MAX_ROWS'(value[4]);
          record.carry_out[GRAPH_X] = MAX_ROWS'(value[5]);
          seam_carries.push_back(record);
        end
        "seam_correction": begin
          if (fields.size() != 6 || !read_decimals(fields, 1, 5, value) ||
              value[0] >= NUM_TILES || value[2] >= NUM_GRAPHS || value[3] >> NODE_ADDR_W != 0 ||
              value[4] > EDGE_TU) begin
            bad_line(number, line,
                     "expected 'seam_correction owner first_round graph node edge'");
            return;
          end
          seam_corrections[tile_round_key(value[0], round_t'(value[1]))][correction_key(
              value[2], value[3], value[4])] = 1'b1;
        end
        "seam_handover": begin
          if (fields.size() != 1) begin
            bad_line(number, line, "expected 'seam_handover'");
            return;
          end
          seam_handover = 1'b1;
        end
        "deadline": begin
          window_deadline_t record;
          if (fields.size() != 8 || !(fields[1] inside {"tile", "seam"}) ||
              !read_decimals(fields, 2, 6, value) || value[0] >= NUM_TILES || value[5] > 1) begin
            bad_line(number, line, {"expected 'deadline tile|seam tile first_round late_round ",
                                    "hard_round end_round aborted'"});
            return;
          end
          record.seam = fields[1] == "seam";
          record.tile = value[0];
          record.first_round = round_t'(value[1]);
          record.late_round = round_t'(value[2]);
          record.hard_round = round_t'(value[3]);
          record.end_round = round_t'(value[4]);
          record.aborted = value[5][0];
          window_deadlines.push_back(record);
        end
        default: bad_line(number, line, "unknown record");
      endcase
    endfunction

    function int unsigned commit_count();
      int unsigned total;
      total = 0;
      for (int t = 0; t < NUM_TILES; t++) begin
        total += commits[t].size();
      end
      return total;
    endfunction

    function int unsigned seam_count();
      int unsigned total;
      total = 0;
      for (int t = 0; t < NUM_TILES; t++) begin
        total += seams[t].size();
      end
      return total;
    endfunction

    function string summary();
      return $sformatf(
          "%s: variant %s, %0d rounds, %0d packets, %0d commands, %0d register writes, %0d results, %0d exact frames, %0d commits, %0d windows, %0d merges, %0d seam commits, %0d corrupted and %0d dropped packets",
          path, surgery_en ? "A" : "B", rounds, pkts.size(), cmds.size(), csrs.size(),
          results.size(), frame_words.size(), commit_count(), windows, merges.size(),
          seam_count(), corrupt_keys.num(), drop_keys.num());
    endfunction
  endclass

  // Bookkeeping of one command that has been sent
  typedef struct {
    logic [CMD_W-1:0] word;
    longint sent_cycle;
    int reply_kind;
    bit answered;
    int frame_low;
  } cmd_entry_t;

  // Result words, frames, result order and commit records of one scenario
  class scoreboard_c;
    scenario_c sc;
    int unsigned expected[logic [RESULT_W-1:0]];
    int unsigned errors_unclaimed[logic [RESULT_W-1:0]];
    int unsigned stale[logic [RESULT_W-1:0]];
    int unsigned expected_left;
    cmd_entry_t cmds[$];
    int outcome_cmds[NUM_TILES][$];
    int ordered_cmds[$];
    int ordered_next;
    int unsigned error_words;

    // Commit records seen, their cycles, and the frame state each one reaches. Seam records
    // are matched to the scenario's by owner and first round, and seam_cycles[t][j] is the
    // cycle of record j of owner t, or -1 before it arrives. commit_firsts holds the first
    // round of each tile record as it came, beside its cycle.
    int unsigned commits_seen[NUM_TILES];
    int unsigned seams_seen[NUM_TILES];
    longint seam_cycles[NUM_TILES][$];
    bit seam_tap;
    longint commit_cycles[NUM_TILES][$];
    round_t commit_firsts[NUM_TILES][$];
    int commit_state[NUM_TILES][$];

    // Lowest frame state that each commit record of a tile guarantees once it has been seen. A
    // window that ends before round F, the first round of its patch that is not erased, can
    // commit before the allocation event of round F, and a FRAME may then still show the state
    // before the patch. The ALLOC of a later patch also waits for the readout outcome of the
    // patch before it, so a record of a later patch raises the bound only once that OUTCOME
    // word has been seen; commit_readout holds the key of its tile and round M, or -1.
    int commit_low_state[NUM_TILES][$];
    longint commit_readout[NUM_TILES][$];
    longint readout_cycles[longint];
    int unsigned results_seen;
    int unsigned frames_checked;

    // Exact FRAME replies by command id, and the FENCE tokens seen by id
    logic [RESULT_W-1:0] exact_frames[int];
    int unsigned exact_checked;
    bit tokens_seen[int];

    // Frame state that each tile window abort of the deadline plan reaches, and the first and
    // last cycles in which the block can abort it
    int abort_state[NUM_TILES][$];
    longint abort_readout[NUM_TILES][$];
    longint abort_first_cycle[NUM_TILES][$];
    longint abort_last_cycle[NUM_TILES][$];

    function new(scenario_c sc);
      result_word_t reply;
      this.sc = sc;
      expected_left = 0;
      ordered_next = 0;
      results_seen = 0;
      frames_checked = 0;
      exact_checked = 0;
      error_words = 0;
      foreach (sc.results[i]) begin
        add_expected(sc.results[i]);
      end
      foreach (sc.frame_words[i]) begin
        reply = sc.frame_words[i];
        exact_frames[int'(reply.id)] = sc.frame_words[i];
      end
      seam_tap = 1'b0;
      for (int t = 0; t < NUM_TILES; t++) begin
        commits_seen[t] = 0;
        seams_seen[t] = 0;
        for (int j = 0; j < sc.seams[t].size(); j++) begin
          seam_cycles[t].push_back(-1);
        end
        map_commit_states(t);
      end
    endfunction

    function void add_expected(logic [RESULT_W-1:0] word);
      if (expected.exists(word)) begin
        expected[word]++;
      end else begin
        expected[word] = 1;
      end
      expected_left++;
      if (word[63:60] == RES_ERROR) begin
        error_words++;
        if (errors_unclaimed.exists(word)) begin
          errors_unclaimed[word]++;
        end else begin
          errors_unclaimed[word] = 1;
        end
      end
    endfunction

    // Keep the words of a scenario that a reset has cut short
    function void take_stale(scoreboard_c previous);
      foreach (previous.expected[word]) begin
        if (previous.expected[word] != 0) begin
          stale[word] = previous.expected[word];
        end
      end
    endfunction

    // Find the frame state that each commit record of a tile reaches
    function void map_commit_states(int t);
      int index;
      commit_rec_t record;
      round_t through;
      if (sc.frames[t].size() == 0) begin
        return;
      end
      index = 0;
      for (int j = 0; j < sc.commits[t].size(); j++) begin
        record = sc.commits[t][j];
        through = record.first_round + round_t'(record.commit_layers) - 1;
        while (index < sc.frames[t].size() &&
               !(sc.frames[t][index].live && sc.frames[t][index].through == through)) begin
          index++;
        end
        if (index == sc.frames[t].size()) begin
          report_c::fail($sformatf("%s: tile %0d: no frame state for commit record %0d (through %0d)",
                                   sc.path, t, j, through));
          return;
        end
        commit_state[t].push_back(index);
        commit_low_state[t].push_back(ends_before_alloc(t, record, index) ?
                                      patch_start(t, index) - 1 : index);
        commit_readout[t].push_back(previous_readout(t, index));
        index++;
      end
    endfunction

    // Key of the readout round of the patch before the one that state index belongs to; -1
    // for the first patch of a tile
    function longint previous_readout(int t, int index);
      int start;
      start = patch_start(t, index);
      if (start <= 1) begin
        return -1;
      end
      return tile_round_key(t, sc.frames[t][start-1].through);
    endfunction

    // Test whether the readout OUTCOME of a key was seen at least the margin before a cycle
    function bit readout_before(longint key, longint cycle);
      if (key < 0) begin
        return 1'b1;
      end
      return readout_cycles.exists(key) && readout_cycles[key] + FrameCommitMargin <= cycle;
    endfunction

    // Index of the first frame state of the patch that state index belongs to
    function int patch_start(int t, int index);
      for (int s = index; s > 0; s--) begin
        if (sc.frames[t][s].live && !sc.frames[t][s-1].live) begin
          return s;
        end
      end
      return 1;
    endfunction

    // Test whether a commit record's window ends before the first round of its patch that is
    // not erased
    function bit ends_before_alloc(int t, commit_rec_t record, int index);
      round_t first_arrived;
      round_t last_layer;
      longint key;
      bit found;
      found = 1'b0;
      foreach (sc.window_plan[t][j]) begin
        if (sc.window_plan[t][j].first_round == record.first_round) begin
          last_layer = record.first_round + round_t'(sc.window_plan[t][j].layers) - 1;
          found = 1'b1;
        end
      end
      if (!found) begin
        return 1'b0;
      end
      first_arrived = sc.frames[t][patch_start(t, index)].through + 1;
      while (first_arrived <= last_layer) begin
        key = tile_round_key(t, first_arrived);
        if (!sc.drop_keys.exists(key) && !sc.corrupt_all_keys.exists(key) &&
            !sc.erase_keys.exists(key)) begin
          break;
        end
        first_arrived++;
      end
      return last_layer < first_arrived;
    endfunction

    // Map the tile window aborts of the deadline plan to frame states and cycles; the block's
    // round boundary comes up to spread cycles after the bench's
    function void plan_aborts(longint start_cycle, longint spread);
      window_deadline_t item;
      longint through;
      int index;
      for (int t = 0; t < NUM_TILES; t++) begin
        abort_state[t].delete();
        abort_readout[t].delete();
        abort_first_cycle[t].delete();
        abort_last_cycle[t].delete();
      end
      foreach (sc.window_deadlines[i]) begin
        item = sc.window_deadlines[i];
        if (item.seam || !item.aborted) begin
          continue;
        end

        // Find the state through the end of the window's commit region
        through = -1;
        for (int j = 0; j < sc.window_plan[item.tile].size(); j++) begin
          if (sc.window_plan[item.tile][j].first_round == item.first_round) begin
            through = longint'(item.first_round) +
                longint'(sc.window_plan[item.tile][j].commit_layers) - 1;
          end
        end
        index = -1;
        for (int s = 0; s < sc.frames[item.tile].size(); s++) begin
          if (index < 0 && sc.frames[item.tile][s].live && sc.frames[item.tile][s].untrusted &&
              longint'(sc.frames[item.tile][s].through) == through) begin
            index = s;
          end
        end
        if (index < 0) begin
          report_c::fail($sformatf("%s: tile %0d: no frame state for the abort of window %0d",
                                   sc.path, item.tile, item.first_round));
          continue;
        end
        abort_state[item.tile].push_back(index);
        abort_readout[item.tile].push_back(previous_readout(item.tile, index));
        abort_first_cycle[item.tile].push_back(start_cycle +
                                               longint'(item.end_round) * RoundCycles);
        abort_last_cycle[item.tile].push_back(start_cycle +
                                              longint'(item.end_round) * RoundCycles + spread);
      end
    endfunction

    // Lowest frame state of a FRAME sent at a cycle: every abort before it has taken effect
    function int abort_index_low(int t, longint cycle);
      int low;
      low = 0;
      for (int k = 0; k < abort_state[t].size(); k++) begin
        if (abort_last_cycle[t][k] + FrameCommitMargin <= cycle && abort_state[t][k] > low &&
            readout_before(abort_readout[t][k], cycle)) begin
          low = abort_state[t][k];
        end
      end
      return low;
    endfunction

    // Highest frame state of a FRAME sent at a cycle: none of the aborts after it
    function int abort_index_high(int t, longint cycle);
      int high;
      high = sc.frames[t].size() - 1;
      for (int k = 0; k < abort_state[t].size(); k++) begin
        if (abort_first_cycle[t][k] > cycle + FrameCommitMargin && abort_state[t][k] - 1 < high)
        begin
          high = abort_state[t][k] - 1;
        end
      end
      return high;
    endfunction

    // Expected reply of a command word, from the expected ERROR words and the opcode
    function int reply_of(logic [CMD_W-1:0] word);
      cmd_word_t command;
      command = word;
      foreach (errors_unclaimed[error]) begin
        if (errors_unclaimed[error] != 0 && matches_command(error, word, 1'b1)) begin
          errors_unclaimed[error]--;
          return RES_ERROR;
        end
      end
      case (command.opcode)
        OP_MERGE, OP_MEASURE: return RES_OUTCOME;
        OP_FRAME: return RES_FRAME;
        OP_FENCE: return RES_FENCE;
        default: return 0;
      endcase
    endfunction

    // Test whether a result word can answer a command word
    function bit matches_command(logic [RESULT_W-1:0] result, logic [CMD_W-1:0] word,
                                 bit with_round);
      result_word_t reply;
      cmd_word_t command;
      reply = result;
      command = word;
      return reply.id == command.id && reply.tile_a == command.tile_a &&
          reply.tile_b == command.tile_b && (!with_round || reply.round == command.round);
    endfunction

    function int frame_index_low(int t, longint cycle);
      int count;
      count = 0;
      for (int j = 0; j < commit_cycles[t].size(); j++) begin
        if (commit_cycles[t][j] + FrameCommitMargin <= cycle &&
            (j >= commit_readout[t].size() || readout_before(commit_readout[t][j], cycle))) begin
          count = j + 1;
        end
      end
      if (count == 0 || commit_low_state[t].size() < count) begin
        return 0;
      end
      return commit_low_state[t][count-1];
    endfunction

    function int frame_index_high(int t);
      if (commits_seen[t] < commit_state[t].size()) begin
        return commit_state[t][commits_seen[t]] - 1;
      end
      return sc.frames[t].size() - 1;
    endfunction

    // Record a command at its transfer
    function void command_sent(logic [CMD_W-1:0] word, longint cycle);
      cmd_entry_t entry;
      cmd_word_t command;
      command = word;
      entry.word = word;
      entry.sent_cycle = cycle;
      entry.answered = 1'b0;
      entry.reply_kind = reply_of(word);
      entry.frame_low = 0;
      if (entry.reply_kind == RES_FRAME) begin
        if (command.tile_a >= NUM_TILES || sc.frames[command.tile_a].size() == 0) begin
          report_c::fail($sformatf("FRAME command %016h names a tile without frame states", word));
        end else begin
          entry.frame_low = frame_index_low(command.tile_a, cycle);
          if (abort_index_low(command.tile_a, cycle) > entry.frame_low) begin
            entry.frame_low = abort_index_low(command.tile_a, cycle);
          end
        end
      end
      cmds.push_back(entry);
      if (entry.reply_kind inside {RES_ERROR, RES_FRAME}) begin
        ordered_cmds.push_back(cmds.size() - 1);
      end
      if (entry.reply_kind == RES_OUTCOME) begin
        outcome_cmds[command.tile_a].push_back(cmds.size() - 1);
        if (command.opcode == OP_MERGE) begin
          outcome_cmds[command.tile_b].push_back(cmds.size() - 1);
        end
      end
    endfunction

    // Oldest sent command that a result word can answer
    function int find_command(logic [RESULT_W-1:0] word);
      result_word_t reply;
      reply = word;
      foreach (cmds[i]) begin
        if (!cmds[i].answered && cmds[i].reply_kind == int'(reply.kind) &&
            matches_command(word, cmds[i].word, reply.kind != RES_FRAME)) begin
          return i;
        end
      end
      return -1;
    endfunction

    function string frame_word_text(int t, int low, int high);
      string text;
      text = "";
      for (int s = low; s <= high; s++) begin
        text = {text, $sformatf(" [through %0d live %0d untrusted %0d z %0d x %0d]",
                                sc.frames[t][s].through, sc.frames[t][s].live,
                                sc.frames[t][s].untrusted, sc.frames[t][s].z, sc.frames[t][s].x)};
      end
      return text;
    endfunction

    function bit token_seen(int id);
      return tokens_seen.exists(id);
    endfunction

    // Byproducts of splits at or before through that the owner's frame may still lack for a
    // FRAME sent at sent: their merge's last seam record was not seen well before it
    function automatic void pending_byproducts(int t, round_t through, longint sent,
                                               output int pending[$]);
      int j;
      pending.delete();
      for (int i = 0; i < sc.byproducts[t].size(); i++) begin
        if (sc.byproducts[t][i].stop > through) begin
          continue;
        end
        j = sc.byproducts[t][i].final_seam;
        if (j < 0 || j >= seam_cycles[t].size() || seam_cycles[t][j] < 0 ||
            seam_cycles[t][j] + FrameCommitMargin > sent) begin
          pending.push_back(i);
        end
      end
    endfunction

    function void check_frame(int index, result_word_t reply);
      int t;
      int low;
      int high;
      bit found;
      frame_info_t info;
      int pending[$];
      t = int'(reply.tile_a);

      // Compare a predictable reply word for word
      if (exact_frames.exists(int'(reply.id))) begin
        frames_checked++;
        exact_checked++;
        report_c::check_equal($sformatf("exact FRAME reply of tile %0d, id %0d", t, reply.id),
                              reply, exact_frames[int'(reply.id)]);
        return;
      end
      low = cmds[index].frame_low;
      high = frame_index_high(t);
      if (abort_index_high(t, cmds[index].sent_cycle) < high) begin
        high = abort_index_high(t, cmds[index].sent_cycle);
      end
      found = 1'b0;
      for (int s = low; s <= high; s++) begin
        pending_byproducts(t, sc.frames[t][s].through, cmds[index].sent_cycle, pending);

        // Try the state without each subset of the byproducts that may not be folded in yet
        for (int subset = 0; subset < (1 << pending.size()); subset++) begin
          info = '0;
          info.live = sc.frames[t][s].live;
          info.untrusted = sc.frames[t][s].untrusted;
          info.frame_z = sc.frames[t][s].z;
          info.frame_x = sc.frames[t][s].x;
          foreach (pending[i]) begin
            if (subset[i]) begin
              info.frame_z ^= sc.byproducts[t][pending[i]].z;
              info.frame_x ^= sc.byproducts[t][pending[i]].x;
            end
          end
          if (reply.info == RESULT_INFO_W'(info) && reply.round == sc.frames[t][s].through) begin
            found = 1'b1;
          end
        end
      end
      frames_checked++;
      report_c::check(found, $sformatf(
                      "FRAME reply %016h of tile %0d matches no admissible state:%s", reply, t,
                      frame_word_text(t, low, high)));
    endfunction

    // Check that every earlier command of a list has its reply
    function void check_answered_before(int list[$], int index, string what);
      foreach (list[i]) begin
        if (list[i] >= index) begin
          break;
        end
        report_c::check(cmds[list[i]].answered, $sformatf(
                        "%s: command %016h has no reply yet", what, cmds[list[i]].word));
      end
    endfunction

    // Take one result word from the result port at a cycle
    function void result(logic [RESULT_W-1:0] word, longint cycle);
      result_word_t reply;
      cmd_word_t command;
      int index;
      reply = word;
      results_seen++;
      if (!(reply.kind inside {RES_OUTCOME, RES_FRAME, RES_FENCE, RES_ERROR})) begin
        report_c::fail($sformatf("result %016h has unknown kind %0d", word, reply.kind));
        return;
      end
      if (reply.kind != RES_FRAME) begin
        if (!expected.exists(word) || expected[word] == 0) begin
          if (stale.exists(word) && stale[word] != 0) begin
            report_c::fail($sformatf("result %016h of the scenario before the reset", word));
          end else begin
            report_c::fail($sformatf("unexpected result %016h", word));
          end
          return;
        end
        report_c::checks++;
        expected[word]--;
        expected_left--;
      end
      index = find_command(word);
      if (index < 0) begin
        report_c::fail($sformatf("result %016h answers no command that was sent", word));
        return;
      end
      command = cmds[index].word;

      // Order of ERROR and FRAME words
      if (reply.kind inside {RES_ERROR, RES_FRAME}) begin
        while (ordered_next < ordered_cmds.size() && cmds[ordered_cmds[ordered_next]].answered) begin
          ordered_next++;
        end
        report_c::check(ordered_cmds[ordered_next] == index, $sformatf(
                        "%016h leaves before the reply of the earlier command %016h", word,
                        cmds[ordered_cmds[ordered_next]].word));
      end

      // Order of outcomes per tile, and fences after outcomes
      if (reply.kind == RES_OUTCOME) begin
        check_answered_before(outcome_cmds[command.tile_a], index, $sformatf(
                              "OUTCOME %016h of tile %0d overtakes", word, command.tile_a));
        if (command.opcode == OP_MERGE) begin
          check_answered_before(outcome_cmds[command.tile_b], index, $sformatf(
                                "OUTCOME %016h of tile %0d overtakes", word, command.tile_b));
        end
      end
      if (reply.kind == RES_FENCE) begin
        check_answered_before(outcome_cmds[command.tile_a], index, $sformatf(
                              "FENCE %016h leaves before an OUTCOME of tile %0d", word,
                              command.tile_a));
        check_answered_before(outcome_cmds[command.tile_b], index, $sformatf(
                              "FENCE %016h leaves before an OUTCOME of tile %0d", word,
                              command.tile_b));
      end
      if (reply.kind == RES_FRAME) begin
        check_frame(index, reply);
      end
      if (reply.kind == RES_FENCE) begin
        tokens_seen[int'(reply.id)] = 1'b1;
      end
      if (reply.kind == RES_OUTCOME && command.opcode == OP_MEASURE) begin
        readout_cycles[tile_round_key(command.tile_a, command.round)] = cycle;
      end
      cmds[index].answered = 1'b1;
    endfunction

    // Take one commit record from the tap of tile t
    function void commit(int t, commit_rec_t record, longint cycle);
      commit_rec_t wanted;
      if (commits_seen[t] >= sc.commits[t].size()) begin
        report_c::fail($sformatf("tile %0d: extra commit record: %s", t, commit_text(record)));
        return;
      end
      wanted = sc.commits[t][commits_seen[t]];
      report_c::check(record === wanted, $sformatf("tile %0d commit %0d: saw %s; expected %s", t,
                                                   commits_seen[t], commit_text(record),
                                                   commit_text(wanted)));
      commits_seen[t]++;
      commit_cycles[t].push_back(cycle);
      commit_firsts[t].push_back(record.first_round);
    endfunction

    // Test a seam commit record against record j of its owner, every field the frame unit takes
    function bit seam_same(commit_rec_t record, int owner, int j);
      seam_rec_t wanted;
      int measured;
      wanted = sc.seams[owner][j];
      measured = sc.merges[sc.merge_of_seam(wanted)].vertical ? GRAPH_X : GRAPH_Z;
      return record.first_round == wanted.first_round &&
          record.commit_layers == LAYER_COUNT_W'(wanted.commit_layers) &&
          record.final_window === wanted.final_window &&
          record.offset_parity[measured] === wanted.outcome_cut &&
          record.cut_parity[1-measured] === wanted.byproduct;
    endfunction

    // Take one commit record of seam engine e; tile is the seam owner. The two engines can end
    // the windows of one owner in either order, so match the record by owner and first round,
    // and prefer one that agrees in every field where two share the first round.
    function void seam_commit(int engine, commit_rec_t record, longint cycle);
      seam_rec_t wanted;
      int merge;
      int owner;
      int found;
      int repeated;
      owner = int'(record.tile);
      found = -1;
      repeated = -1;
      if (owner < NUM_TILES) begin
        for (int j = 0; j < sc.seams[owner].size(); j++) begin
          if (sc.seams[owner][j].first_round != record.first_round) begin
            continue;
          end
          if (seam_cycles[owner][j] >= 0) begin
            repeated = j;
          end else if (found < 0 || (!seam_same(record, owner, found) &&
                                     seam_same(record, owner, j))) begin
            found = j;
          end
        end
      end
      if (found < 0) begin
        report_c::fail($sformatf("seam engine %0d: %s commit record: %s", engine,
                                 repeated >= 0 ? "repeated" : "unexpected",
                                 commit_text(record)));
        return;
      end
      wanted = sc.seams[owner][found];
      merge = sc.merge_of_seam(wanted);
      report_c::check(seam_same(record, owner, found), $sformatf(
                      "seam engine %0d, owner %0d, seam commit %0d (%s merge with tile %0d from %0d): saw %s; expected first round %0d, %0d layers, final %0d, outcome cut %0d, byproduct %0d",
                      engine, owner, found, sc.merges[merge].vertical ? "XX" : "ZZ",
                      sc.merges[merge].partner, sc.merges[merge].start, commit_text(record),
                      wanted.first_round, wanted.commit_layers, wanted.final_window,
                      wanted.outcome_cut, wanted.byproduct));
      seams_seen[owner]++;
      seam_cycles[owner][found] = cycle;
    endfunction

    function int unsigned commits_total();
      int unsigned total;
      total = 0;
      for (int t = 0; t < NUM_TILES; t++) begin
        total += commits_seen[t];
      end
      return total;
    endfunction

    function int unsigned seams_total();
      int unsigned total;
      total = 0;
      for (int t = 0; t < NUM_TILES; t++) begin
        total += seams_seen[t];
      end
      return total;
    endfunction

    function int unsigned frames_pending();
      int unsigned count;
      count = 0;
      foreach (cmds[i]) begin
        if (cmds[i].reply_kind == RES_FRAME && !cmds[i].answered) begin
          count++;
        end
      end
      return count;
    endfunction

    function bit complete();
      return expected_left == 0 && frames_pending() == 0 && commits_total() == sc.commit_count() &&
          (!seam_tap || seams_total() == sc.seam_count());
    endfunction

    // Report everything that is still missing as a failure
    function void report_missing();
      foreach (expected[word]) begin
        if (expected[word] != 0) begin
          report_c::fail($sformatf("expected result %016h never seen (%0d left)", word,
                                   expected[word]));
        end
      end
      foreach (cmds[i]) begin
        if (cmds[i].reply_kind == RES_FRAME && !cmds[i].answered) begin
          report_c::fail($sformatf("FRAME command %016h got no reply", cmds[i].word));
        end
      end
      for (int t = 0; t < NUM_TILES; t++) begin
        if (commits_seen[t] < sc.commits[t].size()) begin
          report_c::fail($sformatf("tile %0d: %0d of %0d commit records arrived, next first round %0d",
                                   t, commits_seen[t], sc.commits[t].size(),
                                   sc.commits[t][commits_seen[t]].first_round));
        end
        if (seam_tap) begin
          for (int j = 0; j < sc.seams[t].size(); j++) begin
            if (seam_cycles[t][j] < 0) begin
              report_c::fail($sformatf(
                             "owner %0d: seam commit record %0d of %0d (first round %0d) never arrived",
                             t, j, sc.seams[t].size(), sc.seams[t][j].first_round));
            end
          end
        end
      end
    endfunction

    // Seam decoder ports in the scenarios with seam_carry records: per engine the jobs taken and
    // not yet done, the flips of the running attempt, and the engine on which each listed window
    // ended cleanly
    seam_job_t seam_jobs[NUM_SEAM_ENGINES][$];
    bit seam_flips[longint];
    int seam_done_engine[longint];
    int unsigned seam_detail_checked = 0;
    int unsigned seam_carries_out = 0;

    function int seam_carry_index(int unsigned owner, round_t first);
      foreach (sc.seam_carries[i]) begin
        if (sc.seam_carries[i].owner == owner && sc.seam_carries[i].first_round == first) begin
          return i;
        end
      end
      return -1;
    endfunction

    // Take a job at the job port of seam engine e
    function void seam_job(int engine, seam_job_t job);
      if (sc.seam_carries.size() == 0) begin
        return;
      end
      if (seam_carry_index(int'(job.window.tile), job.window.first_round) < 0) begin
        report_c::fail($sformatf("seam engine %0d: job of owner %0d at round %0d is no seam window of the scenario",
                                 engine, job.window.tile, job.window.first_round));
      end
      seam_jobs[engine].push_back(job);
    endfunction

    // Take one committed flip from the trace port of seam engine e
    function void seam_flip(int engine, correction_t flip);
      longint key;
      if (sc.seam_carries.size() == 0) begin
        return;
      end
      if (seam_jobs[engine].size() == 0) begin
        report_c::fail($sformatf("seam engine %0d: flip %h with no job taken", engine, flip));
        return;
      end
      key = (longint'(engine) << 32) | longint'(correction_key(flip.graph, flip.node, flip.edge_idx));
      if (seam_flips.exists(key)) begin
        report_c::fail($sformatf("seam engine %0d: flip %h sent twice in one attempt", engine, flip));
      end
      seam_flips[key] = 1'b1;
    endfunction

    // End the oldest job of seam engine e. A clean end is checked against the model's flips,
    // and the carry row out is taken from them: every committed TU flip of the last commit
    // layer of a window that is not final. Any other end drops the attempt's flips.
    function void seam_done(int engine, dec_done_t done);
      seam_job_t job;
      seam_carry_rec_t wanted;
      logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] carried;
      int index;
      int unsigned flips;
      int unsigned wanted_flips;
      int unsigned flip_key;
      int unsigned graph;
      int unsigned node;
      longint key;
      bit extra;
      if (sc.seam_carries.size() == 0) begin
        return;
      end
      if (seam_jobs[engine].size() == 0) begin
        report_c::fail($sformatf("seam engine %0d: done record with no job taken", engine));
        return;
      end
      job = seam_jobs[engine].pop_front();
      flips = 0;
      extra = 1'b0;
      carried = '0;
      key = tile_round_key(int'(job.window.tile), job.window.first_round);
      foreach (seam_flips[k]) begin
        if (k >> 32 != longint'(engine)) begin
          continue;
        end
        flips++;
        flip_key = 32'(k);
        if (!(sc.seam_corrections.exists(key) && sc.seam_corrections[key].exists(flip_key))) begin
          extra = 1'b1;
        end
        graph = flip_key >> 20;
        node = (flip_key >> 4) & ((1 << NODE_ADDR_W) - 1);
        if ((flip_key & 4'hF) == EDGE_TU && !job.window.final_window &&
            node >> (ROW_W + HCOL_W) == job.window.commit_layers - 1) begin
          carried[graph][(node >> HCOL_W) & ((1 << ROW_W) - 1)] ^= 1'b1;
        end
        seam_flips.delete(k);
      end
      if (done.status != DEC_OK) begin
        return;
      end
      index = seam_carry_index(int'(job.window.tile), job.window.first_round);
      if (index < 0) begin
        return;
      end
      wanted = sc.seam_carries[index];
      if (seam_done_engine.exists(key)) begin
        report_c::fail($sformatf("seam window of owner %0d at round %0d ended cleanly twice",
                                 job.window.tile, job.window.first_round));
      end
      seam_done_engine[key] = engine;

      // Compare the committed flips, and the carry row out that they make
      wanted_flips = sc.seam_corrections.exists(key) ? sc.seam_corrections[key].num() : 0;
      report_c::check(!extra && flips == wanted_flips, $sformatf(
                      "seam engine %0d, owner %0d, window at %0d: %0d flips (%0s), expected %0d",
                      engine, job.window.tile, job.window.first_round, flips,
                      extra ? "some not the model's" : "all the model's", wanted_flips));
      report_c::check(carried === wanted.carry_out, $sformatf(
                      "seam engine %0d, owner %0d, window at %0d: carry row out Z %b X %b, expected Z %b X %b",
                      engine, job.window.tile, job.window.first_round, carried[GRAPH_Z],
                      carried[GRAPH_X], wanted.carry_out[GRAPH_Z], wanted.carry_out[GRAPH_X]));
      if (carried != '0) begin
        seam_carries_out++;
      end
      seam_detail_checked++;
    endfunction

    function int merge_of_carry(seam_carry_rec_t record);
      seam_rec_t window;
      window.owner = record.owner;
      window.first_round = record.first_round;
      return sc.merge_of_seam(window);
    endfunction

    // Check that every listed seam window ended cleanly once, and count the windows that moved
    // to the other seam decoder than the window of their merge before them
    function void check_seam_detail();
      int unsigned moved;
      int unsigned carried;
      int unsigned carried_moved;
      int previous;
      longint key;
      longint earlier;
      string text;
      if (sc.seam_carries.size() == 0) begin
        return;
      end
      report_c::check_equal("seam_carry records against seam commit records",
                            sc.seam_carries.size(), sc.seam_count());
      report_c::check_equal("seam windows checked at the seam decoder ports",
                            seam_detail_checked, sc.seam_carries.size());
      moved = 0;
      carried = 0;
      carried_moved = 0;
      foreach (sc.seam_carries[i]) begin
        key = tile_round_key(sc.seam_carries[i].owner, sc.seam_carries[i].first_round);
        if (sc.seam_carries[i].carry_in != '0) begin
          carried++;
        end

        // Find the window of the same merge before it, which the file lists just before it
        previous = -1;
        if (i > 0 && sc.seam_carries[i-1].owner == sc.seam_carries[i].owner &&
            sc.seam_carries[i-1].first_round < sc.seam_carries[i].first_round &&
            merge_of_carry(sc.seam_carries[i-1]) == merge_of_carry(sc.seam_carries[i])) begin
          previous = i - 1;
        end
        if (previous < 0) begin
          continue;
        end
        earlier = tile_round_key(sc.seam_carries[previous].owner,
                                 sc.seam_carries[previous].first_round);
        if (!seam_done_engine.exists(key) || !seam_done_engine.exists(earlier)) begin
          continue;
        end
        if (seam_done_engine[key] != seam_done_engine[earlier]) begin
          moved++;
          if (sc.seam_carries[i].carry_in != '0) begin
            carried_moved++;
          end
        end
      end

      // Print the engine of each window, per owner
      for (int t = 0; t < NUM_TILES; t++) begin
        text = "";
        foreach (sc.seam_carries[i]) begin
          if (sc.seam_carries[i].owner != t) begin
            continue;
          end
          key = tile_round_key(t, sc.seam_carries[i].first_round);
          text = {text, $sformatf(" %0d:%s%s", sc.seam_carries[i].first_round,
                                  seam_done_engine.exists(key) ?
                                  $sformatf("%0d", seam_done_engine[key]) : "-",
                                  sc.seam_carries[i].carry_in != '0 ? "c" : "")};
        end
        if (text != "") begin
          $display("seam windows of owner %0d (first round:engine, c for a carry row in):%s", t,
                   text);
        end
      end
      $display("seam windows: %0d checked at the decoder ports, %0d with a carry row in, %0d with a carry row out in their flips, %0d moved to the other decoder, %0d of them with a carry row in",
               seam_detail_checked, carried, seam_carries_out, moved, carried_moved);
      if (sc.seam_handover) begin
        report_c::check(seam_carries_out != 0,
                        "no seam window's committed flips make a carry row out");
        report_c::check(carried_moved != 0,
                        "no seam window with a carry row in ran on the other decoder than the window before it");
      end
    endfunction
  endclass

endpackage
