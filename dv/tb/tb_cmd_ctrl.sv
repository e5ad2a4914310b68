// Command and layout controller test

module tb_cmd_ctrl
  import psc_pkg::*;
  import psc_tb_cmd_pkg::*;
#(
    parameter int unsigned SURGERY_EN = 1
);

  localparam int unsigned GridRows = 2;
  localparam int unsigned GridCols = 4;
  localparam int unsigned SlotW = RESULT_SLOT_W;
  localparam int NoExpect = -1;

  // Queue timing of the port list: push one edge after the check, and QUEUE_FULL
  // does not count a pop at the check edge
  localparam int QueuePushDelay = 1;
  localparam bit FullSeesPop = 1'b0;

  // Design ports
  logic clk;
  logic rst_n;
  logic init_done;
  logic cmd_tvalid;
  logic cmd_tready;
  logic [CMD_W-1:0] cmd_tdata;
  round_t current_round;
  logic [7:0] cmd_lead;
  logic slot_free;
  logic [SlotW-1:0] slot_index;
  logic slot_take;
  logic [SlotW-1:0] slot_take_index;
  logic event_valid;
  logic [CMD_W-1:0] event_command;
  logic event_accept;
  logic [3:0] event_error;
  logic [SlotW-1:0] event_slot;
  logic csr_accept;
  logic csr_reject;
  logic [NUM_TILES-1:0] promote;
  round_t [NUM_TILES-1:0] promote_round;
  logic [NUM_TILES-1:0] promote_done;
  logic [NUM_TILES-1:0] promoted;
  layout_rec_t [NUM_TILES-1:0] shadow_record;
  layout_rec_t [NUM_TILES-1:0] active_record;
  logic [NUM_TILES-1:0] link_live;
  round_t [NUM_TILES-1:0] link_alloc_round;
  logic [NUM_TILES-1:0] link_measure_valid;
  round_t [NUM_TILES-1:0] link_measure_round;
  link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] link_later;

  psc_cmd_ctrl #(
      .SURGERY_EN(SURGERY_EN),
      .GRID_ROWS (GridRows),
      .GRID_COLS (GridCols)
  ) u_dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .init_done_i                (init_done),
      .cmd_tvalid_i               (cmd_tvalid),
      .cmd_tready_o               (cmd_tready),
      .cmd_tdata_i                (cmd_tdata),
      .link_cmd_round_i           (current_round),
      .csr_cmd_lead_i             (cmd_lead),
      .frame_cmd_slot_free_i      (slot_free),
      .frame_cmd_slot_i           (slot_index),
      .cmd_frame_slot_take_o      (slot_take),
      .cmd_frame_slot_take_index_o(slot_take_index),
      .cmd_frame_valid_o          (event_valid),
      .cmd_frame_cmd_o            (event_command),
      .cmd_frame_accept_o         (event_accept),
      .cmd_frame_error_o          (event_error),
      .cmd_frame_slot_o           (event_slot),
      .cmd_csr_accept_o           (csr_accept),
      .cmd_csr_reject_o           (csr_reject),
      .build_cmd_promote_i        (promote),
      .build_cmd_promote_round_i  (promote_round),
      .cmd_build_promote_done_o   (promote_done),
      .cmd_build_promoted_o       (promoted),
      .cmd_build_shadow_o         (shadow_record),
      .cmd_build_active_o         (active_record),
      .layout_link_live_o         (link_live),
      .layout_link_alloc_round_o  (link_alloc_round),
      .layout_link_measure_valid_o(link_measure_valid),
      .layout_link_measure_round_o(link_measure_round),
      .layout_link_later_o        (link_later)
  );

  // Command taken from the port, waiting for its check and event
  typedef struct {
    cmd_word_t command;
    round_t current;
    logic [7:0] lead;
    logic [SlotW-1:0] slot;
    longint taken;
    bit has_expect;
    error_e expect_code;
    string label;
  } taken_t;

  // Command waiting in the control processor
  typedef struct {
    cmd_word_t command;
    bit has_expect;
    error_e expect_code;
    string label;
  } pending_t;

  // Manual promote request with its expected answer
  typedef struct {
    round_t round;
    int expect_promoted;
  } manual_promote_t;

  psc_cmd_model model;
  psc_cmd_source source;

  // Scoreboard
  longint cycle;
  longint max_cycles;
  longint trace_from;
  longint trace_to;
  int unsigned checks;
  int unsigned failures;
  int unsigned max_failures;
  longint cycle_compares;
  int unsigned error_seen[16];
  int unsigned accepted_seen[16];
  int unsigned promotions;
  int unsigned early_probes;
  int unsigned transfers;
  int unsigned resets_done;
  int unsigned tready_slot_stalls;
  int unsigned race_full_pop;
  int unsigned race_push_pop;
  int unsigned race_retire;
  int unsigned horizon_inside;
  int unsigned horizon_outside;
  int unsigned close_by_merge;
  int unsigned close_by_measure;
  int unsigned same_pair_after_split;
  int unsigned same_pair_no_split;
  string test_name;

  // Environment knobs, written by the test thread at a rising edge
  bit env_running;
  bit timer_auto;
  int round_period;
  int round_phase;
  round_t target_round;
  logic [7:0] lead_value;
  int lead_floor;
  bit builder_on;
  int builder_rate;
  int builder_lag[NUM_TILES];
  int probe_rate;
  int drain_mode;
  int valid_rate;
  bit random_source;
  int random_left;
  int reset_request;
  int reset_left;
  int init_delay;
  int init_wait;
  bit init_hold;
  bit change_after_take;
  round_t change_round;
  logic [7:0] change_lead;

  // Control processor
  pending_t send_queue[$];
  bit holding;
  pending_t held;
  longint release_cycle;
  longint first_present_cycle;

  // Pipeline and next-cycle expectations
  taken_t in_flight[$];
  bit expect_take;
  logic [SlotW-1:0] expect_take_index;
  bit expect_event;
  taken_t expect_event_taken;
  error_e expect_event_code;
  logic [NUM_TILES-1:0] expect_done;
  logic [NUM_TILES-1:0] expect_promoted;
  int expect_promoted_directed[NUM_TILES];
  link_view_t link_expected[NUM_TILES];
  bit link_expected_valid;
  active_record_t last_active[NUM_TILES];
  layout_entry_t last_shadow[NUM_TILES];
  bit last_shadow_valid[NUM_TILES];

  // Builder model
  bit request_busy[NUM_TILES];
  longint request_cycle[NUM_TILES];
  round_t request_round[NUM_TILES];
  int request_directed[NUM_TILES];
  bit request_due[NUM_TILES];
  bit push_due;
  cmd_word_t push_command;
  round_t next_build_round[NUM_TILES];
  manual_promote_t manual_promotes[NUM_TILES][$];

  // Result slot pool of the frame unit
  logic [RESULT_SLOTS-1:0] slot_used;
  longint slot_release[RESULT_SLOTS];

  // Port history for the TREADY rules
  bit rst_at_edge;
  bit init_at_edge;
  bit rst_before_edge;
  bit init_before_edge;
  bit slot_free_at_edge;
  longint rst_high_edges;
  longint init_high_edges;
  longint last_transfer;
  int tready_stall;

  // Report a failed check
  function automatic void fail(input string message);
    failures++;
    $display("ERROR: [%0d] %s: %s", cycle, test_name, message);
    if (failures >= max_failures) begin
      $display("%0d passed, %0d failed", checks - failures, failures);
      $fatal(1, "FAIL: stopped after %0d failures", failures);
    end
  endfunction

  function automatic void expect_value(input string what, input logic [127:0] seen,
                                       input logic [127:0] expected);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s: saw %h, expected %h", what, seen, expected));
    end
  endfunction

  // Zero the fields of an active record that its flags leave undefined
  function automatic active_record_t mask_active(input active_record_t record,
                                                 input active_record_t reference);
    active_record_t masked;
    masked = record;
    if (!reference.live) begin
      masked.distance = '0;
      masked.basis = '0;
      masked.first_round = '0;
    end
    if (!reference.merge_valid) begin
      masked.partner = '0;
      masked.merged_side = '0;
      masked.seam_owner = '0;
      masked.seam_slot = '0;
      masked.merge_basis = '0;
      masked.merge_start = '0;
      masked.merge_end = '0;
    end
    if (!reference.split_valid) begin
      masked.split_basis = '0;
    end
    if (!reference.readout_valid) begin
      masked.readout_basis = '0;
      masked.readout_round = '0;
    end
    return masked;
  endfunction

  function automatic link_view_t mask_link(input link_view_t view, input link_view_t reference);
    link_view_t masked;
    masked = view;
    if (!reference.live) begin
      masked.alloc_round = '0;
    end
    if (!reference.measure_valid) begin
      masked.measure_round = '0;
    end
    for (int p = 0; p < LATER_PATCHES; p++) begin
      if (!reference.later[p].valid) begin
        masked.later[p].alloc_round = '0;
        masked.later[p].measure_valid = '0;
      end
      if (!reference.later[p].measure_valid) begin
        masked.later[p].measure_round = '0;
      end
    end
    return masked;
  endfunction

  function automatic active_record_t seen_active(input int t);
    active_record_t record;
    record.live = active_record[t].live;
    record.distance = active_record[t].distance;
    record.basis = active_record[t].basis;
    record.first_round = active_record[t].first_round;
    record.merge_valid = active_record[t].merge_valid;
    record.split_valid = active_record[t].split_valid;
    record.partner = active_record[t].partner;
    record.merged_side = active_record[t].merged_side;
    record.seam_owner = active_record[t].seam_owner;
    record.seam_slot = active_record[t].seam_slot;
    record.merge_basis = active_record[t].merge_basis;
    record.merge_start = active_record[t].merge_start;
    record.merge_end = active_record[t].merge_end;
    record.split_basis = active_record[t].split_basis;
    record.readout_valid = active_record[t].readout_valid;
    record.readout_basis = active_record[t].readout_basis;
    record.readout_round = active_record[t].readout_round;
    return record;
  endfunction

  // The shadow record shows its command's basis in the field that the command sets
  function automatic layout_entry_t seen_shadow(input int t);
    layout_entry_t entry;
    layout_rec_t   record;
    record = shadow_record[t];
    entry = '0;
    entry.opcode = record.op;
    entry.round = record.round;
    unique case (record.op)
      OP_ALLOC: begin
        entry.basis = record.basis;
        entry.distance = record.distance;
      end
      OP_MERGE: begin
        entry.basis = record.merge_basis;
        entry.partner = record.partner;
        entry.merge_end = record.merge_end;
      end
      OP_SPLIT: begin
        entry.basis   = record.split_basis;
        entry.partner = record.partner;
      end
      default: begin
        entry.basis = record.readout_basis;
      end
    endcase
    return entry;
  endfunction

  function automatic link_view_t seen_link(input int t);
    link_view_t view;
    view.live = link_live[t];
    view.alloc_round = link_alloc_round[t];
    view.measure_valid = link_measure_valid[t];
    view.measure_round = link_measure_round[t];
    view.later = link_later[t];
    return view;
  endfunction

  // Compare the shadow, active and link records of every tile
  function automatic void compare_layout();
    layout_entry_t head;
    bit valid;
    active_record_t expected;
    active_record_t seen;
    link_view_t view;
    link_view_t seen_view;
    for (int t = 0; t < NUM_TILES; t++) begin
      valid = model.queue[t].size() != 0;
      head  = valid ? model.queue[t][0] : '0;
      if (valid != last_shadow_valid[t] || head != last_shadow[t]) begin
        checks++;
      end
      last_shadow_valid[t] = valid;
      last_shadow[t] = head;
      if (shadow_record[t].valid !== valid) begin
        fail($sformatf("tile %0d shadow valid %b, expected %b", t, shadow_record[t].valid, valid));
      end else if (valid && seen_shadow(t) !== head) begin
        fail($sformatf(
             "tile %0d shadow {op round basis d partner E} %0d %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d",
             t,
             seen_shadow(
                 t
             ).opcode,
             seen_shadow(
                 t
             ).round,
             seen_shadow(
                 t
             ).basis,
             seen_shadow(
                 t
             ).distance,
             seen_shadow(
                 t
             ).partner,
             seen_shadow(
                 t
             ).merge_end,
             head.opcode,
             head.round,
             head.basis,
             head.distance,
             head.partner,
             head.merge_end
             ));
      end

      expected = model.active[t];
      if (expected != last_active[t]) begin
        checks++;
      end
      last_active[t] = expected;
      seen = seen_active(t);
      if (mask_active(seen, expected) !== mask_active(expected, expected)) begin
        fail($sformatf(
             "tile %0d active record %s, expected %s",
             t,
             active_text(
                 mask_active(seen, expected)
             ),
             active_text(
                 mask_active(expected, expected)
             )
             ));
      end

      if (link_expected_valid) begin
        view = link_expected[t];
        seen_view = seen_link(t);
        if (mask_link(seen_view, view) !== mask_link(view, view)) begin
          fail($sformatf(
               "tile %0d link view %s, expected %s",
               t,
               link_text(
                   mask_link(seen_view, view)
               ),
               link_text(
                   mask_link(view, view)
               )
               ));
        end
      end
    end
  endfunction

  // Compare every output of this cycle with the model
  function automatic void compare_outputs();
    string label;
    bit tready_expected;
    cycle_compares++;
    checks++;

    // Slot take pulse
    if (slot_take !== expect_take) begin
      fail($sformatf("slot take %b, expected %b", slot_take, expect_take));
    end else if (expect_take) begin
      expect_value("slot take index", 128'(slot_take_index), 128'(expect_take_index));
    end

    // Checked-command event and counter pulses
    if (event_valid !== expect_event) begin
      fail($sformatf(
           "event valid %b, expected %b%s",
           event_valid,
           expect_event,
           expect_event ? {" for ", command_text(
               expect_event_taken.command
           )} : ""
           ));
    end else if (expect_event) begin
      label =
          $sformatf("%s %s", expect_event_taken.label, command_text(expect_event_taken.command));
      checks++;
      if (event_command !== expect_event_taken.command ||
          event_accept !== (expect_event_code == ERR_NONE) ||
          event_error !== 4'(expect_event_code) || event_slot !== expect_event_taken.slot) begin
        fail($sformatf(
             "event for %s: word %h accept %b code %s slot %0d, expected word %h accept %b code %s slot %0d (current %0d lead %0d)",
             label,
             event_command,
             event_accept,
             error_name(
                 event_error
             ),
             event_slot,
             expect_event_taken.command,
             expect_event_code == ERR_NONE,
             error_name(
                 expect_event_code
             ),
             expect_event_taken.slot,
             expect_event_taken.current,
             expect_event_taken.lead
             ));
      end
      if (expect_event_taken.has_expect) begin
        checks++;
        if (expect_event_code != expect_event_taken.expect_code) begin
          fail($sformatf(
               "model gives %s, directed case expects %s for %s",
               error_name(
                   expect_event_code
               ),
               error_name(
                   expect_event_taken.expect_code
               ),
               label
               ));
        end
      end
      error_seen[int'(event_error)]++;
      if (event_accept === 1'b1) begin
        accepted_seen[int'(event_command[CMD_W-1-:4])]++;
      end
    end
    if (csr_accept !== (expect_event && expect_event_code == ERR_NONE) ||
        csr_reject !== (expect_event && expect_event_code != ERR_NONE)) begin
      fail($sformatf(
           "counter pulses accept %b reject %b, event expected %b code %s",
           csr_accept,
           csr_reject,
           expect_event,
           error_name(
               expect_event_code
           )
           ));
    end

    // Promote answers
    for (int t = 0; t < NUM_TILES; t++) begin
      if (promote_done[t] !== expect_done[t]) begin
        fail($sformatf("tile %0d promote done %b, expected %b", t, promote_done[t], expect_done[t]
             ));
      end else if (expect_done[t]) begin
        expect_value($sformatf("tile %0d promoted (round %0d)", t, request_round[t]),
                     128'(promoted[t]), 128'(expect_promoted[t]));
        if (expect_promoted_directed[t] >= 0) begin
          expect_value($sformatf("tile %0d directed promote of round %0d", t, request_round[t]),
                       128'(expect_promoted[t]), 128'(expect_promoted_directed[t]));
        end
      end
    end

    compare_layout();

    // TREADY rules
    if (cmd_tready === 1'b1) begin
      if (!rst_n || !rst_at_edge) fail("TREADY high in reset or in the cycle after it");
      if (!init_at_edge) fail("TREADY high before one cycle after INIT_DONE");
      if (slot_used == '1) fail("TREADY high while no result slot is free");
      if (last_transfer >= 0 && cycle - last_transfer <= 2) begin
        fail($sformatf("TREADY high %0d cycles after a transfer", cycle - last_transfer));
      end
    end else if (cmd_tready !== 1'b0) begin
      fail($sformatf("TREADY is %b", cmd_tready));
    end

    // Exact TREADY rule from the previous cycle: out of reset, registered INIT_DONE,
    // a free slot, no transfer and no command in the first check stage
    tready_expected = rst_n && rst_at_edge && rst_before_edge && init_before_edge &&
        slot_free_at_edge && last_transfer != cycle - 1 && last_transfer != cycle - 2;
    if (cmd_tready !== tready_expected) begin
      fail($sformatf("TREADY %b, expected %b", cmd_tready, tready_expected));
    end
    if (holding && cmd_tready !== 1'b1 && rst_n && rst_high_edges >= 2 && init_high_edges >= 2 &&
        slot_free_at_edge && slot_used != '1 && (last_transfer < 0 || cycle - last_transfer > 3)) begin
      tready_stall++;
      if (tready_stall == 5) fail("TREADY stays low while a command waits and a slot is free");
    end else begin
      tready_stall = 0;
    end
    if (holding && slot_used == '1) begin
      tready_slot_stalls++;
    end
  endfunction

  // Forget every command, record and slot at a reset
  function automatic void reset_environment();
    model.reset();
    in_flight.delete();
    push_due = 1'b0;
    expect_take = 1'b0;
    expect_event = 1'b0;
    expect_done = '0;
    expect_promoted = '0;
    holding = 1'b0;
    link_expected_valid = 1'b1;
    for (int t = 0; t < NUM_TILES; t++) begin
      request_busy[t]  = 1'b0;
      link_expected[t] = '0;
      manual_promotes[t].delete();
      expect_promoted_directed[t] = NoExpect;
    end
    slot_used = '0;
    for (int s = 0; s < RESULT_SLOTS; s++) begin
      slot_release[s] = -1;
    end
    last_transfer = -1;
    resets_done++;
  endfunction

  // Pick a promote request for a tile, or none
  function automatic bit builder_pick(input int t, output round_t round, output int directed);
    round_t cap;
    bit building;
    directed = NoExpect;
    if (manual_promotes[t].size() != 0) begin
      round = manual_promotes[t][0].round;
      directed = manual_promotes[t][0].expect_promoted;
      void'(manual_promotes[t].pop_front());
      return 1'b1;
    end
    if (!builder_on || $urandom_range(99) >= builder_rate) begin
      return 1'b0;
    end
    cap = current_round + round_t'(lead_floor) - 1 - round_t'(builder_lag[t]);
    building = model.active[t].live && !model.active[t].readout_valid;
    if (building) begin
      round = next_build_round[t];
    end else if (model.queue[t].size() != 0 && model.queue[t][0].opcode == OP_ALLOC) begin
      round = model.queue[t][0].round;
      if ($urandom_range(99) < probe_rate) begin
        round = round - round_t'($urandom_range(1, 3));
        early_probes++;
        return 1'b1;
      end
    end else begin
      if ($urandom_range(999) < probe_rate) begin
        round = current_round - round_t'($urandom_range(8));
        early_probes++;
        return 1'b1;
      end
      return 1'b0;
    end
    if (!round_reached(round, cap)) begin
      return 1'b0;
    end
    if (building) begin
      next_build_round[t] = round + 1;
    end
    return 1'b1;
  endfunction

  // Drive every input for this cycle
  function automatic void drive_inputs();
    int free_slots[$];
    round_t round;
    int directed;
    bit releasing;
    bit requesting;
    releasing = 1'b0;

    // Reset
    if (reset_request > 0 && rst_n) begin
      rst_n = 1'b0;
      reset_left = reset_request;
      reset_request = 0;
      reset_environment();
    end else if (!rst_n) begin
      reset_left--;
      if (reset_left <= 0) begin
        rst_n = 1'b1;
        releasing = 1'b1;
        release_cycle = cycle;
        first_present_cycle = -1;
        init_wait = init_delay;
      end
    end
    if (!rst_n) begin
      init_done = init_hold;
    end else if (init_wait > 0) begin
      init_wait--;
    end else begin
      init_done = 1'b1;
    end

    // Timer and registers
    if (timer_auto && rst_n) begin
      round_phase++;
      if (round_phase >= round_period) begin
        round_phase = 0;
        target_round++;
      end
    end
    current_round = target_round;
    cmd_lead = lead_value;

    // Result slots
    for (int s = 0; s < RESULT_SLOTS; s++) begin
      if (!slot_used[s]) free_slots.push_back(s);
    end
    slot_free = free_slots.size() != 0;
    slot_index = slot_free ? SlotW'(free_slots[$urandom_range(free_slots.size()-1)]) :
        SlotW'($urandom);
    slot_free_at_edge = slot_free;

    // Builder
    for (int t = 0; t < NUM_TILES; t++) begin
      promote[t] = 1'b0;
      promote_round[t] = round_t'($urandom);
      if (request_busy[t] && cycle >= request_cycle[t] + 2) begin
        request_busy[t] = 1'b0;
      end
      requesting = rst_n && !request_busy[t];
      if (requesting) begin
        requesting = builder_pick(t, round, directed);
      end
      if (requesting) begin
        promote[t] = 1'b1;
        promote_round[t] = round;
        request_busy[t] = 1'b1;
        request_cycle[t] = cycle;
        request_round[t] = round;
        request_directed[t] = directed;
      end
    end

    // Control processor
    if (rst_n && !releasing && !holding && $urandom_range(99) < valid_rate) begin
      if (send_queue.size() != 0) begin
        held = send_queue.pop_front();
        holding = 1'b1;
      end else if (random_source && random_left > 0) begin
        held.command = source.next(current_round, cmd_lead);
        held.has_expect = 1'b0;
        held.expect_code = ERR_NONE;
        held.label = "random";
        holding = 1'b1;
        random_left--;
      end
      if (holding && first_present_cycle < 0) begin
        first_present_cycle = cycle;
      end
    end
    cmd_tvalid = holding;
    cmd_tdata  = holding ? held.command : {$urandom, $urandom};
  endfunction

  // Advance the model across the clock edge that ends this cycle
  function automatic void model_edge();
    bit check_due;
    taken_t taken;
    error_e code;
    logic [NUM_TILES-1:0] promote_due;
    layout_entry_t entry;
    bit transfer;

    expect_take = 1'b0;
    expect_event = 1'b0;
    expect_done = '0;
    expect_promoted = '0;
    rst_before_edge = rst_at_edge;
    init_before_edge = init_at_edge;
    if (!rst_n) begin
      rst_at_edge = 1'b0;
      init_at_edge = 1'b0;
      rst_high_edges = 0;
      init_high_edges = 0;
      return;
    end
    rst_at_edge = 1'b1;
    rst_high_edges++;
    init_at_edge = init_done;
    init_high_edges = init_done ? init_high_edges + 1 : 0;

    // Decide the promote requests of this cycle on the shadow of this cycle
    for (int t = 0; t < NUM_TILES; t++) begin
      if (request_busy[t] && request_cycle[t] == cycle) begin
        request_due[t] = model.promote_due(t, request_round[t]);
      end
    end

    // Link view registered from the state of this cycle
    for (int t = 0; t < NUM_TILES; t++) begin
      link_expected[t] = model.link_view(t);
    end
    link_expected_valid = 1'b1;

    model.retire(current_round, cycle);

    // Check before the pops of this edge where QUEUE_FULL does not count them
    check_due = in_flight.size() != 0 && in_flight[0].taken + 3 == cycle;
    code = ERR_NONE;
    if (check_due) begin
      taken = in_flight.pop_front();
      if (!FullSeesPop) begin
        code = model.check(taken.command, taken.current, taken.lead, taken.taken);
      end
    end

    // Pop the records of the promotes decided in the previous cycle
    for (int t = 0; t < NUM_TILES; t++) begin
      promote_due[t] = 1'b0;
      if (request_busy[t] && request_cycle[t] + 1 == cycle) begin
        promote_due[t] = request_due[t];
        expect_done[t] = 1'b1;
        expect_promoted[t] = promote_due[t];
        expect_promoted_directed[t] = request_directed[t];
        if (cycle >= trace_from && cycle <= trace_to) begin
          $display("trace %0d: tile %0d promote round %0d: %b", cycle, t, request_round[t],
                   promote_due[t]);
        end
        if (promote_due[t]) begin
          entry = model.promote(t);
          promotions++;
          if (entry.opcode == OP_ALLOC) begin
            next_build_round[t] = entry.round + 1;
          end
        end
      end
    end

    // Push the command accepted at the previous edge
    if (push_due) begin
      model.enqueue(push_command);
      push_due = 1'b0;
    end

    // Check after them where it does
    if (check_due && FullSeesPop) begin
      code = model.check(taken.command, taken.current, taken.lead, taken.taken);
    end

    // Count same-edge races of a check and a promote on one tile
    if (check_due && int'(taken.command.tile_a) < NUM_TILES && promote_due[taken.command.tile_a[TILE_W-1:0]]) begin
      if (code == ERR_QUEUE_FULL) begin
        race_full_pop++;
      end else if (code == ERR_NONE) begin
        race_push_pop++;
      end
    end
    if (check_due && int'(taken.command.tile_a) < NUM_TILES &&
        model.last_retire_cycle[taken.command.tile_a[TILE_W-1:0]] > taken.taken) begin
      race_retire++;
    end

    // Update the projected state now and queue the command at this edge or the next
    if (check_due) begin
      count_horizon(taken, code);
      count_merge_end(taken, code);
      if (code == ERR_NONE) begin
        model.accept(taken.command);
        if (QueuePushDelay == 0) begin
          model.enqueue(taken.command);
        end else begin
          push_command = taken.command;
          push_due = 1'b1;
        end
      end
      if (cycle >= trace_from && cycle <= trace_to) begin
        $display("trace %0d: checked %s taken %0d current %0d lead %0d: %s", cycle, command_text(
                 taken.command), taken.taken, taken.current, taken.lead, error_name(code));
      end
      expect_event = 1'b1;
      expect_event_taken = taken;
      expect_event_code = code;
    end

    // Transfer on the command port
    transfer = cmd_tvalid && cmd_tready === 1'b1;
    if (transfer) begin
      taken.command = held.command;
      taken.current = current_round;
      taken.lead = cmd_lead;
      taken.slot = slot_index;
      taken.taken = cycle;
      taken.has_expect = held.has_expect;
      taken.expect_code = held.expect_code;
      taken.label = held.label;
      in_flight.push_back(taken);
      holding = 1'b0;
      expect_take = 1'b1;
      expect_take_index = slot_index;
      last_transfer = cycle;
      transfers++;
      if (change_after_take) begin
        change_after_take = 1'b0;
        target_round = change_round;
        lead_value = change_lead;
      end
    end

    // Frame unit side of the result slots
    if (slot_take === 1'b1) begin
      if (slot_used[slot_take_index]) begin
        fail($sformatf("slot %0d taken while in use", slot_take_index));
      end
      slot_used[slot_take_index] = 1'b1;
      slot_release[slot_take_index] = -1;
    end
    if (event_valid === 1'b1) begin
      if (event_accept && (event_command[CMD_W-1-:4] == OP_ALLOC ||
                           event_command[CMD_W-1-:4] == OP_SPLIT)) begin
        slot_used[event_slot] = 1'b0;
      end else begin
        slot_release[event_slot] = cycle +
            longint'(release_delay(event_accept, event_command[CMD_W-1-:4]));
      end
    end
    for (int s = 0; s < RESULT_SLOTS; s++) begin
      if (slot_used[s] && slot_release[s] >= 0 && slot_release[s] <= cycle && drain_mode != 2) begin
        slot_used[s] = 1'b0;
        slot_release[s] = -1;
      end
    end
  endfunction

  // Count random commands decided by the horizon: accepted just before it, rejected at or past it
  function automatic void count_horizon(input taken_t taken, input error_e code);
    round_t ahead;
    if (taken.label != "random" || taken.command.opcode < OP_ALLOC ||
        taken.command.opcode > OP_MEASURE) begin
      return;
    end
    ahead = taken.command.round - taken.current;
    if (code == ERR_NONE && ahead < HORIZON_ROUNDS && ahead >= HORIZON_ROUNDS - 16) begin
      horizon_inside++;
    end
    if (code == ERR_PAST_ROUND && ahead >= HORIZON_ROUNDS && ahead < HORIZON_ROUNDS + 16) begin
      horizon_outside++;
    end
  endfunction

  // Count random commands that reach the rules of a merge's end: accepted MERGE and MEASURE
  // that close an ended merge, and TILE_BUSY for the same pair at E + 1
  function automatic void count_merge_end(input taken_t taken, input error_e code);
    if (taken.label != "random") begin
      return;
    end
    if (code == ERR_NONE && model.check_closes) begin
      if (taken.command.opcode == OP_MERGE) close_by_merge++;
      if (taken.command.opcode == OP_MEASURE) close_by_measure++;
    end
    if (code == ERR_TILE_BUSY && model.check_same_pair) begin
      if (model.check_closes) begin
        same_pair_no_split++;
      end else begin
        same_pair_after_split++;
      end
    end
  endfunction

  function automatic int release_delay(input logic accept, input logic [3:0] opcode);
    bit outcome;
    outcome = accept && (opcode == OP_MERGE || opcode == OP_MEASURE);
    if (drain_mode == 0) begin
      return outcome ? $urandom_range(4, 40) : $urandom_range(0, 3);
    end
    return outcome ? $urandom_range(20, 300) : $urandom_range(5, 80);
  endfunction

  // One cycle: compare, drive, then step the model over the edge
  always @(negedge clk) begin
    if (env_running) begin
      if (cycle >= trace_from && cycle <= trace_to) begin
        $display(
            "trace %0d: rst %b init %b valid %b ready %b word %h take %b event %b accept %b code %0d slot_free %b round %0d lead %0d promote %b done %b",
            cycle, rst_n, init_done, cmd_tvalid, cmd_tready, cmd_tdata, slot_take, event_valid,
            event_accept, event_error, slot_free, current_round, cmd_lead, promote, promote_done);
      end
      compare_outputs();
      drive_inputs();
      model_edge();
      cycle++;
      if (cycle > max_cycles) begin
        $display("%0d passed, %0d failed", checks - failures, failures);
        $fatal(1, "FAIL: watchdog, %0d cycles in test %s", cycle, test_name);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Interface assertions
  property stable_command_p;
    @(posedge clk) disable iff (!rst_n) cmd_tvalid && !cmd_tready |=> cmd_tvalid && $stable(
        cmd_tdata
    );
  endproperty
  assert property (stable_command_p);

  property ready_gap_p;
    @(posedge clk) disable iff (!rst_n) cmd_tvalid && cmd_tready |=> !cmd_tready ##1 !cmd_tready;
  endproperty
  assert property (ready_gap_p);

  property take_follows_transfer_p;
    @(posedge clk) disable iff (!rst_n) slot_take |-> $past(
        cmd_tvalid && cmd_tready
    );
  endproperty
  assert property (take_follows_transfer_p);

  property one_counter_pulse_p;
    @(posedge clk) disable iff (!rst_n) event_valid |-> csr_accept ^ csr_reject;
  endproperty
  assert property (one_counter_pulse_p);

  property quiet_counters_p;
    @(posedge clk) disable iff (!rst_n) !event_valid |-> !csr_accept && !csr_reject;
  endproperty
  assert property (quiet_counters_p);

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_promote_assertions
    property done_after_request_p;
      @(posedge clk) disable iff (!rst_n) promote[t] |-> ##2 promote_done[t];
    endproperty
    assert property (done_after_request_p);

    property request_before_done_p;
      @(posedge clk) disable iff (!rst_n) promote_done[t] |-> $past(
          promote[t], 2
      );
    endproperty
    assert property (request_before_done_p);
  end

  // Test thread helpers, run between rising edges
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send(input cmd_word_t command, input error_e expect_code, input string label);
    pending_t entry;
    entry.command = command;
    entry.has_expect = 1'b1;
    entry.expect_code = expect_code;
    entry.label = label;
    send_queue.push_back(entry);
  endtask

  // Send with the expected code of each variant
  task automatic send_both(input cmd_word_t command, input error_e code_a, input error_e code_b,
                           input string label);
    send(command, SURGERY_EN != 0 ? code_a : code_b, label);
  endtask

  task automatic send_all(input cmd_word_t command, input error_e code, input string label);
    send(command, code, label);
  endtask

  // Send in one variant only
  task automatic send_only(input bit variant_a, input cmd_word_t command, input error_e code,
                           input string label);
    if (variant_a == (SURGERY_EN != 0)) begin
      send(command, code, label);
    end
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    while (send_queue.size() != 0 || holding || in_flight.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        $fatal(1, "FAIL: %s: commands never drained", test_name);
      end
    end
    wait_cycles(2);
  endtask

  task automatic manual_promote(input int tile, input round_t round, input int expect_promoted);
    manual_promote_t entry;
    entry.round = round;
    entry.expect_promoted = expect_promoted;
    manual_promotes[tile].push_back(entry);
  endtask

  task automatic wait_promotes();
    bit busy;
    int guard;
    guard = 0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int t = 0; t < NUM_TILES; t++) begin
        busy |= manual_promotes[t].size() != 0 || request_busy[t];
      end
      guard++;
      if (guard > 10000) $fatal(1, "FAIL: %s: promote requests never answered", test_name);
    end while (busy);
    wait_cycles(2);
  endtask

  // Reset, then set a quiet environment with a manual timer
  task automatic start_test(input string name, input round_t round, input logic [7:0] lead);
    test_name = name;
    $display("[%0d] test %s: start (checks so far %0d)", cycle, name, checks);
    timer_auto   = 1'b0;
    target_round = round;
    lead_value   = lead;
    lead_floor   = int'(lead);
    builder_on   = 1'b0;
    builder_rate = 100;
    probe_rate   = 0;
    for (int t = 0; t < NUM_TILES; t++) builder_lag[t] = 0;
    drain_mode = 0;
    valid_rate = 100;
    random_source = 1'b0;
    init_delay = 3;
    init_hold = 1'b0;
    reset_request = 2;
    wait_cycles(1);
    while (!rst_n || !init_done) @(posedge clk);
    wait_cycles(2);
  endtask

  // Run the timer and the builder up to a round
  task automatic run_rounds_to(input round_t final_round, input int period);
    int guard;
    timer_auto = 1'b1;
    round_period = period;
    builder_on = 1'b1;
    builder_rate = 100;
    guard = 0;
    while (round_after(
        final_round, target_round
    )) begin
      @(posedge clk);
      guard++;
      if (guard > 400000) $fatal(1, "FAIL: %s: timer never reached %0d", test_name, final_round);
    end
    timer_auto = 1'b0;
    wait_cycles(40);
  endtask

  // Every error code, each rule and the precedence between rules
  task automatic test_error_codes();
    cmd_word_t command;
    int bad_distances[6] = '{0, 1, 2, 4, 14, 15};
    start_test("error codes", 100, 4);

    // Set up live t0, t1 and t2 at d5, t4 at d7, t6 at d3, and in variant A merge t0-t1 to 215
    send_all(alloc_command(0, 5, BASIS_Z, 200), ERR_NONE, "setup");
    send_all(alloc_command(1, 5, BASIS_X, 200), ERR_NONE, "setup");
    send_all(alloc_command(2, 5, BASIS_Z, 200), ERR_NONE, "setup");
    send_all(alloc_command(4, 7, BASIS_Z, 200), ERR_NONE, "setup");
    send_all(alloc_command(6, 3, BASIS_X, 200), ERR_NONE, "setup");
    send_both(merge_command(0, 1, BASIS_Z, 5, 210), ERR_NONE, ERR_UNSUPPORTED, "setup");

    // BAD_OPCODE first of all
    command = make_command(0, 9, 9, 3, 0, 0, 0);
    command.reserved = 8'h01;
    send_all(command, ERR_BAD_OPCODE, "opcode 0 with bad fields");
    send_all(make_command(7, 0, 0, 0, 5, 0, 300), ERR_BAD_OPCODE, "opcode 7");
    send_all(make_command(15, 1, 0, 0, 0, 0, 300), ERR_BAD_OPCODE, "opcode 15");

    // UNSUPPORTED before BAD_FIELD in variant B
    command = merge_command(0, 1, BASIS_Z, 5, 210);
    command.reserved = 8'h5A;
    send_both(command, ERR_BAD_FIELD, ERR_UNSUPPORTED, "merge reserved");
    send_both(split_command(0, 9, BASIS_X, 215), ERR_BAD_FIELD, ERR_UNSUPPORTED, "split tile 9");
    send_both(merge_command(2, 2, BASIS_Z, 5, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED, "merge a = b");
    send_both(split_command(0, 0, BASIS_X, 215), ERR_BAD_FIELD, ERR_UNSUPPORTED, "split a = b");
    command = merge_command(2, 3, BASIS_Z, 3, 230);
    command.distance = 3;
    send_both(command, ERR_BAD_FIELD, ERR_UNSUPPORTED, "merge distance");
    command = split_command(0, 1, BASIS_X, 215);
    command.length = 5;
    send_both(command, ERR_BAD_FIELD, ERR_UNSUPPORTED, "split length");
    command = split_command(0, 1, BASIS_X, 215);
    command.distance = 5;
    send_both(command, ERR_BAD_FIELD, ERR_UNSUPPORTED, "split distance");
    send_both(merge_command(2, 3, 2, 5, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED, "merge basis 2");

    // BAD_FIELD
    command = alloc_command(3, 5, BASIS_Z, 230);
    command.reserved = 8'h80;
    send_all(command, ERR_BAD_FIELD, "alloc reserved");
    command = alloc_command(3, 5, BASIS_Z, 230);
    command.tile_b = 1;
    send_all(command, ERR_BAD_FIELD, "alloc tile_b");
    command = alloc_command(3, 5, BASIS_Z, 230);
    command.length = 3;
    send_all(command, ERR_BAD_FIELD, "alloc length");
    command = alloc_command(3, 4, BASIS_Z, 230);
    command.tile_b = 1;
    send_all(command, ERR_BAD_FIELD, "alloc tile_b before even distance");
    send_all(alloc_command(8, 5, BASIS_Z, 230), ERR_BAD_FIELD, "alloc tile 8");
    send_all(alloc_command(15, 5, BASIS_Z, 230), ERR_BAD_FIELD, "alloc tile 15");
    send_all(alloc_command(3, 5, 2, 230), ERR_BAD_FIELD, "alloc basis 2");
    send_all(alloc_command(3, 5, 3, 230), ERR_BAD_FIELD, "alloc basis 3");
    command = measure_command(2, BASIS_Z, 230);
    command.tile_b = 3;
    send_all(command, ERR_BAD_FIELD, "measure tile_b");
    command = measure_command(2, BASIS_Z, 230);
    command.distance = 5;
    send_all(command, ERR_BAD_FIELD, "measure distance");
    command = measure_command(2, BASIS_Z, 230);
    command.length = 1;
    send_all(command, ERR_BAD_FIELD, "measure length");
    send_all(measure_command(9, BASIS_Z, 230), ERR_BAD_FIELD, "measure tile 9");
    command = frame_command(3, 24'hABCDEF);
    command.tile_b = 1;
    send_all(command, ERR_BAD_FIELD, "frame tile_b");
    command = frame_command(3, 24'hABCDEF);
    command.basis = 1;
    send_all(command, ERR_BAD_FIELD, "frame basis");
    command = frame_command(3, 24'hABCDEF);
    command.distance = 3;
    send_all(command, ERR_BAD_FIELD, "frame distance");
    command = frame_command(3, 24'hABCDEF);
    command.length = 2;
    send_all(command, ERR_BAD_FIELD, "frame length");
    command = frame_command(3, 24'hABCDEF);
    command.reserved = 8'h10;
    send_all(command, ERR_BAD_FIELD, "frame reserved");
    send_all(frame_command(8, 5), ERR_BAD_FIELD, "frame tile 8");
    send_all(fence_command(0, 8, 7), ERR_BAD_FIELD, "fence tile_b 8");
    send_all(fence_command(12, 0, 7), ERR_BAD_FIELD, "fence tile_a 12");
    command = fence_command(0, 1, 7);
    command.basis = 1;
    send_all(command, ERR_BAD_FIELD, "fence basis");
    command = fence_command(0, 1, 7);
    command.distance = 1;
    send_all(command, ERR_BAD_FIELD, "fence distance");
    command = fence_command(0, 1, 7);
    command.length = 1;
    send_all(command, ERR_BAD_FIELD, "fence length");
    send_all(frame_command(3, 24'hABCDEF), ERR_NONE, "frame any round");
    send_all(frame_command(7, 0), ERR_NONE, "frame free tile");
    send_all(fence_command(2, 2, 24'hFFFFFF), ERR_NONE, "fence one tile");
    send_all(fence_command(0, 6, 1), ERR_NONE, "fence far tiles");
    send_all(fence_command(3, 7, 5), ERR_NONE, "fence free tiles");

    // BAD_DISTANCE
    foreach (bad_distances[i]) begin
      send_all(alloc_command(3, bad_distances[i], BASIS_Z, 230), ERR_BAD_DISTANCE, $sformatf(
               "alloc distance %0d", bad_distances[i]));
    end
    send_all(alloc_command(0, 6, BASIS_Z, 230), ERR_BAD_DISTANCE, "even distance before busy");
    send_all(alloc_command(3, 6, BASIS_Z, 50), ERR_BAD_DISTANCE, "even distance before past");
    send_both(merge_command(4, 0, BASIS_X, 7, 230), ERR_BAD_DISTANCE, ERR_UNSUPPORTED,
              "merge d7 with d5, busy");
    send_both(merge_command(6, 4, BASIS_Z, 7, 230), ERR_BAD_DISTANCE, ERR_UNSUPPORTED,
              "merge d3 with d7, not adjacent");

    // Merge length
    send_both(merge_command(6, 7, BASIS_Z, 2, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED,
              "merge L 2 below d3");
    send_both(merge_command(7, 6, BASIS_Z, 2, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED,
              "merge L 2, tile_a free");
    send_both(merge_command(2, 3, BASIS_Z, 4, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED,
              "merge L 4 below d5");
    send_both(merge_command(4, 5, BASIS_Z, 6, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED,
              "merge L 6 below d7");
    send_both(merge_command(4, 7, BASIS_Z, 5, 230), ERR_BAD_FIELD, ERR_UNSUPPORTED,
              "merge length before adjacency");

    // NOT_ADJACENT
    send_both(merge_command(4, 7, BASIS_Z, 7, 230), ERR_NOT_ADJACENT, ERR_UNSUPPORTED, "merge 4-7");
    send_both(merge_command(3, 4, BASIS_X, 3, 230), ERR_NOT_ADJACENT, ERR_UNSUPPORTED,
              "merge 3-4 across rows");
    send_both(merge_command(2, 7, BASIS_X, 5, 230), ERR_NOT_ADJACENT, ERR_UNSUPPORTED,
              "merge diagonal");
    send_both(merge_command(0, 2, BASIS_Z, 5, 230), ERR_NOT_ADJACENT, ERR_UNSUPPORTED,
              "merge 0-2 before busy");
    send_both(split_command(0, 5, BASIS_Z, 215), ERR_NOT_ADJACENT, ERR_UNSUPPORTED,
              "split diagonal");
    send_both(split_command(3, 4, BASIS_X, 230), ERR_NOT_ADJACENT, ERR_UNSUPPORTED, "split 3-4");

    // BAD_BASIS
    send_both(merge_command(2, 3, BASIS_X, 5, 230), ERR_BAD_BASIS, ERR_UNSUPPORTED,
              "merge XX horizontal, before not allocated");
    send_both(merge_command(3, 7, BASIS_Z, 3, 230), ERR_BAD_BASIS, ERR_UNSUPPORTED,
              "merge ZZ vertical");
    send_both(split_command(0, 1, BASIS_Z, 215), ERR_BAD_BASIS, ERR_UNSUPPORTED,
              "split Z horizontal");
    send_both(split_command(1, 5, BASIS_X, 215), ERR_BAD_BASIS, ERR_UNSUPPORTED,
              "split X vertical");

    // NOT_ALLOCATED
    send_all(measure_command(3, BASIS_Z, 230), ERR_NOT_ALLOCATED, "measure free");
    send_all(measure_command(3, BASIS_X, 50), ERR_NOT_ALLOCATED, "measure free before past");
    send_both(merge_command(2, 3, BASIS_Z, 5, 230), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge tile_b free");
    send_both(merge_command(3, 2, BASIS_Z, 3, 230), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge tile_a free");
    send_both(merge_command(5, 4, BASIS_Z, 5, 230), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge tile_a free, L below tile_b d");
    send_both(merge_command(1, 5, BASIS_X, 5, 230), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge free before busy");
    send_both(split_command(3, 7, BASIS_Z, 230), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "split free before not merged");

    // TILE_BUSY
    send_all(alloc_command(0, 5, BASIS_Z, 230), ERR_TILE_BUSY, "alloc live");
    send_all(alloc_command(2, 5, BASIS_Z, 50), ERR_TILE_BUSY, "alloc live before past");
    send_only(1'b1, measure_command(0, BASIS_X, 215), ERR_TILE_BUSY, "measure merged, at E");
    send_both(merge_command(1, 2, BASIS_Z, 5, 215), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge tile_a merged, at E");
    send_both(merge_command(2, 1, BASIS_Z, 5, 212), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge tile_b merged, before E");

    // NOT_MERGED
    send_both(split_command(2, 6, BASIS_Z, 230), ERR_NOT_MERGED, ERR_UNSUPPORTED, "split unmerged");
    send_both(split_command(1, 2, BASIS_X, 215), ERR_NOT_MERGED, ERR_UNSUPPORTED,
              "split one merged");
    send_both(split_command(0, 1, BASIS_X, 216), ERR_NOT_MERGED, ERR_UNSUPPORTED, "split at E+1");
    send_both(split_command(0, 1, BASIS_X, 214), ERR_NOT_MERGED, ERR_UNSUPPORTED, "split at E-1");
    send_both(split_command(1, 0, BASIS_X, 50), ERR_NOT_MERGED, ERR_UNSUPPORTED,
              "split wrong round before past");

    // PAST_ROUND
    send_all(alloc_command(3, 3, BASIS_Z, 104), ERR_PAST_ROUND, "round = current + lead");
    send_all(alloc_command(3, 3, BASIS_Z, 100), ERR_PAST_ROUND, "round = current");
    send_all(alloc_command(3, 3, BASIS_Z, 104 + HALF_ROUNDS), ERR_PAST_ROUND,
             "round 2^23 ahead of current + lead");
    send_all(alloc_command(3, 3, BASIS_Z, 100 + HORIZON_ROUNDS), ERR_PAST_ROUND,
             "round = current + 2^22");
    send_all(alloc_command(3, 3, BASIS_Z, 101 + HORIZON_ROUNDS), ERR_PAST_ROUND,
             "round = current + 2^22 + 1");
    send_both(split_command(0, 1, BASIS_X, 100 + HORIZON_ROUNDS), ERR_NOT_MERGED, ERR_UNSUPPORTED,
              "split beyond the horizon, wrong round");
    send_all(alloc_command(0, 3, BASIS_Z, 100 + HORIZON_ROUNDS), ERR_TILE_BUSY,
             "alloc live beyond the horizon");
    send_all(measure_command(2, BASIS_Z, 200), ERR_PAST_ROUND, "round = last command round");
    send_all(measure_command(2, BASIS_Z, 150), ERR_PAST_ROUND, "round before last command round");

    // Commands behind queued ones, and full queues
    send_all(measure_command(2, BASIS_Z, 201), ERR_NONE, "measure queued tile");
    send_all(alloc_command(2, 5, BASIS_Z, 201), ERR_PAST_ROUND, "alloc at measure round");
    send_all(alloc_command(2, 5, BASIS_Z, 202), ERR_NONE, "alloc after queued measure");
    send_both(split_command(0, 1, BASIS_X, 215), ERR_NONE, ERR_UNSUPPORTED, "split at E");
    send_all(alloc_command(3, 5, BASIS_Z, 205), ERR_NONE, "alloc t3");
    send_both(merge_command(3, 2, BASIS_Z, 5, 204), ERR_PAST_ROUND, ERR_UNSUPPORTED,
              "merge before tile_a last round");
    send_both(merge_command(2, 3, BASIS_Z, 5, 210), ERR_NONE, ERR_UNSUPPORTED,
              "merge fills t2 queue");
    send_both(split_command(2, 3, BASIS_X, 215), ERR_QUEUE_FULL, ERR_UNSUPPORTED,
              "split, tile_a queue full");
    send_both(split_command(3, 2, BASIS_X, 215), ERR_QUEUE_FULL, ERR_UNSUPPORTED,
              "split, tile_b queue full");
    send_only(1'b0, measure_command(2, BASIS_Z, 203), ERR_NONE, "measure fills t2 queue");
    send_only(1'b0, alloc_command(2, 5, BASIS_Z, 204), ERR_QUEUE_FULL, "alloc, t2 queue full");
    send_all(measure_command(6, BASIS_Z, 205), ERR_NONE, "t6 queue 2");
    send_all(alloc_command(6, 3, BASIS_X, 206), ERR_NONE, "t6 queue 3");
    send_all(measure_command(6, BASIS_X, 207), ERR_NONE, "t6 queue 4");
    send_all(alloc_command(6, 3, BASIS_Z, 208), ERR_QUEUE_FULL, "alloc, queue full");
    send_all(alloc_command(6, 3, BASIS_Z, 150), ERR_PAST_ROUND, "past before queue full");
    send_all(alloc_command(6, 3, BASIS_Z, 100 + HORIZON_ROUNDS), ERR_PAST_ROUND,
             "current + 2^22 before queue full");
    send_all(alloc_command(6, 3, BASIS_Z, 99 + HORIZON_ROUNDS), ERR_QUEUE_FULL,
             "current + 2^22 - 1, queue full");
    send_all(measure_command(6, BASIS_Z, 209), ERR_NOT_ALLOCATED, "free before queue full");
    send_all(frame_command(6, 0), ERR_NONE, "frame, queue full");
    send_all(fence_command(6, 5, 0), ERR_NONE, "fence, queue full");
    send_all(alloc_command(7, 3, BASIS_Z, 104 + HALF_ROUNDS - 1), ERR_PAST_ROUND,
             "round 2^23 - 1 ahead of current + lead");
    send_all(alloc_command(7, 3, BASIS_Z, 99 + HORIZON_ROUNDS), ERR_NONE,
             "round = current + 2^22 - 1");
    wait_quiet();

    // Drain the queues, where no rejected split may appear
    run_rounds_to(240, 3);
    send_both(split_command(2, 3, BASIS_X, 215), ERR_PAST_ROUND, ERR_UNSUPPORTED,
              "merge t2-t3 still open after drain");
    send_both(merge_command(2, 1, BASIS_Z, 5, target_round + 10), ERR_NONE, ERR_UNSUPPORTED,
              "merge after E closes t2-t3 with no split");
    send_all(alloc_command(6, 3, BASIS_Z, target_round + 10), ERR_NONE, "t6 free after drain");
    wait_quiet();
  endtask

  // Projected state against queued commands
  task automatic test_projected_state();
    start_test("projected state", 1400, 4);
    send_all(alloc_command(3, 5, BASIS_Z, 1450), ERR_NONE, "alloc t3");
    send_all(measure_command(3, BASIS_Z, 1500), ERR_NONE, "measure t3 @1500");
    send_both(merge_command(3, 4, BASIS_X, 5, 1600), ERR_NOT_ADJACENT, ERR_UNSUPPORTED,
              "merge t3,t4 @1600 after measure");
    send_all(alloc_command(7, 5, BASIS_Z, 1450), ERR_NONE, "alloc t7");
    send_both(merge_command(3, 7, BASIS_X, 5, 1600), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge t3,t7 @1600 after measure");
    send_all(alloc_command(2, 5, BASIS_Z, 1450), ERR_NONE, "alloc t2");
    send_both(merge_command(2, 3, BASIS_Z, 5, 1600), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge t2,t3 @1600 after measure");

    // A later round first, then an earlier one
    send_all(alloc_command(5, 5, BASIS_Z, 1700), ERR_NONE, "alloc t5 @1700");
    send_all(alloc_command(6, 5, BASIS_Z, 1650), ERR_NONE, "alloc t6 @1650");
    send_both(merge_command(5, 6, BASIS_Z, 5, 1690), ERR_PAST_ROUND, ERR_UNSUPPORTED,
              "merge before tile_a last round");
    send_both(merge_command(6, 5, BASIS_Z, 5, 1700), ERR_PAST_ROUND, ERR_UNSUPPORTED,
              "merge at tile_b last round");
    send_all(measure_command(5, BASIS_Z, 1690), ERR_PAST_ROUND, "measure before last round");
    send_all(measure_command(5, BASIS_Z, 1700), ERR_PAST_ROUND, "measure at last round");
    send_both(merge_command(6, 5, BASIS_Z, 5, 1701), ERR_NONE, ERR_UNSUPPORTED, "merge after");
    send_both(measure_command(5, BASIS_Z, 1702), ERR_TILE_BUSY, ERR_NONE, "measure merged tile");

    // Two-tile command with one full queue
    send_all(alloc_command(0, 3, BASIS_Z, 1450), ERR_NONE, "t0 queue 1");
    send_all(measure_command(0, BASIS_Z, 1451), ERR_NONE, "t0 queue 2");
    send_all(alloc_command(0, 3, BASIS_Z, 1452), ERR_NONE, "t0 queue 3");
    send_all(alloc_command(1, 3, BASIS_Z, 1450), ERR_NONE, "t1 queue 1");
    send_both(merge_command(1, 0, BASIS_Z, 3, 1460), ERR_NONE, ERR_UNSUPPORTED,
              "merge fills t0 queue");
    send_both(split_command(0, 1, BASIS_X, 1463), ERR_QUEUE_FULL, ERR_UNSUPPORTED,
              "split, tile_a full");
    send_both(split_command(1, 0, BASIS_X, 1463), ERR_QUEUE_FULL, ERR_UNSUPPORTED,
              "split, tile_b full");
    send_all(frame_command(0, 1463), ERR_NONE, "frame on full queue");
    wait_quiet();

    // Drain: t1 must never see the rejected split
    run_rounds_to(1720, 2);
    send_both(split_command(0, 1, BASIS_X, 1463), ERR_PAST_ROUND, ERR_UNSUPPORTED,
              "merge t0-t1 still open");
    wait_quiet();

    // A live tile with a full queue and no open merge, then a MERGE on it
    if (SURGERY_EN != 0) begin
      start_test("merge on a full queue", 1400, 4);
      send_all(alloc_command(4, 3, BASIS_Z, 1450), ERR_NONE, "alloc t4");
      send_all(alloc_command(5, 3, BASIS_Z, 1450), ERR_NONE, "alloc t5");
      wait_quiet();
      manual_promote(4, 1450, 1);
      manual_promote(5, 1450, 1);
      wait_promotes();
      send_all(measure_command(4, BASIS_Z, 1460), ERR_NONE, "t4 queue 1");
      send_all(alloc_command(4, 3, BASIS_Z, 1461), ERR_NONE, "t4 queue 2");
      send_all(alloc_command(0, 3, BASIS_Z, 1450), ERR_NONE, "t0 queue 1");
      send_all(merge_command(0, 4, BASIS_X, 3, 1462), ERR_NONE, "t4 queue 3");
      send_all(split_command(0, 4, BASIS_Z, 1465), ERR_NONE, "t4 queue 4");
      send_all(merge_command(4, 5, BASIS_Z, 3, 1470), ERR_QUEUE_FULL, "merge, tile_a full");
      send_all(merge_command(5, 4, BASIS_Z, 3, 1470), ERR_QUEUE_FULL, "merge, tile_b full");
      wait_quiet();
      run_rounds_to(1480, 2);
      send_all(merge_command(5, 4, BASIS_Z, 3, target_round + 8), ERR_NONE, "merge after drain");
      wait_quiet();
    end
  endtask

  // A tile idle for more than 2^23 rounds takes a new ALLOC
  task automatic test_long_idle();
    start_test("long idle", 990, 4);
    builder_on = 1'b1;
    send_all(alloc_command(0, 3, BASIS_Z, 996), ERR_NONE, "alloc t0 @996");
    send_all(alloc_command(1, 3, BASIS_Z, 996), ERR_NONE, "alloc t1 @996");
    send_all(measure_command(0, BASIS_Z, 1000), ERR_NONE, "measure t0 @1000");
    send_all(measure_command(1, BASIS_X, 1000), ERR_NONE, "measure t1 @1000");
    wait_quiet();
    for (int r = 991; r <= 1010; r++) begin
      target_round = round_t'(r);
      wait_cycles(8);
    end

    // Jump in steps that each stay after the last
    for (int step = 0; step < 3; step++) begin
      target_round = target_round + (round_t'(1) << 21);
      wait_cycles(12);
    end
    target_round = 1000 + HALF_ROUNDS;
    wait_cycles(12);
    send_all(alloc_command(1, 3, BASIS_Z, target_round + 5), ERR_NONE,
             "alloc, current = last round + 2^23");
    wait_quiet();
    target_round = target_round + 100;
    wait_cycles(12);
    send_all(alloc_command(0, 5, BASIS_X, target_round + 5), ERR_NONE,
             "alloc, current = last round + 2^23 + 100");
    wait_quiet();
    run_rounds_to(target_round + 10, 3);
  endtask

  // Commands and promotions across the wrap of the round counter
  task automatic test_round_wrap();
    start_test("round wrap", 24'hFFFFF0, 4);
    builder_on = 1'b1;
    send_all(alloc_command(0, 5, BASIS_Z, 24'hFFFFF8), ERR_NONE, "alloc t0");
    send_all(alloc_command(1, 5, BASIS_X, 24'hFFFFF9), ERR_NONE, "alloc t1");
    send_all(alloc_command(5, 3, BASIS_Z, 24'hFFFFF4), ERR_PAST_ROUND, "round = current + lead");
    send_all(alloc_command(5, 3, BASIS_Z, 24'h7FFFF4), ERR_PAST_ROUND, "2^23 ahead");
    send_all(alloc_command(6, 3, BASIS_Z, 24'h3FFFF0), ERR_PAST_ROUND, "current + 2^22 after wrap");
    send_all(alloc_command(6, 3, BASIS_Z, 24'h3FFFEF), ERR_NONE, "current + 2^22 - 1 after wrap");
    send_all(measure_command(6, BASIS_Z, 24'h3FFFF0), ERR_PAST_ROUND,
             "after the last round but at current + 2^22");
    send_all(measure_command(6, BASIS_Z, 24'h000005), ERR_PAST_ROUND,
             "before a last round near the horizon");
    send_both(merge_command(1, 0, BASIS_Z, 5, 24'hFFFFFC), ERR_NONE, ERR_UNSUPPORTED,
              "merge, E after wrap");
    send_both(split_command(0, 1, BASIS_X, 24'hFFFFFC + 5), ERR_NONE, ERR_UNSUPPORTED,
              "split at wrapped E");
    send_all(measure_command(0, BASIS_Z, 24'h000003), ERR_NONE, "measure t0 after wrap");
    send_all(measure_command(1, BASIS_X, 24'h000002), ERR_NONE, "measure t1 after wrap");
    send_all(alloc_command(0, 3, BASIS_Z, 24'h000003), ERR_PAST_ROUND, "alloc at measure round");
    send_both(alloc_command(0, 3, BASIS_Z, 24'h000004), ERR_QUEUE_FULL, ERR_NONE,
              "alloc after wrap, t0 queue full in variant A");
    wait_quiet();
    run_rounds_to(24'h000010, 4);

    start_test("round wrap, lead across", 24'hFFFFFE, 4);
    send_all(alloc_command(5, 3, BASIS_Z, 24'h000002), ERR_PAST_ROUND, "current + lead wraps");
    send_all(alloc_command(5, 3, BASIS_Z, 24'hFFFFFF), ERR_PAST_ROUND, "before wrap");
    send_all(alloc_command(5, 3, BASIS_Z, 24'h800002), ERR_PAST_ROUND, "2^23 ahead");
    send_all(alloc_command(5, 3, BASIS_Z, 24'h000003), ERR_NONE, "first round after lead");
    send_all(measure_command(5, BASIS_Z, 24'h000004), ERR_NONE, "measure after wrap");
    wait_quiet();
  endtask

  // Rounds at the horizon of 2^22 rounds, across the wrap and behind reached queued rounds
  task automatic test_far_round();
    start_test("far round", 24'hFFFFFE, 4);
    send_all(alloc_command(6, 3, BASIS_Z, 24'h800001), ERR_PAST_ROUND,
             "2^23 - 1 after current + lead");
    send_all(measure_command(6, BASIS_Z, 24'h000010), ERR_NOT_ALLOCATED,
             "measure after the far alloc was rejected");
    send_all(alloc_command(6, 3, BASIS_Z, 24'h3FFFFE), ERR_PAST_ROUND, "current + 2^22");
    send_all(alloc_command(6, 3, BASIS_Z, 24'h3FFFFF), ERR_PAST_ROUND, "current + 2^22 + 1");
    send_all(alloc_command(6, 3, BASIS_Z, 24'h7FFFFD), ERR_PAST_ROUND, "current + 2^23 - 1");
    send_all(alloc_command(6, 3, BASIS_Z, 24'hFFFFFD), ERR_PAST_ROUND, "current - 1");
    send_all(alloc_command(6, 3, BASIS_Z, 24'h3FFFFD), ERR_NONE, "current + 2^22 - 1");
    send_all(measure_command(6, BASIS_Z, 24'h000010), ERR_PAST_ROUND,
             "measure before a far last round");
    send_all(measure_command(6, BASIS_Z, 24'h3FFFFE), ERR_PAST_ROUND,
             "measure after the last round, at current + 2^22");
    wait_quiet();

    // Move the horizon by one round
    target_round = 24'hFFFFFF;
    wait_cycles(4);
    send_all(measure_command(6, BASIS_Z, 24'h3FFFFF), ERR_PAST_ROUND,
             "current + 2^22 after a step");
    send_all(measure_command(6, BASIS_Z, 24'h3FFFFE), ERR_NONE, "current + 2^22 - 1 after a step");
    wait_quiet();

    // A far round behind a queued round that the current round has reached
    start_test("far round behind a reached round", 24'h33C3A0, 1);
    send_all(alloc_command(3, 5, BASIS_Z, 24'h33C3A8), ERR_NONE, "alloc t3");
    send_all(measure_command(3, BASIS_X, 24'h33C3AF), ERR_NONE, "measure t3, not built");
    wait_quiet();
    target_round = 24'h33C3B0;
    wait_cycles(4);
    send_all(alloc_command(3, 5, BASIS_Z, 24'hB3C3B0), ERR_PAST_ROUND,
             "alloc at current + 2^23 behind the measure");
    send_all(alloc_command(3, 5, BASIS_Z, 24'h73C3B0), ERR_PAST_ROUND, "alloc at current + 2^22");
    send_all(alloc_command(3, 5, BASIS_Z, 24'h73C3AF), ERR_NONE, "alloc at current + 2^22 - 1");
    send_all(alloc_command(3, 5, BASIS_Z, 24'hB3C3B0), ERR_TILE_BUSY, "busy before past round");
    send_all(measure_command(3, BASIS_Z, 24'h33C3C0), ERR_PAST_ROUND,
             "measure before the far alloc");
    wait_quiet();

    // Largest and smallest CMD_LEAD at both ends of the window
    start_test("horizon and lead", 24'hFFFF80, 255);
    send_all(alloc_command(0, 3, BASIS_Z, 24'hFFFF80 + 255), ERR_PAST_ROUND,
             "lead 255, round = current + lead");
    send_all(alloc_command(0, 3, BASIS_Z, 24'hFFFF80 + 256), ERR_NONE,
             "lead 255, after current + lead");
    send_all(alloc_command(1, 3, BASIS_Z, 24'hFFFF80 + HORIZON_ROUNDS), ERR_PAST_ROUND,
             "lead 255, current + 2^22");
    send_all(alloc_command(1, 3, BASIS_Z, 24'hFFFF7F + HORIZON_ROUNDS), ERR_NONE,
             "lead 255, current + 2^22 - 1");
    wait_quiet();
    lead_value = 0;
    lead_floor = 0;
    wait_cycles(4);
    send_all(alloc_command(4, 3, BASIS_Z, 24'hFFFF80), ERR_PAST_ROUND, "lead 0, round = current");
    send_all(alloc_command(4, 3, BASIS_Z, 24'hFFFF81), ERR_NONE, "lead 0, current + 1");
    send_all(alloc_command(5, 3, BASIS_Z, 24'hFFFF80 + HORIZON_ROUNDS), ERR_PAST_ROUND,
             "lead 0, current + 2^22");
    send_all(alloc_command(5, 3, BASIS_Z, 24'hFFFF7F + HORIZON_ROUNDS), ERR_NONE,
             "lead 0, current + 2^22 - 1");
    wait_quiet();

    // A merge whose split round lands just before or on the horizon
    start_test("horizon and surgery", 24'hFFFFF0, 4);
    for (int t = 0; t < 4; t++) begin
      send_all(alloc_command(t, 3, BASIS_Z, 24'hFFFFFA), ERR_NONE, "alloc");
    end
    send_both(merge_command(0, 1, BASIS_Z, 3, 24'hFFFFF0 + HORIZON_ROUNDS), ERR_PAST_ROUND,
              ERR_UNSUPPORTED, "merge at current + 2^22");
    send_both(merge_command(0, 1, BASIS_Z, 3, 24'hFFFFEC + HORIZON_ROUNDS), ERR_NONE,
              ERR_UNSUPPORTED, "merge with E = current + 2^22 - 1");
    send_both(split_command(0, 1, BASIS_X, 24'hFFFFEF + HORIZON_ROUNDS), ERR_NONE, ERR_UNSUPPORTED,
              "split at current + 2^22 - 1");
    send_both(merge_command(2, 3, BASIS_Z, 3, 24'hFFFFED + HORIZON_ROUNDS), ERR_NONE,
              ERR_UNSUPPORTED, "merge with E = current + 2^22");
    send_both(split_command(2, 3, BASIS_X, 24'hFFFFF0 + HORIZON_ROUNDS), ERR_PAST_ROUND,
              ERR_UNSUPPORTED, "split at current + 2^22");
    wait_quiet();
    target_round = 24'hFFFFF1;
    wait_cycles(4);
    send_both(split_command(2, 3, BASIS_X, 24'hFFFFF0 + HORIZON_ROUNDS), ERR_NONE, ERR_UNSUPPORTED,
              "split once the horizon has moved");
    wait_quiet();
  endtask

  // Records move exactly at their round and never early
  task automatic test_promote_boundary();
    start_test("promote boundary", 500, 4);
    send_all(alloc_command(0, 3, BASIS_Z, 510), ERR_NONE, "alloc t0 @510");
    send_all(alloc_command(1, 3, BASIS_X, 510), ERR_NONE, "alloc t1 @510");
    send_both(merge_command(0, 1, BASIS_Z, 3, 511), ERR_NONE, ERR_UNSUPPORTED, "merge @511");
    send_both(split_command(0, 1, BASIS_X, 514), ERR_NONE, ERR_UNSUPPORTED, "split @514");
    send_all(measure_command(0, BASIS_X, 515), ERR_NONE, "measure t0 @515");
    send_all(measure_command(1, BASIS_Z, 517), ERR_NONE, "measure t1 @517");
    send_both(alloc_command(1, 5, BASIS_Z, 520), ERR_QUEUE_FULL, ERR_NONE,
              "alloc t1 @520, queue full in variant A");
    wait_quiet();
    manual_promote(0, 505, 0);
    manual_promote(0, 508, 0);
    manual_promote(0, 509, 0);
    manual_promote(0, 510, 1);
    manual_promote(0, 511, SURGERY_EN);
    manual_promote(0, 512, 0);
    manual_promote(0, 513, 0);
    manual_promote(0, 514, SURGERY_EN);
    manual_promote(0, 515, 1);
    manual_promote(0, 516, 0);
    manual_promote(1, 509, 0);
    manual_promote(1, 511, 1);
    manual_promote(1, 512, SURGERY_EN);
    manual_promote(1, 513, 0);
    manual_promote(1, 516, SURGERY_EN);
    manual_promote(1, 517, 1);
    manual_promote(1, 519, 0);
    manual_promote(1, 520, 1 - SURGERY_EN);
    manual_promote(7, 100, 0);
    manual_promote(7, 24'hFFFFFF, 0);
    wait_promotes();
  endtask

  // Merge schedule: commands sent before the builder reaches a round, in the order sent
  typedef struct {
    round_t send_before;
    cmd_word_t command;
  } merge_step_t;

  cmd_word_t merge_sent[$];

  // Merge slot of a pair: the tile with odd row + column numbered 2 row + column / 2
  function automatic logic [1:0] slot_of_pair(input int a, input int b);
    int odd;
    odd = ((a / GridCols + a % GridCols) % 2 == 1) ? a : b;
    return 2'((odd / GridCols) * 2 + (odd % GridCols) / 2);
  endfunction

  // Record of a tile after every sent command up to a round, taken from the commands alone
  function automatic layout_rec_t record_from_commands(input int tile, input round_t round);
    layout_rec_t record;
    int partner;
    bit vertical;
    record = '0;
    foreach (merge_sent[i]) begin
      cmd_word_t command;
      command = merge_sent[i];
      if (!(int'(command.tile_a) == tile || (int'(command.tile_b) == tile &&
                                             (command.opcode == OP_MERGE || command.opcode == OP_SPLIT)))) begin
        continue;
      end
      if (!round_reached(command.round, round)) begin
        continue;
      end
      partner = (int'(command.tile_a) == tile) ? int'(command.tile_b) : int'(command.tile_a);
      vertical = (partner % GridCols) == (tile % GridCols);
      record.valid = 1'b1;
      record.op = opcode_e'(command.opcode);
      record.round = command.round;
      case (command.opcode)
        OP_ALLOC: begin
          record.live = 1'b1;
          record.distance = command.distance;
          record.basis = basis_e'(command.basis);
          record.first_round = command.round;
          record.merge_valid = 1'b0;
          record.split_valid = 1'b0;
          record.readout_valid = 1'b0;
        end
        OP_MERGE: begin
          record.merge_valid = 1'b1;
          record.split_valid = 1'b0;
          record.partner = tile_t'(partner);
          record.vertical = vertical;
          record.seam_owner = tile < partner;
          record.seam_slot = slot_of_pair(tile, partner);
          record.merge_basis = basis_e'(command.basis);
          record.merge_start = command.round;
          record.merge_end = command.round + round_t'(command.length);
          if (vertical) begin
            record.merged_side = (tile < partner) ? SIDE_SOUTH : SIDE_NORTH;
          end else begin
            record.merged_side = (tile < partner) ? SIDE_EAST : SIDE_WEST;
          end
        end
        OP_SPLIT: begin
          record.split_valid = 1'b1;
          record.split_basis = basis_e'(command.basis);
        end
        default: begin
          record.readout_valid = 1'b1;
          record.readout_basis = basis_e'(command.basis);
          record.readout_round = command.round;
        end
      endcase
    end
    return record;
  endfunction

  // First sent command round of a tile after a round, if any
  function automatic bit next_command_round(input int tile, input round_t round,
                                            output round_t next);
    bit found;
    found = 1'b0;
    next  = '0;
    foreach (merge_sent[i]) begin
      cmd_word_t command;
      command = merge_sent[i];
      if (int'(command.tile_a) == tile || (int'(command.tile_b) == tile &&
                                           (command.opcode == OP_MERGE || command.opcode == OP_SPLIT))) begin
        if (round_after(command.round, round) && (!found || round_after(next, command.round))) begin
          next  = command.round;
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Zero the fields that a record's flags leave undefined
  function automatic layout_rec_t mask_record(input layout_rec_t record,
                                              input layout_rec_t reference);
    layout_rec_t masked;
    masked = record;
    if (!reference.valid) begin
      masked.op = opcode_e'(0);
      masked.round = '0;
    end
    if (!reference.live) begin
      masked.distance = '0;
      masked.basis = BASIS_Z;
      masked.first_round = '0;
    end
    if (!reference.merge_valid) begin
      masked.partner = '0;
      masked.vertical = 1'b0;
      masked.merged_side = SIDE_WEST;
      masked.seam_owner = 1'b0;
      masked.seam_slot = '0;
      masked.merge_basis = BASIS_Z;
      masked.merge_start = '0;
      masked.merge_end = '0;
    end
    if (!reference.split_valid) begin
      masked.split_basis = BASIS_Z;
    end
    if (!reference.readout_valid) begin
      masked.readout_basis = BASIS_Z;
      masked.readout_round = '0;
    end
    return masked;
  endfunction

  // Merge phase of a round: 0 none, 1 first round S, 2 later merged round, 3 split round E
  function automatic int phase_of(input layout_rec_t record, input round_t round);
    round_t offset;
    round_t length;
    if (!record.merge_valid) begin
      return 0;
    end
    offset = round - record.merge_start;
    length = record.merge_end - record.merge_start;
    if (offset == 0) return 1;
    if (offset == length) return 3;
    if (offset < length) return 2;
    return 0;
  endfunction

  // Promote one round on every tile and compare both records with the commands
  task automatic promote_and_compare(input round_t round, inout int live_merges_max);
    layout_rec_t expected;
    layout_rec_t seen;
    round_t next;
    int live_merges;
    logic [NUM_MERGE_SLOTS-1:0] slots_used;
    for (int t = 0; t < NUM_TILES; t++) begin
      expected = record_from_commands(t, round - 1);
      manual_promote(t, round, (next_command_round(t, round - 1, next) && next == round) ? 1 : 0);
    end
    wait_promotes();
    live_merges = 0;
    slots_used  = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      expected = record_from_commands(t, round);
      seen = active_record[t];
      expect_value($sformatf("tile %0d active record at round %0d", t, round), 128'(mask_record(
                   seen, expected)), 128'(mask_record(expected, expected)));
      expect_value($sformatf("tile %0d merge phase at round %0d", t, round), 128'(phase_of(
                   seen, round)), 128'(phase_of(expected, round)));
      if (phase_of(expected, round) != 0 && expected.seam_owner) begin
        live_merges++;
        checks++;
        if (slots_used[expected.seam_slot]) begin
          fail($sformatf("merge slot %0d held twice at round %0d", expected.seam_slot, round));
        end
        slots_used[expected.seam_slot] = 1'b1;
      end
      if (next_command_round(t, round, next)) begin
        expected = record_from_commands(t, next);
      end else begin
        expected = record_from_commands(t, round);
        expected.valid = 1'b0;
      end
      seen = shadow_record[t];
      expect_value($sformatf("tile %0d shadow valid after round %0d", t, round), 128'(seen.valid),
                   128'(expected.valid));
      if (expected.valid) begin
        expect_value($sformatf("tile %0d shadow record after round %0d", t, round),
                     128'(mask_record(seen, expected)), 128'(mask_record(expected, expected)));
      end
    end
    if (live_merges > live_merges_max) begin
      live_merges_max = live_merges;
    end
  endtask

  // Merges promoted at their rounds: four at once, slot reuse at E + 1, a tile merged back to
  // back with two neighbours, ZZ and XX, with each record compared round by round
  task automatic test_merges();
    merge_step_t steps[$];
    merge_step_t step;
    int live_merges_max;
    error_e code;
    start_test("merges", 1000, 4);
    merge_sent.delete();

    // Eight patches of d = 3 and four merges from 1013 to 1015
    for (int t = 0; t < 8; t++) begin
      steps.push_back('{1000, alloc_command(t, 3, basis_e'(t % 2), 1010)});
    end
    steps.push_back('{1000, merge_command(1, 0, BASIS_Z, 3, 1012)});
    steps.push_back('{1000, merge_command(2, 3, BASIS_Z, 4, 1012)});
    steps.push_back('{1000, merge_command(4, 5, BASIS_Z, 3, 1013)});
    steps.push_back('{1000, merge_command(7, 6, BASIS_Z, 5, 1012)});
    steps.push_back('{1000, split_command(0, 1, BASIS_X, 1015)});
    steps.push_back('{1000, split_command(3, 2, BASIS_X, 1016)});
    steps.push_back('{1000, split_command(5, 4, BASIS_X, 1016)});
    steps.push_back('{1000, split_command(6, 7, BASIS_X, 1017)});

    // Tile 2 merges again at E + 1 with tile 1, tile 4 at E + 1 with tile 0 in slot 2 again
    steps.push_back('{1000, merge_command(2, 1, BASIS_Z, 3, 1017)});
    steps.push_back('{1000, merge_command(4, 0, BASIS_X, 3, 1017)});

    // Tile 1 merges a third time at E + 1, vertically, then every tile is read out
    steps.push_back('{1014, split_command(1, 2, BASIS_X, 1020)});
    steps.push_back('{1014, split_command(0, 4, BASIS_Z, 1020)});
    steps.push_back('{1014, merge_command(5, 1, BASIS_X, 4, 1021)});
    steps.push_back('{1018, split_command(1, 5, BASIS_Z, 1025)});
    for (int t = 0; t < 8; t++) begin
      steps.push_back('{1018, measure_command(t, basis_e'(t % 2), round_t'(1027 + t % 3))});
    end

    live_merges_max = 0;
    for (round_t round = 1005; round <= 1032; round++) begin
      target_round = round - 5;
      wait_cycles(2);
      while (steps.size() != 0 && !round_after(
          steps[0].send_before, round
      )) begin
        step = steps.pop_front();
        code = ERR_NONE;
        if (SURGERY_EN == 0 && (step.command.opcode == OP_MERGE || step.command.opcode == OP_SPLIT)) begin
          code = ERR_UNSUPPORTED;
        end
        send(step.command, code, "merge schedule");
        if (code == ERR_NONE) begin
          merge_sent.push_back(step.command);
        end
      end
      wait_quiet();
      promote_and_compare(round, live_merges_max);
    end
    $display("merges: at most %0d merges live in one round", live_merges_max);
    expect_value("merges live at once", 128'(live_merges_max), 128'(SURGERY_EN != 0 ? 4 : 0));
  endtask

  // Merges whose SPLIT is never sent, closed by the next MERGE or MEASURE after E, and the
  // same pair again at E + 1 and E + 2, with the records promoted at the end
  task automatic test_merge_no_split();
    cmd_word_t command;
    start_test("merge without split", 100, 4);
    for (int t = 0; t < 8; t++) begin
      send_all(alloc_command(t, 3, basis_e'(t % 2), 110), ERR_NONE, "setup");
    end

    // Tile 1 merged with tile 0 to E = 123, then with tile 2 at E + 1
    send_both(merge_command(0, 1, BASIS_Z, 3, 120), ERR_NONE, ERR_UNSUPPORTED, "merge 0-1 to 123");
    send_both(merge_command(1, 2, BASIS_Z, 3, 123), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 1-2 at E");
    send_both(merge_command(2, 1, BASIS_Z, 3, 123), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 2-1 at E");
    send_both(merge_command(1, 2, BASIS_Z, 3, 124), ERR_NONE, ERR_UNSUPPORTED,
              "merge 1-2 at E + 1 closes 0-1");
    send_both(split_command(0, 1, BASIS_X, 123), ERR_NOT_MERGED, ERR_UNSUPPORTED,
              "split 0-1 after its close");
    send_both(split_command(1, 0, BASIS_X, 123), ERR_NOT_MERGED, ERR_UNSUPPORTED,
              "split 1-0 after its close");
    send_both(measure_command(0, BASIS_Z, 123), ERR_PAST_ROUND, ERR_NONE,
              "measure t0 at E of its closed merge");
    send_both(merge_command(4, 0, BASIS_X, 3, 124), ERR_NONE, ERR_UNSUPPORTED,
              "merge 4-0 at E + 1");

    // Tile 2 read out at E and after E of its merge with tile 1, to 127
    send_both(measure_command(2, BASIS_X, 127), ERR_TILE_BUSY, ERR_NONE, "measure t2 at E");
    send_both(measure_command(2, BASIS_X, 128), ERR_NONE, ERR_NOT_ALLOCATED,
              "measure t2 after E closes 1-2");
    send_both(split_command(1, 2, BASIS_X, 127), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "split 1-2 after its close by a measure");
    send_both(split_command(2, 1, BASIS_X, 127), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "split 2-1 after its close by a measure");
    send_both(measure_command(1, BASIS_Z, 127), ERR_PAST_ROUND, ERR_NONE,
              "measure t1 at E of its closed merge");
    send_both(measure_command(1, BASIS_Z, 128), ERR_NONE, ERR_NOT_ALLOCATED,
              "measure t1 after E");

    // The same pair again after a SPLIT at 133
    send_both(merge_command(5, 6, BASIS_Z, 3, 130), ERR_NONE, ERR_UNSUPPORTED, "merge 5-6 to 133");
    send_both(split_command(6, 5, BASIS_X, 133), ERR_NONE, ERR_UNSUPPORTED, "split 6-5 at 133");
    send_both(merge_command(5, 6, BASIS_Z, 3, 134), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 5-6 at E + 1 after a split");
    send_both(merge_command(6, 5, BASIS_Z, 3, 134), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 6-5 at E + 1 after a split");
    send_both(merge_command(6, 5, BASIS_Z, 4, 135), ERR_NONE, ERR_UNSUPPORTED,
              "merge 6-5 at E + 2 after a split");

    // The same pair again after a merge without SPLIT to 133
    send_both(merge_command(3, 7, BASIS_X, 3, 130), ERR_NONE, ERR_UNSUPPORTED, "merge 3-7 to 133");
    send_both(merge_command(7, 3, BASIS_X, 3, 134), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 7-3 at E + 1 without split");
    send_both(merge_command(3, 7, BASIS_X, 3, 134), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 3-7 at E + 1 without split");
    send_both(merge_command(7, 3, BASIS_X, 3, 135), ERR_NONE, ERR_UNSUPPORTED,
              "merge 7-3 at E + 2 without split");
    send_both(split_command(3, 7, BASIS_Z, 133), ERR_NOT_MERGED, ERR_UNSUPPORTED,
              "split 3-7 of the closed merge");
    send_both(split_command(3, 7, BASIS_Z, 138), ERR_NONE, ERR_UNSUPPORTED, "split 3-7 at 138");
    wait_quiet();

    // Promote every record, then read out the tiles still live
    run_rounds_to(140, 3);
    send_both(measure_command(0, BASIS_Z, target_round + 6), ERR_NONE, ERR_NOT_ALLOCATED,
              "measure t0 after 4-0 ended");
    send_both(merge_command(5, 4, BASIS_Z, 3, target_round + 6), ERR_NONE, ERR_UNSUPPORTED,
              "merge 5-4 after 6-5 ended, t4 freed by 4-0 ending");

    // A rejected command after E closes nothing, and the SPLIT still comes
    command = measure_command(5, BASIS_Z, target_round + 10);
    command.reserved = 8'h01;
    send_all(command, ERR_BAD_FIELD, "rejected measure t5 after E");
    send_both(merge_command(4, 5, BASIS_Z, 2, target_round + 10), ERR_BAD_FIELD, ERR_UNSUPPORTED,
              "rejected merge 4-5 after E");
    send_both(split_command(4, 5, BASIS_X, target_round + 9), ERR_NONE, ERR_UNSUPPORTED,
              "split 4-5 after rejected commands");
    wait_quiet();
    run_rounds_to(target_round + 12, 3);

    // The same pair at E + 1 across the wrap of the round counter
    start_test("merge without split across the wrap", 24'hFFFFF0, 4);
    send_all(alloc_command(0, 3, BASIS_Z, 24'hFFFFF6), ERR_NONE, "alloc t0");
    send_all(alloc_command(1, 3, BASIS_X, 24'hFFFFF6), ERR_NONE, "alloc t1");
    send_both(merge_command(0, 1, BASIS_Z, 5, 24'hFFFFFA), ERR_NONE, ERR_UNSUPPORTED,
              "merge 0-1 to the last round before the wrap");
    send_both(merge_command(1, 0, BASIS_Z, 3, 0), ERR_TILE_BUSY, ERR_UNSUPPORTED,
              "merge 1-0 at E + 1 = 0");
    send_both(merge_command(1, 0, BASIS_Z, 3, 1), ERR_NONE, ERR_UNSUPPORTED,
              "merge 1-0 at E + 2 = 1");
    wait_quiet();
    run_rounds_to(8, 3);
  endtask

  // TREADY with no free result slot
  task automatic test_result_slots();
    int transfers_before;
    start_test("result slots", 100, 4);
    drain_mode = 2;
    transfers_before = transfers;
    for (int i = 0; i < 40; i++) send_all(frame_command(i % 8, round_t'(i)), ERR_NONE, "frame");
    wait_cycles(400);
    expect_value("transfers with 32 slots held", 128'(transfers - transfers_before), 128'(32));
    drain_mode = 0;
    wait_quiet();
    wait_cycles(50);

    // Accepted ALLOCs give their slot back at once, a rejection keeps it
    drain_mode = 2;
    transfers_before = transfers;
    for (int i = 0; i < 31; i++) send_all(frame_command(0, 0), ERR_NONE, "frame");
    for (int t = 0; t < 5; t++) send_all(alloc_command(t, 3, BASIS_Z, 300), ERR_NONE, "alloc");
    send_all(alloc_command(0, 3, BASIS_Z, 310), ERR_TILE_BUSY, "rejected alloc holds the slot");
    send_all(alloc_command(5, 3, BASIS_Z, 300), ERR_NONE, "waits for a slot");
    wait_cycles(400);
    expect_value("transfers with 31 slots held", 128'(transfers - transfers_before), 128'(37));
    drain_mode = 0;
    wait_quiet();
  endtask

  // Reset in mid-traffic and a command in the first cycle after it
  task automatic test_reset(input bit hold_init);
    int guard;
    start_test(hold_init ? "reset, INIT_DONE held" : "reset", 100, 4);
    builder_on   = 1'b1;
    timer_auto   = 1'b1;
    round_period = 5;
    for (int t = 0; t < 4; t++) send_all(alloc_command(t, 3, BASIS_Z, 110), ERR_NONE, "alloc");
    send_both(merge_command(0, 1, BASIS_Z, 3, 115), ERR_NONE, ERR_UNSUPPORTED, "merge");
    for (int t = 4; t < 8; t++) send_all(alloc_command(t, 3, BASIS_Z, 120), ERR_NONE, "alloc");
    send_all(frame_command(2, 0), ERR_NONE, "frame");

    // Reset for two cycles while a command waits for its check
    guard = 0;
    while (!(send_queue.size() == 0 && in_flight.size() != 0 && in_flight[0].taken + 1 == cycle)) begin
      @(posedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "FAIL: %s: last command never taken", test_name);
    end
    init_hold = hold_init;
    init_delay = hold_init ? 0 : 7;
    reset_request = 2;
    wait_cycles(1);
    send_all(measure_command(0, BASIS_Z, 200), ERR_NOT_ALLOCATED, "first cycle after reset");
    send_all(alloc_command(0, 3, BASIS_Z, 200), ERR_NONE, "alloc after reset");
    send_both(merge_command(0, 1, BASIS_Z, 3, 210), ERR_NOT_ALLOCATED, ERR_UNSUPPORTED,
              "merge after reset");
    while (!rst_n) @(posedge clk);
    wait_quiet();
    if (first_present_cycle != release_cycle + 1) begin
      fail($sformatf(
           "command first presented %0d cycles after reset release",
           first_present_cycle - release_cycle
           ));
    end
    timer_auto = 1'b0;
    wait_cycles(10);

    // Reset while promote requests are in flight
    builder_on = 1'b0;
    manual_promote(0, 200, 1);
    wait_cycles(1);
    reset_request = 2;
    wait_cycles(10);
    while (!rst_n || !init_done) @(posedge clk);
    wait_cycles(5);
  endtask

  // The check uses the current round and CMD_LEAD of the transfer cycle
  task automatic test_sample_cycle();
    start_test("sample cycle", 300, 0);
    send_all(alloc_command(0, 3, BASIS_Z, 301), ERR_NONE, "alloc t0 @301, lead 0");
    wait_quiet();

    // The last command round is reached one cycle after the transfer
    change_round = 301;
    change_lead = 0;
    change_after_take = 1'b1;
    send_all(measure_command(0, BASIS_Z, 301), ERR_PAST_ROUND, "measure at last round");
    wait_quiet();
    target_round = 300;
    wait_cycles(4);

    // CMD_LEAD drops right after the transfer
    lead_value = 10;
    lead_floor = 0;
    wait_cycles(2);
    change_round = 300;
    change_lead = 0;
    change_after_take = 1'b1;
    send_all(alloc_command(1, 3, BASIS_Z, 305), ERR_PAST_ROUND, "lead 10 in the transfer cycle");
    wait_quiet();
    lead_value = 0;
    change_round = 320;
    change_lead = 0;
    change_after_take = 1'b1;
    send_all(alloc_command(1, 3, BASIS_Z, 305), ERR_NONE, "round 300 in the transfer cycle");
    wait_quiet();
  endtask

  // Random commands with backpressure, lagging builders and resets
  task automatic test_random(input int commands, input int reset_every);
    int next_report;
    int next_reset;
    int sent;
    start_test("random", round_t'($urandom), 4);
    lead_floor   = $urandom_range(4);
    lead_value   = 8'(lead_floor);
    round_period = $urandom_range(6, 30);
    timer_auto   = 1'b1;
    builder_on   = 1'b1;
    builder_rate = $urandom_range(30, 100);
    probe_rate   = 3;
    for (int t = 0; t < NUM_TILES; t++) builder_lag[t] = $urandom_range(3) == 0 ? 12 : 0;
    valid_rate = $urandom_range(30, 100);
    random_source = 1'b1;
    random_left = commands;
    $display(
        "random: %0d commands, round period %0d, lead floor %0d, builder rate %0d, valid rate %0d",
        commands, round_period, lead_floor, builder_rate, valid_rate);
    next_report = commands - 500;
    next_reset  = reset_every > 0 ? commands - $urandom_range(reset_every / 2, reset_every) : -1;
    while (random_left > 0) begin
      wait_cycles(50);
      sent = commands - random_left;

      // Vary the knobs
      if ($urandom_range(9) == 0) begin
        case ($urandom_range(
            9
        ))
          0, 1, 2, 3, 4: drain_mode = 0;
          5, 6: drain_mode = 1;
          default: drain_mode = 2;
        endcase
      end
      if ($urandom_range(19) == 0) lead_value = 8'(lead_floor + $urandom_range(3));
      if ($urandom_range(19) == 0) builder_lag[$urandom_range(NUM_TILES-1)] = $urandom_range(8);
      if ($urandom_range(29) == 0) valid_rate = $urandom_range(20, 100);
      if (random_left <= next_report) begin
        $display(
            "[%0d] random: %0d of %0d commands, %0d checks, %0d failures, %0d promotions, round %0d",
            cycle, sent, commands, checks, failures, promotions, target_round);
        next_report -= 500;
      end
      if (next_reset >= 0 && random_left <= next_reset) begin
        init_delay = $urandom_range(12);
        init_hold = 1'($urandom_range(1));
        reset_request = $urandom_range(2, 6);
        next_reset = random_left - $urandom_range(reset_every / 2, reset_every);
        wait_cycles(1);
        while (!rst_n) @(posedge clk);
      end
    end
    random_source = 1'b0;
    drain_mode = 0;
    wait_quiet();
    run_rounds_to(target_round + 80, 3);

    // Require rounds on both sides of the horizon in a long run
    $display(
        "random: %0d accepted within 16 rounds before the horizon, %0d rejected within 16 at or past it",
        horizon_inside, horizon_outside);
    if (commands >= 1000) begin
      checks++;
      if (horizon_inside == 0 || horizon_outside == 0) begin
        fail("random commands missed one side of the horizon");
      end
    end

    // Require both rules of a merge's end in a long run of variant A
    $display(
        "random: ended merges closed by %0d MERGE and %0d MEASURE, same pair at E + 1 rejected %0d times after a SPLIT and %0d times without",
        close_by_merge, close_by_measure, same_pair_after_split, same_pair_no_split);
    if (commands >= 1000 && SURGERY_EN != 0) begin
      checks++;
      if (close_by_merge == 0 || close_by_measure == 0 || same_pair_after_split == 0 ||
          same_pair_no_split == 0) begin
        fail("random commands missed a rule of a merge's end");
      end
    end
  endtask

  initial begin
    int seed;
    int commands;
    int reset_every;
    string tests;

    checks = 0;
    failures = 0;
    cycle = 0;
    transfers = 0;
    promotions = 0;
    early_probes = 0;
    resets_done = 0;
    tready_slot_stalls = 0;
    race_full_pop = 0;
    race_push_pop = 0;
    race_retire = 0;
    horizon_inside = 0;
    horizon_outside = 0;
    close_by_merge = 0;
    close_by_measure = 0;
    same_pair_after_split = 0;
    same_pair_no_split = 0;
    cycle_compares = 0;
    test_name = "setup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("commands=%d", commands)) commands = 3000;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 1000;
    if (!$value$plusargs("max_failures=%d", max_failures)) max_failures = 20;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    $display("tb_cmd_ctrl: SURGERY_EN %0d, seed %0d, tests %s", SURGERY_EN, seed, tests);

    model = new(SURGERY_EN != 0, GridRows, GridCols);
    source = new(model);

    // Quiet start in reset
    rst_n = 1'b0;
    init_done = 1'b0;
    cmd_tvalid = 1'b0;
    cmd_tdata = '0;
    current_round = '0;
    cmd_lead = CMD_LEAD_RESET;
    slot_free = 1'b1;
    slot_index = '0;
    promote = '0;
    promote_round = '0;
    reset_environment();
    resets_done = 0;
    target_round = '0;
    lead_value = CMD_LEAD_RESET;
    lead_floor = 4;
    timer_auto = 1'b0;
    round_period = 8;
    round_phase = 0;
    builder_on = 1'b0;
    builder_rate = 100;
    probe_rate = 0;
    drain_mode = 0;
    valid_rate = 100;
    random_source = 1'b0;
    random_left = 0;
    reset_request = 0;
    reset_left = 4;
    init_delay = 3;
    init_hold = 1'b0;
    change_after_take = 1'b0;
    rst_at_edge = 1'b0;
    init_at_edge = 1'b0;
    rst_before_edge = 1'b0;
    init_before_edge = 1'b0;
    rst_high_edges = 0;
    init_high_edges = 0;
    tready_stall = 0;
    first_present_cycle = -1;
    for (int t = 0; t < NUM_TILES; t++) begin
      builder_lag[t] = 0;
      next_build_round[t] = '0;
      last_active[t] = '0;
      last_shadow[t] = '0;
      last_shadow_valid[t] = 1'b0;
    end
    @(posedge clk);
    env_running = 1'b1;

    if (tests == "all" || tests == "directed") begin
      test_error_codes();
      test_projected_state();
      test_long_idle();
      test_round_wrap();
      test_far_round();
      test_promote_boundary();
      test_merges();
      test_merge_no_split();
      test_result_slots();
      test_reset(1'b0);
      test_reset(1'b1);
      test_sample_cycle();
    end
    if (tests == "far_round") begin
      test_far_round();
    end
    if (tests == "merges") begin
      test_merges();
    end
    if (tests == "merge_no_split") begin
      test_merge_no_split();
    end
    if (tests == "all" || tests == "random") begin
      test_random(commands, reset_every);
    end

    test_name = "end";
    $display(
        "commands: %0d transfers, %0d promotions, %0d early promote probes, %0d resets, %0d cycles with all slots held",
        transfers, promotions, early_probes, resets_done, tready_slot_stalls);
    for (int code = 0; code < 16; code++) begin
      if (error_seen[code] != 0) begin
        $display("  events with code %s: %0d", error_name(4'(code)), error_seen[code]);
      end
    end
    for (int opcode = int'(OP_ALLOC); opcode <= int'(OP_FENCE); opcode++) begin
      $display("  accepted opcode %0d: %0d", opcode, accepted_seen[opcode]);
    end
    $display(
        "races: %0d QUEUE_FULL with a pop at the check edge, %0d accepted with a pop there, %0d last rounds reached after the transfer",
        race_full_pop, race_push_pop, race_retire);
    $display("%0d cycles compared", cycle_compares);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures == 0 && checks > 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", failures, checks);
    end
  end

endmodule
