// Top-level testbench

// Bench arithmetic mixes longint, int and field widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb_top;
  import psc_pkg::*;
  import psc_frontend_pkg::build_packet_bits;
  import psc_tb_top_pkg::*;

  parameter bit SURGERY_EN = 1'b1;

  localparam realtime ClockPeriod = 2ns;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned MidResetCycles = 3;
  localparam int unsigned ProgressRounds = 50;
  localparam int unsigned StatusRounds = 10;
  localparam longint InitLimitCycles = 4200;
  localparam longint InitPollLimit = 6000;
  localparam longint SettleCycles = 100;
  localparam longint MidPacketWait = 2 * RoundCycles;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam longint ReactionRequirement = 3840;
  localparam logic [CSR_DATA_W-1:0] ConfigValue = {16'd0, 4'(MAX_DISTANCE), 4'd4, 4'd2, 3'd0,
                                                     SURGERY_EN};

  logic clk = 1'b0;
  logic rst_n;
  longint cycle;

  logic hold;

  // Bench state
  scoreboard_c sb;
  bit expect_hold;
  bit started;
  longint start_cycle;
  longint rise_cycle;
  longint first_open_cycle;
  longint hold_high_cycles;
  int unsigned corrupt_permille;
  int unsigned res_block_until_round;
  int unsigned reaction_limit;

  // CURRENT_ROUND reads of the running scenario
  int unsigned round_reads;
  longint first_round_read;
  longint last_round_read;
  longint last_round_handshake;

  // Clock and cycle count
  always #(ClockPeriod / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  psc_tb_top_harness #(
      .SURGERY_EN(SURGERY_EN)
  ) u_harness (
      .mgr_sel_i(1'b0),
      .mgr_i    ('0),
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .hold_o   (hold)
  );

  // Record the first cycle after a reset in which a data port could transfer
  always @(posedge clk) begin
    if (rst_n && first_open_cycle < 0 &&
        (u_harness.syn_tready !== 1'b0 || u_harness.cmd_tready !== 1'b0 ||
         u_harness.res_tvalid !== 1'b0 || u_harness.replay_tvalid !== 1'b0)) begin
      first_open_cycle = cycle;
    end
  end

  // Check that the block offers nothing during reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      report_c::check(u_harness.res_tvalid === 1'b0 && u_harness.replay_tvalid === 1'b0,
                      "result or replay TVALID is not low during reset");
    end
  end

  // Count cycles of a raised hold output
  always @(posedge clk) begin
    if (rst_n && started && !expect_hold && hold !== 1'b0) begin
      if (hold_high_cycles == 0) begin
        report_c::fail("hold_logical_clock_o rose in a scenario that expects no hold");
      end
      hold_high_cycles++;
    end
  end

  // Rising edges and cycles high of the hold output, whatever the scenario expects
  longint hold_rises;
  longint hold_cycles;
  logic hold_last;

  always @(posedge clk) begin
    if (rst_n && started) begin
      if (hold === 1'b1) begin
        hold_cycles++;
        if (hold_last !== 1'b1) begin
          hold_rises++;
        end
      end
      hold_last = hold;
    end
  end

  // Hold timing while SOFT_DEADLINE is one round. The block's round begins with the first
  // packet of the round before, up to BoundarySpread cycles after the bench's round, and the
  // scheduler may take a commit up to CommitSpread cycles from the decoder's commit output.
  localparam longint HoldDelay = 4;
  localparam longint BoundarySpread = 64;
  localparam longint CommitSpread = 4;

  // Cycles from a RAM read to its ECC event in the counter, and from a read handshake to the
  // sample of the register
  localparam longint EccEventLatency = 64;
  localparam longint CounterSampleDelay = 4;

  longint soft_first_round;
  longint soft_stop_round;
  longint hold_late_checked;
  longint hold_idle_checked;
  longint hold_timing_errors;
  longint hold_rise_delay_max;
  longint hold_fall_delay_max;
  logic hold_timing_last;

  // Find a span of bench rounds with SOFT_DEADLINE at one round and the default hard
  // deadline, set back later, from its second round on
  function automatic void plan_hold_timing(scenario_c sc);
    soft_first_round = -1;
    soft_stop_round = -1;
    hold_late_checked = 0;
    hold_idle_checked = 0;
    hold_timing_errors = 0;
    hold_rise_delay_max = -1;
    hold_fall_delay_max = -1;
    u_harness.last_commit_cycle = -1;
    hold_timing_last = 1'b0;
    foreach (sc.csrs[i]) begin
      if (sc.csrs[i].addr != CSR_DEADLINES) begin
        continue;
      end
      if (soft_first_round < 0 && sc.csrs[i].data[15:0] == 16'h0001) begin
        soft_first_round = sc.csrs[i].send_round + 2;
      end else if (soft_first_round >= 0 && soft_stop_round < 0) begin
        soft_stop_round = sc.csrs[i].send_round;
      end
    end
    if (soft_stop_round < 0) begin
      soft_first_round = -1;
    end
  endfunction

  // Cycle of the commit record of tile t's window that starts at a round; -1 if none came
  function automatic longint window_commit_cycle(int t, round_t first);
    for (int k = 0; k < sb.commit_cycles[t].size(); k++) begin
      if (sb.commit_firsts[t][k] == first) begin
        return sb.commit_cycles[t][k];
      end
    end
    return -1;
  endfunction

  // Cycle at which owner t committed the seam window that starts at a round; -1 if not yet,
  // -2 if the scenario expects no commit record of it
  function automatic longint seam_commit_cycle(int t, round_t first);
    for (int k = 0; k < sb.sc.seams[t].size(); k++) begin
      if (sb.sc.seams[t][k].first_round == first) begin
        return sb.seam_cycles[t][k];
      end
    end
    return -2;
  endfunction

  // Hold must be high once a window is surely late and low once none can be
  always @(posedge clk) begin
    longint boundary;
    longint committed;
    bit sure_late;
    bit maybe_late;
    if (rst_n && started && sb != null && soft_first_round >= 0 &&
        round_at(cycle) >= soft_first_round && round_at(cycle) < soft_stop_round) begin
      sure_late = 1'b0;
      maybe_late = 1'b0;
      for (int t = 0; t < NUM_TILES; t++) begin
        for (int j = 0; j < sb.sc.window_plan[t].size(); j++) begin
          boundary = start_cycle + (longint'(sb.sc.window_plan[t][j].first_round) +
                                    longint'(sb.sc.window_plan[t][j].layers)) *
              longint'(RoundCycles);
          committed = window_commit_cycle(t, sb.sc.window_plan[t][j].first_round);
          if (cycle >= boundary + BoundarySpread + HoldDelay &&
              (committed < 0 || committed > cycle + CommitSpread)) begin
            sure_late = 1'b1;
          end
          if (cycle >= boundary &&
              (committed < 0 || committed + CommitSpread + HoldDelay > cycle)) begin
            maybe_late = 1'b1;
          end
        end
      end

      // Check seam windows against the last layer that their deadlines count from
      for (int t = 0; t < NUM_TILES; t++) begin
        for (int j = 0; j < sb.sc.seam_deadlines[t].size(); j++) begin
          committed = seam_commit_cycle(t, sb.sc.seam_deadlines[t][j].first_round);
          if (committed == -2) begin
            continue;
          end
          boundary = start_cycle + (longint'(sb.sc.seam_deadlines[t][j].deadline_layer) + 1) *
              longint'(RoundCycles);
          if (cycle >= boundary + BoundarySpread + HoldDelay &&
              (committed < 0 || committed > cycle + CommitSpread)) begin
            sure_late = 1'b1;
          end
          if (cycle >= boundary &&
              (committed < 0 || committed + CommitSpread + HoldDelay > cycle)) begin
            maybe_late = 1'b1;
          end
        end
      end
      if (sure_late) begin
        hold_late_checked++;
        if (hold !== 1'b1) begin
          hold_timing_errors++;
          if (hold_timing_errors <= 5) begin
            report_c::fail("hold_logical_clock_o is low while a window is late");
          end
        end
      end else if (!maybe_late) begin
        hold_idle_checked++;
        if (hold !== 1'b0) begin
          hold_timing_errors++;
          if (hold_timing_errors <= 5) begin
            report_c::fail("hold_logical_clock_o is high while no window can be late");
          end
        end
      end

      // Measure each edge against the bench round and the last commit
      boundary = start_cycle + round_at(cycle) * longint'(RoundCycles);
      if (hold === 1'b1 && hold_timing_last !== 1'b1 && cycle - boundary > hold_rise_delay_max)
      begin
        hold_rise_delay_max = cycle - boundary;
      end
      if (hold === 1'b0 && hold_timing_last === 1'b1 && u_harness.last_commit_cycle >= 0 &&
          cycle - u_harness.last_commit_cycle > hold_fall_delay_max) begin
        hold_fall_delay_max = cycle - u_harness.last_commit_cycle;
      end
      hold_timing_last = hold;
    end
  end

  // Hold against the deadline plan of the model, in every round of a scenario that has one
  longint plan_late_checked;
  longint plan_idle_checked;
  longint plan_hold_errors;
  longint plan_commit_errors;

  // Wrong hold cycles by block round: how many, and the first one
  longint plan_low_cycles[longint];
  longint plan_low_first[longint];
  longint plan_high_cycles[longint];
  longint plan_high_first[longint];

  function automatic void plan_deadline_checks(scenario_c sc);
    plan_late_checked = 0;
    plan_idle_checked = 0;
    plan_hold_errors = 0;
    plan_commit_errors = 0;
    plan_low_cycles.delete();
    plan_low_first.delete();
    plan_high_cycles.delete();
    plan_high_first.delete();
    u_harness.round_cycle.delete();
    sb.plan_aborts(start_cycle, BoundarySpread);
  endfunction

  // Cycle at which the block's current round reached a round, or far ahead if not yet
  function automatic longint block_boundary(round_t round);
    if (u_harness.round_cycle.exists(longint'(round))) begin
      return u_harness.round_cycle[longint'(round)];
    end
    return longint'(1) << 62;
  endfunction

  // Hold must be high while a window of the plan is surely late and low while none can be. A
  // window is late from the block's boundary of its late round until its commit record, or
  // until the boundary of its abort round.
  always @(posedge clk) begin
    window_deadline_t item;
    longint late_at;
    longint end_at;
    longint committed;
    longint wrong_round;
    bit sure_late;
    bit maybe_late;
    if (rst_n && started && sb != null && sb.sc.window_deadlines.size() != 0 &&
        round_at(cycle) < longint'(sb.sc.rounds)) begin
      sure_late = 1'b0;
      maybe_late = 1'b0;
      foreach (sb.sc.window_deadlines[i]) begin
        item = sb.sc.window_deadlines[i];
        late_at = block_boundary(item.late_round);
        if (item.aborted) begin
          end_at = block_boundary(item.end_round);
          if (cycle >= late_at + HoldDelay && cycle < end_at) begin
            sure_late = 1'b1;
          end
          if (cycle >= late_at && cycle < end_at + HoldDelay) begin
            maybe_late = 1'b1;
          end
          continue;
        end
        committed = item.seam ? seam_commit_cycle(item.tile, item.first_round) :
            window_commit_cycle(item.tile, item.first_round);
        if (cycle >= late_at + HoldDelay && (committed < 0 || committed > cycle + CommitSpread))
        begin
          sure_late = 1'b1;
        end
        if (cycle >= late_at && (committed < 0 || committed + CommitSpread + HoldDelay > cycle))
        begin
          maybe_late = 1'b1;
        end
      end
      if (sure_late) begin
        plan_late_checked++;
        if (hold !== 1'b1) begin
          plan_hold_errors++;
          if (plan_hold_errors <= 5) begin
            report_c::fail($sformatf("hold_logical_clock_o is low in round %0d while a window is late",
                                     round_at(cycle)));
          end
          wrong_round = block_round_at(cycle);
          if (!plan_low_cycles.exists(wrong_round)) begin
            plan_low_cycles[wrong_round] = 0;
            plan_low_first[wrong_round] = cycle;
          end
          plan_low_cycles[wrong_round]++;
        end
      end else if (!maybe_late) begin
        plan_idle_checked++;
        if (hold !== 1'b0) begin
          plan_hold_errors++;
          if (plan_hold_errors <= 5) begin
            report_c::fail($sformatf("hold_logical_clock_o is high in round %0d while no window can be late",
                                     round_at(cycle)));
          end
          wrong_round = block_round_at(cycle);
          if (!plan_high_cycles.exists(wrong_round)) begin
            plan_high_cycles[wrong_round] = 0;
            plan_high_first[wrong_round] = cycle;
          end
          plan_high_cycles[wrong_round]++;
        end
      end
    end
  end

  // Block round in which a cycle falls, from the recorded round boundaries; -1 before them
  function automatic longint block_round_at(longint at);
    longint found;
    found = -1;
    foreach (u_harness.round_cycle[r]) begin
      if (u_harness.round_cycle[r] <= at && r > found) begin
        found = r;
      end
    end
    return found;
  endfunction

  // Every window that the plan does not abort must commit before the block reaches L + HARD
  function automatic void check_deadline_commits(scenario_c sc);
    window_deadline_t item;
    longint committed;
    longint hard_at;
    string what;
    foreach (sc.window_deadlines[i]) begin
      item = sc.window_deadlines[i];
      if (item.aborted) begin
        continue;
      end
      what = $sformatf("%s window %0d of tile %0d", item.seam ? "seam" : "tile",
                       item.first_round, item.tile);
      committed = item.seam ? seam_commit_cycle(item.tile, item.first_round) :
          window_commit_cycle(item.tile, item.first_round);
      hard_at = block_boundary(item.hard_round);
      if (committed < 0) begin
        plan_commit_errors++;
        report_c::fail($sformatf("%s: no commit record, hard deadline round %0d", what,
                                 item.hard_round));
        continue;
      end
      $display("%s: committed in round %0d (cycle %0d), earliest %0d, late %0d, hard deadline %0d",
               what, block_round_at(committed), committed, item.end_round, item.late_round,
               item.hard_round);
      if (committed >= hard_at) begin
        plan_commit_errors++;
        report_c::fail($sformatf("%s: commit record in round %0d, at or after its hard deadline round %0d (cycle %0d)",
                                 what, block_round_at(committed), item.hard_round, hard_at));
      end
    end
  endfunction

  // Report the hold and commit checks against the deadline plan; hold must have been checked
  // high if a window of the plan cannot end before the round after its late round
  function automatic void report_deadline_hold(scenario_c sc);
    bit plan_late;
    if (sc.window_deadlines.size() == 0) begin
      return;
    end
    check_deadline_commits(sc);
    plan_late = 1'b0;
    foreach (sc.window_deadlines[i]) begin
      if (sc.window_deadlines[i].end_round > sc.window_deadlines[i].late_round) begin
        plan_late = 1'b1;
      end
    end
    $display("hold against the deadline plan of %0d windows: %0d cycles checked high, %0d low, %0d wrong, %0d commits missing or at their hard deadline",
             sc.window_deadlines.size(), plan_late_checked, plan_idle_checked, plan_hold_errors,
             plan_commit_errors);

    // List the wrong cycles by the block's round, counted from its boundary
    foreach (plan_low_cycles[r]) begin
      $display("hold low in block round %0d while a window is late: %0d cycles, the first %0d cycles after the boundary",
               r, plan_low_cycles[r], plan_low_first[r] - block_boundary(round_t'(r)));
    end
    foreach (plan_high_cycles[r]) begin
      $display("hold high in block round %0d while no window can be late: %0d cycles, the first %0d cycles after the boundary",
               r, plan_high_cycles[r], plan_high_first[r] - block_boundary(round_t'(r)));
    end
    report_c::check(plan_idle_checked != 0, "deadline plan: no cycle had no late window");
    if (plan_late) begin
      report_c::check(plan_late_checked != 0,
                      "deadline plan: no cycle had a surely late window, and the plan has one");
    end
  endfunction

  // First cycle in which each result word was offered, and the OUTCOME offers of merges
  longint res_offer_cycle;
  bit res_offered;
  longint merge_outcome_cycle[$];

  always @(posedge clk) begin
    result_word_t reply;
    if (!rst_n) begin
      res_offered = 1'b0;
    end else begin
      if (u_harness.res_tvalid === 1'b1 && !res_offered) begin
        res_offered = 1'b1;
        res_offer_cycle = cycle;
      end
      if (u_harness.res_tvalid === 1'b1 && u_harness.res_tready === 1'b1) begin
        res_offered = 1'b0;
        reply = u_harness.res_tdata;
        if (started && sb != null && reply.kind == RES_OUTCOME) begin
          note_merge_outcome(reply, res_offer_cycle);
        end
      end
    end
  end

  // Record the offer cycle of a merge OUTCOME, the first one of its id, tiles and round S
  function automatic void note_merge_outcome(result_word_t reply, longint offered);
    outcome_info_t info;
    info = reply.info;
    if (info.readout) begin
      return;
    end
    foreach (sb.sc.merges[i]) begin
      if (int'(reply.id) == sb.sc.merges[i].id && reply.round == sb.sc.merges[i].start &&
          ((int'(reply.tile_a) == sb.sc.merges[i].owner &&
            int'(reply.tile_b) == sb.sc.merges[i].partner) ||
           (int'(reply.tile_b) == sb.sc.merges[i].owner &&
            int'(reply.tile_a) == sb.sc.merges[i].partner)) &&
          merge_outcome_cycle[i] < 0) begin
        merge_outcome_cycle[i] = offered;
        return;
      end
    end
  endfunction

  // Cycle, after since, at which tile t committed the window that holds round r; -1 if none
  function automatic longint commit_delay(int t, round_t r, longint since);
    for (int j = 0; j < sb.commit_cycles[t].size() && j < sb.sc.commits[t].size(); j++) begin
      if (r >= sb.sc.commits[t][j].first_round &&
          r < sb.sc.commits[t][j].first_round + round_t'(sb.sc.commits[t][j].commit_layers)) begin
        return sb.commit_cycles[t][j] - since;
      end
    end
    return -1;
  endfunction

  // Cycle, after since, at which the last seam window of a merge committed; -1 if none
  function automatic longint seam_delay(merge_rec_t merge, longint since);
    int j;
    for (int i = 0; i < sb.sc.byproducts[merge.owner].size(); i++) begin
      if (sb.sc.byproducts[merge.owner][i].stop == merge.stop) begin
        j = sb.sc.byproducts[merge.owner][i].final_seam;
        if (j >= 0 && sb.seam_cycles[merge.owner][j] >= 0) begin
          return sb.seam_cycles[merge.owner][j] - since;
        end
      end
    end
    return -1;
  endfunction

  // Print the reaction time of every merge and check it against the limit when one is set
  task automatic report_reaction(scenario_c sc);
    longint sum;
    longint worst;
    longint packet_cycle;
    longint owner_cycle;
    longint partner_cycle;
    longint reaction;
    int unsigned measured;
    round_t late_round;
    merge_rec_t merge;

    sum = 0;
    worst = 0;
    measured = 0;
    foreach (sc.merges[i]) begin
      merge = sc.merges[i];
      late_round = merge.stop + round_t'(merge.distance);
      owner_cycle = u_harness.u_frontend.delivered(merge.owner, late_round);
      partner_cycle = u_harness.u_frontend.delivered(merge.partner, late_round);
      // A scenario that ends before round E + d has no reaction time for that merge
      if (!u_harness.u_frontend.in_scenario.exists(tile_round_key(merge.owner, late_round)) ||
          !u_harness.u_frontend.in_scenario.exists(tile_round_key(merge.partner, late_round))) begin
        $display("merge id %0d, tiles %0d and %0d, S %0d, E %0d: the scenario sends no round %0d",
                 merge.id, merge.owner, merge.partner, merge.start, merge.stop, late_round);
        continue;
      end
      if (merge_outcome_cycle[i] < 0 || owner_cycle < 0 || partner_cycle < 0) begin
        $display("merge id %0d, tiles %0d and %0d, S %0d, E %0d: no reaction time (%s)", merge.id,
                 merge.owner, merge.partner, merge.start, merge.stop,
                 merge_outcome_cycle[i] < 0 ? "no OUTCOME seen" :
                 $sformatf("no packet of round %0d of both tiles", late_round));
        if (reaction_limit != 0) begin
          report_c::fail($sformatf("merge id %0d at S %0d: reaction time not measured", merge.id,
                                   merge.start));
        end
        continue;
      end
      packet_cycle = owner_cycle > partner_cycle ? owner_cycle : partner_cycle;
      reaction = merge_outcome_cycle[i] - packet_cycle;
      $display("merge id %0d, tiles %0d and %0d, S %0d, E %0d, d %0d: reaction time %0d cycles",
               merge.id, merge.owner, merge.partner, merge.start, merge.stop, merge.distance,
               reaction);
      sum += reaction;
      if (measured == 0 || reaction > worst) begin
        worst = reaction;
      end
      measured++;
      if (reaction_limit != 0) begin
        report_c::check(reaction <= longint'(reaction_limit), $sformatf(
                        "merge id %0d of tiles %0d and %0d at S %0d: reaction time %0d cycles, above the requirement of %0d",
                        merge.id, merge.owner, merge.partner, merge.start, reaction,
                        reaction_limit));
        // Show where the time went in a merge above the limit
        if (reaction > longint'(reaction_limit)) begin
          $display("merge id %0d after the packet: window of round E committed by tile %0d at %0d and tile %0d at %0d cycles, last seam window at %0d cycles (-1: not seen)",
                   merge.id, merge.owner, commit_delay(merge.owner, merge.stop, packet_cycle),
                   merge.partner, commit_delay(merge.partner, merge.stop, packet_cycle),
                   seam_delay(merge, packet_cycle));
        end
      end
    end
    if (measured != 0) begin
      $display("reaction time: %0d of %0d merges measured, mean %0d, max %0d cycles (requirement %0d)",
               measured, sc.merges.size(), sum / measured, worst, ReactionRequirement);
    end else if (sc.merges.size() != 0) begin
      $display("reaction time: none of %0d merges measured", sc.merges.size());
    end
  endtask

  // Engine times of every decode that ended cleanly
  int unsigned engine_cycles[$];
  int unsigned engine_cycles_max = 0;

`ifndef PSC_TB_NETLIST
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_engine_tap
    always @(posedge clk) begin
      if (rst_n && started && u_harness.dut.g_tile[t].u_decoder.dec_sched_done_valid_o &&
          u_harness.dut.g_tile[t].u_decoder.sched_dec_done_ready_i &&
          u_harness.dut.g_tile[t].u_decoder.dec_sched_done_o.status == DEC_OK) begin
        engine_cycles.push_back(u_harness.dut.g_tile[t].u_decoder.dec_sched_done_o.cycles_z);
        engine_cycles.push_back(u_harness.dut.g_tile[t].u_decoder.dec_sched_done_o.cycles_x);
        engine_cycles_max = max_cycles(engine_cycles_max,
                                       u_harness.dut.g_tile[t].u_decoder.dec_sched_done_o.cycles_z);
        engine_cycles_max = max_cycles(engine_cycles_max,
                                       u_harness.dut.g_tile[t].u_decoder.dec_sched_done_o.cycles_x);
      end
    end
  end
`endif

  function automatic int unsigned max_cycles(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Engine times of the seam decoders' clean decodes, both graphs; ENGINE_CYCLES_MAX covers them
  int unsigned seam_engine_cycles[$];

  function automatic void note_seam_engine(dec_done_t done);
    seam_engine_cycles.push_back(done.cycles_z);
    seam_engine_cycles.push_back(done.cycles_x);
    engine_cycles_max = max_cycles(engine_cycles_max, done.cycles_z);
    engine_cycles_max = max_cycles(engine_cycles_max, done.cycles_x);
  endfunction

  // Engine times of both seam decoders of variant A
`ifdef PSC_TB_NETLIST
  localparam bit SeamTap = 1'b0;
`else
  localparam bit SeamTap = SURGERY_EN;

  if (SURGERY_EN) begin : g_seam_tap
    for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
      always @(posedge clk) begin
        if (rst_n && started &&
            u_harness.dut.g_seam.g_engine[e].u_seam_decoder.seam_sched_done_valid_o &&
            u_harness.dut.g_seam.g_engine[e].u_seam_decoder.sched_seam_done_ready_i &&
            u_harness.dut.g_seam.g_engine[e].u_seam_decoder.seam_sched_done_o.status == DEC_OK)
        begin
          note_seam_engine(u_harness.dut.g_seam.g_engine[e].u_seam_decoder.seam_sched_done_o);
        end
      end
    end
  end
`endif

  // Print the 99th percentile, mean and maximum of a list of engine times
  function automatic void print_engine_cycles(string what, int unsigned times[$]);
    longint sum;
    int unsigned sorted[$];
    sorted = times;
    sorted.sort();
    sum = 0;
    foreach (sorted[i]) sum += sorted[i];
    if (sorted.size() > 0) begin
      $display("%s: %0d graphs, mean %0d, p99 %0d, max %0d", what, sorted.size(),
               sum / sorted.size(), sorted[(sorted.size() * 99) / 100], sorted[$]);
    end
  endfunction

  // Print the engine times per graph and check ENGINE_CYCLES_MAX against them
  task automatic report_engine_cycles();
    logic [CSR_DATA_W-1:0] data;
    longint handshake;
    print_engine_cycles("engine cycles per graph", engine_cycles);
    print_engine_cycles("seam engine cycles per graph", seam_engine_cycles);
    read_register(CSR_ENGINE_CYCLES_MAX, data, handshake);
    report_c::check_equal("ENGINE_CYCLES_MAX against the decoders' engine times", data,
                          engine_cycles_max);
  endtask

  // Measure syndrome-port stalls: cycles with a beat offered and not taken
  longint syn_stall_cycles = 0;
  longint syn_stall_run = 0;
  longint syn_stall_longest = 0;

  always @(posedge clk) begin
    if (rst_n && started && u_harness.syn_tvalid && !u_harness.syn_tready) begin
      syn_stall_cycles++;
      syn_stall_run++;
      if (syn_stall_run > syn_stall_longest) begin
        syn_stall_longest = syn_stall_run;
      end
    end else begin
      syn_stall_run = 0;
    end
  end

  // Result slots: commands taken that keep a slot, less the words taken, sampled between edges
  longint slots_held_max_blocked = 0;
  longint slots_full_stall_cycles = 0;
  bit slots_over_reported = 1'b0;
  bit slots_ready_reported = 1'b0;

  always @(negedge clk) begin
    longint held;
    if (rst_n && started) begin
      held = longint'(u_harness.u_cpu.slot_commands) - longint'(u_harness.u_cpu.results_taken);
      if (held > RESULT_SLOTS && !slots_over_reported) begin
        slots_over_reported = 1'b1;
        report_c::fail($sformatf("%0d commands hold a result slot, more than %0d", held,
                                 RESULT_SLOTS));
      end

      // Check that the command port stays closed while every slot is held
      if (held >= RESULT_SLOTS && u_harness.cmd_tready !== 1'b0 &&
          !(u_harness.res_tvalid && u_harness.res_tready) &&
          !slots_ready_reported) begin
        slots_ready_reported = 1'b1;
        report_c::fail($sformatf("cmd_tready_o is high while %0d commands hold a result slot",
                                 held));
      end
      if (u_harness.u_cpu.res_blocked(cycle)) begin
        if (held > slots_held_max_blocked) begin
          slots_held_max_blocked = held;
        end
        if (held == RESULT_SLOTS && u_harness.cmd_tvalid && !u_harness.cmd_tready) begin
          slots_full_stall_cycles++;
        end
      end
    end
  end

  function automatic longint round_at(longint at);
    return at < start_cycle ? 0 : (at - start_cycle) / RoundCycles;
  endfunction

  function automatic void set_watchdog(scenario_c sc);
    u_harness.watchdog_cycle = cycle + InitPollLimit +
        (longint'(sc.rounds) + DrainRounds + 10) * RoundCycles;
  endfunction

  task automatic read_register(input logic [CSR_ADDR_W-1:0] addr,
                               output logic [CSR_DATA_W-1:0] data, output longint handshake);
    logic [1:0] resp;
    u_harness.u_cpu.csr_read(addr, data, resp, handshake);
    report_c::check_equal($sformatf("read %03h response", addr), resp, RespOkay);
  endtask

  task automatic check_register(input logic [CSR_ADDR_W-1:0] addr,
                                input logic [CSR_DATA_W-1:0] expected, input string name);
    logic [CSR_DATA_W-1:0] data;
    longint handshake;
    read_register(addr, data, handshake);
    report_c::check_equal(name, data, expected);
  endtask

  // Poll STATUS until INIT_DONE, checking that no data port opened before it
  task automatic wait_init();
    logic [CSR_DATA_W-1:0] data;
    longint handshake;
    longint last_zero;
    last_zero = -1;
    do begin
      read_register(CSR_STATUS, data, handshake);
      if (!data[0]) begin
        last_zero = handshake;
      end
      if (handshake - rise_cycle > InitPollLimit) begin
        $fatal(1, "FAIL: STATUS.INIT_DONE still 0 %0d cycles after reset", handshake - rise_cycle);
      end
    end while (!data[0]);
    $display("INIT_DONE read at cycle %0d after reset, last read of 0 at %0d", handshake -
             rise_cycle + 1, last_zero < 0 ? 0 : last_zero - rise_cycle + 1);
    report_c::check(last_zero - rise_cycle + 1 <= InitLimitCycles + 1, $sformatf(
                    "INIT_DONE still 0 at cycle %0d after reset", last_zero - rise_cycle + 1));
    report_c::check(first_open_cycle < 0 || first_open_cycle > last_zero, $sformatf(
                    "a data port was ready or valid in cycle %0d after reset, before INIT_DONE",
                    first_open_cycle - rise_cycle + 1));
  endtask

  // Registers after the sweep, before START
  task automatic check_reset_values();
    check_register(CSR_ID, CSR_ID_VALUE, "ID");
    check_register(CSR_CONFIG, ConfigValue, "CONFIG");
    check_register(CSR_CTRL, 32'h2, "CTRL after reset");
    check_register(CSR_STATUS, 32'h1, "STATUS after the sweep");
    check_register(CSR_ROUND_PERIOD, 32'(ROUND_PERIOD_RESET), "ROUND_PERIOD after reset");
    check_register(CSR_CURRENT_ROUND, 32'h0, "CURRENT_ROUND before START");
    check_register(CSR_CMD_LEAD, 32'(CMD_LEAD_RESET), "CMD_LEAD after reset");
    check_register(CSR_LINK_TIMING, {
                   12'd0, AHEAD_ROUNDS_RESET, REPLAY_DEADLINE_RESET, RETRY_ROUNDS_RESET,
                   MISS_ROUNDS_RESET}, "LINK_TIMING after reset");
    check_register(CSR_DEADLINES, 32'h0, "DEADLINES after reset");
    check_register(CSR_SCRUB_INTERVAL, 32'(SCRUB_INTERVAL_RESET), "SCRUB_INTERVAL after reset");
    check_register(CSR_FAULT_STATUS, 32'h0, "FAULT_STATUS after reset");
    check_register(CSR_UNTRUSTED, 32'h0, "UNTRUSTED after reset");
    check_register(CSR_ENGINE_CYCLES_MAX, 32'h0, "ENGINE_CYCLES_MAX after reset");
  endtask

  // Read STATUS and CURRENT_ROUND against the hold output and the bench's round
  task automatic check_status();
    logic [CSR_DATA_W-1:0] data;
    longint handshake;
    read_register(CSR_STATUS, data, handshake);
    report_c::check(data[0] && data[2], $sformatf("STATUS %0h: INIT_DONE or RUNNING is 0", data));
    report_c::check(u_harness.hold_matches(data[1], handshake), $sformatf(
                    "STATUS.HOLD %0d disagrees with hold_logical_clock_o", data[1]));
    read_register(CSR_CURRENT_ROUND, data, handshake);
    report_c::check(longint'(data) >= round_at(handshake - RoundCycles - 120) &&
                    longint'(data) <= round_at(handshake + 4), $sformatf(
                    "CURRENT_ROUND %0d, bench round %0d", data, round_at(handshake)));

    // Check that the round never goes back and moves on between reads two rounds apart
    if (round_reads == 0) begin
      first_round_read = longint'(data);
    end else if (round_at(handshake) >= round_at(last_round_handshake) + 2) begin
      report_c::check(longint'(data) > last_round_read, $sformatf(
                      "CURRENT_ROUND %0d at bench round %0d, not after %0d at bench round %0d",
                      data, round_at(handshake), last_round_read,
                      round_at(last_round_handshake)));
    end else begin
      report_c::check(longint'(data) >= last_round_read, $sformatf(
                      "CURRENT_ROUND went back from %0d to %0d", last_round_read, data));
    end
    round_reads++;
    last_round_read = longint'(data);
    last_round_handshake = handshake;
  endtask

  // Check that the run read CURRENT_ROUND more than once and saw it advance
  task automatic check_round_advanced();
    report_c::check(round_reads >= 2 && last_round_read > first_round_read, $sformatf(
                    "CURRENT_ROUND did not advance: %0d reads, first %0d, last %0d", round_reads,
                    first_round_read, last_round_read));
  endtask

  // Counters against the traffic that the models sent
  // Check an ECC counter read at a handshake against the injector's reads before it
  function automatic void check_ecc_count(string what, int unsigned bits,
                                           logic [CSR_DATA_W-1:0] seen, longint handshake);
    int unsigned least;
    int unsigned most;
    least = u_harness.u_upset.reads_until(bits, handshake - EccEventLatency);
    most = u_harness.u_upset.reads_until(bits, handshake + CounterSampleDelay);
    report_c::check(longint'(seen) >= least && longint'(seen) <= most, $sformatf(
                    "%s: saw %0d, expected %0d to %0d (%0d reads in the whole run)", what, seen,
                    least, most, u_harness.u_upset.reads_until(bits, cycle)));
  endfunction

  task automatic check_counters();
    logic [CSR_DATA_W-1:0] count[NUM_COUNTERS];
    longint handshake;
    longint read_at[NUM_COUNTERS];
    longint packets;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      read_register(CSR_COUNTER_BASE + CSR_ADDR_W'(4 * i), count[i], handshake);
      read_at[i] = handshake;
    end
    packets = longint'(count[CNT_PKT_GOOD]) + longint'(count[CNT_PKT_CRC]) +
        longint'(count[CNT_PKT_STRAY]) + longint'(count[CNT_PKT_DUPLICATE]) +
        longint'(count[CNT_PKT_LATE]);
    $display("counters: good %0d crc %0d stray %0d duplicate %0d late %0d requests %0d erased %0d",
             count[CNT_PKT_GOOD], count[CNT_PKT_CRC], count[CNT_PKT_STRAY],
             count[CNT_PKT_DUPLICATE], count[CNT_PKT_LATE], count[CNT_REPLAY_REQUEST],
             count[CNT_ROUND_ERASED]);
    $display("counters: windows done %0d late %0d abort %0d restart %0d, commands %0d accepted %0d rejected",
             count[CNT_WINDOW_DONE], count[CNT_WINDOW_LATE], count[CNT_WINDOW_ABORT],
             count[CNT_WINDOW_RESTART], count[CNT_CMD_ACCEPT], count[CNT_CMD_REJECT]);
    report_c::check_equal("packet counters against packets sent", packets,
                          u_harness.u_frontend.packets_sent);
    report_c::check_equal("PKT_CRC against corrupted packets", count[CNT_PKT_CRC],
                          u_harness.u_frontend.corrupted);
    report_c::check_equal("CMD_ACCEPT + CMD_REJECT against commands sent",
                          longint'(count[CNT_CMD_ACCEPT]) + longint'(count[CNT_CMD_REJECT]),
                          u_harness.u_cpu.commands_sent);
    report_c::check_equal("CMD_REJECT against expected ERROR words", count[CNT_CMD_REJECT],
                          sb.error_words);

    // Every dropped packet erases its tile-round at the replay deadline, and so does every
    // round whose transmissions are all corrupted or whose raw row the scenario upsets
    if (sb.sc.drop_keys.num() != 0) begin
      $display("dropped packets: %0d, replay requests for them %0d", sb.sc.drop_keys.num(),
               u_harness.u_frontend.drop_requests);
    end
    report_c::check_equal("ROUND_ERASED against dropped and erased tile-rounds",
                          count[CNT_ROUND_ERASED],
                          sb.sc.drop_keys.num() + sb.sc.erase_keys.num());

    // Check that every damaged first transmission was followed by a good replay or an erasure
    foreach (u_harness.u_frontend.damaged_keys[key]) begin
      report_c::check(u_harness.u_frontend.delivered_cycle.exists(key) ||
                      sb.sc.erase_keys.exists(key),
                      $sformatf("tile %0d round %0d: corrupted, and neither replayed whole nor erased",
                                key >> ROUND_W, round_t'(key)));
    end
    $display("corrupted first transmissions: %0d, %0d of them erased",
             u_harness.u_frontend.damaged_keys.num(),
             sb.sc.corrupt_all_keys.num());

    // ECC events against the reads of upset words that the injector saw before the counter
    // read; the scrubber still runs, so a read within EccEventLatency cycles of it may or may
    // not be counted yet
    $display("counters: ECC corrected %0d uncorrectable %0d", count[CNT_ECC_CORRECTED],
             count[CNT_ECC_UNCORRECTABLE]);
    check_ecc_count("ECC_CORRECTED against reads of words with one bit upset", 1,
                    count[CNT_ECC_CORRECTED], read_at[CNT_ECC_CORRECTED]);
    check_ecc_count("ECC_UNCORRECTABLE against reads of words with two bits upset", 2,
                    count[CNT_ECC_UNCORRECTABLE], read_at[CNT_ECC_UNCORRECTABLE]);

    // Counters that the scenario names
    foreach (sb.sc.counters[i]) begin
      report_c::check_equal($sformatf("counter %0d", i), count[i], sb.sc.counters[i]);
    end
    foreach (sb.sc.counters_min[i]) begin
      report_c::check(longint'(count[i]) >= sb.sc.counters_min[i], $sformatf(
                      "counter %0d is %0d, expected at least %0d", i, count[i],
                      sb.sc.counters_min[i]));
    end
    if (sb.sc.counters_min.exists(CNT_WINDOW_LATE)) begin
      report_c::check(hold_rises != 0, "no window became late, hold_logical_clock_o never rose");
      report_c::check(hold === 1'b0, "hold_logical_clock_o is still high at the end");
    end
    if (soft_first_round >= 0) begin
      $display("hold timing, rounds %0d to %0d: %0d cycles checked high, %0d low, %0d wrong; edges at most %0d cycles into a round (rise) and %0d after a commit (fall)",
               soft_first_round, soft_stop_round - 1, hold_late_checked, hold_idle_checked,
               hold_timing_errors, hold_rise_delay_max, hold_fall_delay_max);
      report_c::check(hold_late_checked != 0 && hold_idle_checked != 0,
                      "hold timing: no cycle had a surely late window, or none had no late one");
    end
  endtask

  // Fault log against the records that the scenario expects, in any order between tiles and
  // kinds
  task automatic check_fault_log(scenario_c sc);
    logic [CSR_DATA_W-1:0] data;
    longint handshake;
    fault_record_t record;
    int unsigned level;
    bit matched[$];
    bit found;
    bit window_first;

    read_register(CSR_FAULT_STATUS, data, handshake);
    level = data[4:0];
    report_c::check(!data[8], "fault log overflowed");
    $display("fault log: %0d records, %0d expected", level, sc.faults.size());
    report_c::check_equal("fault log level", level, sc.faults.size());
    foreach (sc.faults[i]) begin
      matched.push_back(1'b0);
    end
    for (int n = 0; n < level; n++) begin
      read_register(CSR_FAULT_DATA, data, handshake);
      record = fault_record_t'(data);
      $display("fault record %0d: kind %0d tile %0d round %0d", n, record.kind, record.tile,
               record.round);
      found = 1'b0;
      foreach (sc.faults[i]) begin
        if (found || matched[i] || sc.faults[i].kind != record.kind ||
            sc.faults[i].tile != record.tile) begin
          continue;
        end
        window_first = 1'b0;
        for (int j = 0; j < sc.window_plan[record.tile].size(); j++) begin
          window_first |= sc.window_plan[record.tile][j].first_round == record.round;
        end
        if (sc.faults[i].round_any ? window_first : sc.faults[i].round == record.round) begin
          matched[i] = 1'b1;
          found = 1'b1;
        end
      end
      report_c::check(found, $sformatf("fault record %08h (kind %0d tile %0d round %0d) is not expected",
                                       data, record.kind, record.tile, record.round));
    end
    foreach (sc.faults[i]) begin
      report_c::check(matched[i], $sformatf("expected fault record kind %0d tile %0d round %s not logged",
                                            sc.faults[i].kind, sc.faults[i].tile,
                                            sc.faults[i].round_any ? "of a window" :
                                            $sformatf("%0d", sc.faults[i].round)));
    end
    check_register(CSR_FAULT_DATA, 32'h0, "FAULT_DATA of the emptied log");
  endtask

  // Every window aborted at its hard deadline: counters, untrusted flags and the fault log
  task automatic check_aborts(scenario_c sc);
    logic [CSR_DATA_W-1:0] data;
    logic [CSR_DATA_W-1:0] untrusted_mask;
    logic [CSR_DATA_W-1:0] status;
    longint handshake;
    fault_record_t record;
    int unsigned level;
    int unsigned kept[NUM_TILES];
    round_t last_layer;
    longint kept_last_max;
    longint lost_last_min;

    $display("checking %0d aborted windows", sc.expect_aborts);
    report_c::check_equal("windows in the plan against expect_aborts", sc.windows,
                          sc.expect_aborts);
    report_c::check_equal("commit records of a run without commits", sb.commits_total(), 0);
    read_register(CSR_COUNTER_BASE + CSR_ADDR_W'(4 * CNT_WINDOW_ABORT), data, handshake);
    report_c::check_equal("WINDOW_ABORT counter", data, sc.expect_aborts);
    read_register(CSR_COUNTER_BASE + CSR_ADDR_W'(4 * CNT_WINDOW_DONE), data, handshake);
    report_c::check_equal("WINDOW_DONE counter", data, 0);

    // Check the untrusted flag of every tile with a window
    untrusted_mask = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (sc.window_plan[t].size() != 0) begin
        untrusted_mask[t] = 1'b1;
      end
    end
    check_register(CSR_UNTRUSTED, untrusted_mask, "UNTRUSTED after the aborts");

    // Level and overflow of the log, which nothing has read yet
    level = sc.expect_aborts > FaultLogDepth ? FaultLogDepth : sc.expect_aborts;
    status = level;
    status[8] = sc.expect_aborts > FaultLogDepth;
    check_register(CSR_FAULT_STATUS, status, "FAULT_STATUS after the aborts");

    // Pop the records: per tile a prefix of its windows, in round order
    for (int t = 0; t < NUM_TILES; t++) begin
      kept[t] = 0;
    end
    for (int i = 0; i < level; i++) begin
      read_register(CSR_FAULT_DATA, data, handshake);
      record = fault_record_t'(data);
      report_c::check_equal($sformatf("fault record %0d kind", i), record.kind,
                            FAULT_WINDOW_ABORT);
      if (record.tile >= NUM_TILES || kept[record.tile] >= sc.window_plan[record.tile].size())
      begin
        report_c::fail($sformatf("fault record %0d (%08h) names tile %0d, which has no window left",
                                 i, data, record.tile));
        continue;
      end
      report_c::check_equal($sformatf("fault record %0d of tile %0d: first round of window %0d", i,
                                      record.tile, kept[record.tile]), record.round,
                            sc.window_plan[record.tile][kept[record.tile]].first_round);
      kept[record.tile]++;
    end

    // Check that the log lost the windows aborted last: no lost window ends before a kept one
    kept_last_max = -1;
    lost_last_min = -1;
    for (int t = 0; t < NUM_TILES; t++) begin
      for (int j = 0; j < sc.window_plan[t].size(); j++) begin
        last_layer = sc.window_plan[t][j].first_round + round_t'(sc.window_plan[t][j].layers) - 1;
        if (j < kept[t]) begin
          if (longint'(last_layer) > kept_last_max) begin
            kept_last_max = longint'(last_layer);
          end
        end else if (lost_last_min < 0 || longint'(last_layer) < lost_last_min) begin
          lost_last_min = longint'(last_layer);
        end
      end
    end
    if (lost_last_min >= 0) begin
      report_c::check(kept_last_max <= lost_last_min, $sformatf(
                      "fault log kept a window with last layer %0d and lost one with last layer %0d",
                      kept_last_max, lost_last_min));
    end
    $display("fault log: %0d records of tiles 0 to %0d: %0d %0d %0d %0d %0d %0d %0d %0d", level,
             NUM_TILES - 1, kept[0], kept[1], kept[2], kept[3], kept[4], kept[5], kept[6],
             kept[7]);
    check_register(CSR_FAULT_DATA, 32'h0, "FAULT_DATA of the emptied log");
    status[4:0] = '0;
    check_register(CSR_FAULT_STATUS, status, "FAULT_STATUS of the emptied log");
  endtask

  // Slot stall of a run with the result port held, and the exact FRAME replies
  task automatic check_slots_and_frames(scenario_c sc);
    report_c::check_equal("exact FRAME replies checked", sb.exact_checked,
                          sc.frame_words.size());
    if (res_block_until_round == 0) begin
      return;
    end
    $display("result port held until round %0d: at most %0d slots held, %0d cycles stalled at %0d",
             res_block_until_round, slots_held_max_blocked, slots_full_stall_cycles,
             RESULT_SLOTS);
    report_c::check_equal("result slots held while the port was held", slots_held_max_blocked,
                          RESULT_SLOTS);
    report_c::check(slots_full_stall_cycles > 0,
                    "the command port never stalled with every result slot held");
    report_c::check_equal("result words against commands that keep a slot",
                          u_harness.u_cpu.results_taken, u_harness.u_cpu.slot_commands);
  endtask

  // Run a scenario from the end of its reset; stop midway for a reset when asked
  task automatic run_scenario(scenario_c sc, bit stop_midway);
    logic [1:0] resp;
    longint handshake;
    longint round;
    longint last_round;
    bit finished;

    wait_init();
    u_harness.u_cpu.res_ready_force = 1'b0;
    check_reset_values();

    // Start the timer, keeping SCRUB_EN
    u_harness.u_cpu.csr_write(CSR_CTRL, 32'h3, 4'b0001, resp, handshake);
    report_c::check_equal("CTRL write response", resp, RespOkay);
    start_cycle = handshake;
    started = 1'b1;
    expect_hold = sc.expect_hold;
    hold_high_cycles = 0;
    hold_rises = 0;
    hold_cycles = 0;
    hold_last = 1'b0;
    plan_hold_timing(sc);
    plan_deadline_checks(sc);
    merge_outcome_cycle.delete();
    foreach (sc.merges[i]) begin
      merge_outcome_cycle.push_back(-1);
    end
    sb.seam_tap = SeamTap;
    if (sc.seam_count() != 0 && !SeamTap) begin
      report_c::fail($sformatf(
                     "%0d seam commit records expected and variant B has no seam decoder",
                     sc.seam_count()));
    end
    slots_held_max_blocked = 0;
    slots_full_stall_cycles = 0;
    round_reads = 0;
    u_harness.u_frontend.start(sc, start_cycle, corrupt_permille);
    u_harness.u_cpu.start(sc, sb, start_cycle);
    u_harness.u_upset.start(start_cycle);
    foreach (sc.upsets[i]) begin
      void'(u_harness.u_upset.add_text(sc.upsets[i]));
    end
    $display("START at cycle %0d", start_cycle);

    // Check RUNNING and the first round as soon as START has been written
    check_status();

    last_round = -1;
    finished = 1'b0;
    while (!finished) begin
      @(posedge clk);
      round = round_at(cycle);
      if (round != last_round) begin
        last_round = round;
        if (!expect_hold) begin
          report_c::check(hold_high_cycles == 0, $sformatf(
                          "hold_logical_clock_o was high for %0d cycles", hold_high_cycles));
        end
        if (round % ProgressRounds == 0) begin
          $display("round %0d: packets sent %0d, commands sent %0d, results seen %0d, commits seen %0d",
                   round, u_harness.u_frontend.packets_sent, u_harness.u_cpu.commands_sent,
                   sb.results_seen, sb.commits_total());
        end
        if (round % StatusRounds == 1) begin
          check_status();
        end
      end
      if (stop_midway && round >= sc.rounds / 2) begin
        check_round_advanced();
        return;
      end
      if (round >= sc.rounds && sb.complete() && u_harness.u_frontend.done() &&
          u_harness.u_cpu.done()) begin
        finished = 1'b1;
        $display("scenario complete at round %0d: %0d results, %0d FRAME replies, %0d commits",
                 round, sb.results_seen, sb.frames_checked, sb.commits_total());
      end else if (round >= sc.rounds + DrainRounds) begin
        report_c::fail($sformatf("drain limit of %0d rounds passed", DrainRounds));
        sb.report_missing();
        if (!u_harness.u_cpu.done()) begin
          report_c::fail($sformatf("command %0d of %0d not sent%s", u_harness.u_cpu.next_cmd,
                                   sc.cmds.size(), (u_harness.u_cpu.next_cmd < sc.cmds.size() &&
                                   sc.cmds[u_harness.u_cpu.next_cmd].after_id >= 0) ?
                                   $sformatf(", waiting for the token of id %0d",
                                             sc.cmds[u_harness.u_cpu.next_cmd].after_id) : ""));
        end
        finished = 1'b1;
      end
    end
    report_c::check(sb.complete(), "scenario incomplete");

    repeat (SettleCycles) begin
      @(posedge clk);
    end
    check_status();
    check_round_advanced();
    check_counters();
    report_deadline_hold(sc);
    report_c::check_equal("scenario register writes made", u_harness.u_cpu.csr_writes,
                          sc.csrs.size());
    if (sc.expect_aborts >= 0) begin
      check_aborts(sc);
    end else if (sc.check_faults) begin
      check_fault_log(sc);
    end
    u_harness.u_upset.report();
    check_slots_and_frames(sc);
    sb.check_seam_detail();
    $display("hold_logical_clock_o: %0d rising edges, %0d cycles high, expect_hold %0d",
             hold_rises, hold_cycles, expect_hold);
    report_reaction(sc);
    report_engine_cycles();
    $display("syndrome port: %0d stall cycles, longest stall %0d cycles", syn_stall_cycles,
             syn_stall_longest);
    report_c::check_equal("syndrome port stall cycles", syn_stall_cycles, 0);
  endtask

  // Assert the reset in mid-traffic and present a transfer on every input after it
  task automatic reset_midway(scenario_c next);
    scoreboard_c previous;
    cmd_word_t command;
    result_word_t error;
    error_info_t info;
    logic [CSR_DATA_W-1:0] data;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    longint write_handshake;
    longint read_handshake;
    longint wait_limit;
    bit used_id[256];

    wait_limit = cycle + MidPacketWait;
    while (!u_harness.u_frontend.mid_packet() && cycle < wait_limit) begin
      @(posedge clk);
    end
    $display("reset at cycle %0d, round %0d, %s", cycle, round_at(cycle),
             u_harness.u_frontend.mid_packet() ? "in mid-packet" : "between packets");
    #(ClockPeriod * 0.3);
    rst_n = 1'b0;
    started = 1'b0;
    engine_cycles.delete();
    seam_engine_cycles.delete();
    engine_cycles_max = 0;
    u_harness.u_frontend.flush();
    u_harness.u_cpu.flush();
    u_harness.u_upset.flush();
    repeat (MidResetCycles) begin
      @(posedge clk);
    end

    // Next scenario, with the words of the cut one kept as stale
    previous = sb;
    sb = new(next);
    u_harness.sb = sb;
    sb.take_stale(previous);
    set_watchdog(next);

    // Command that fails BAD_OPCODE, with an id the next scenario does not use
    foreach (next.cmds[i]) begin
      used_id[next.cmds[i].word[59:52]] = 1'b1;
    end
    command = '0;
    for (int id = 255; id >= 0; id--) begin
      if (!used_id[id]) begin
        command.id = CMD_ID_W'(id);
        break;
      end
    end
    info = '0;
    info.code = ERR_BAD_OPCODE;
    error = '0;
    error.kind = RES_ERROR;
    error.id = command.id;
    error.info = info;
    sb.add_expected(error);
    u_harness.u_cpu.sb = sb;
    u_harness.u_cpu.inject(command);
    u_harness.u_cpu.res_ready_force = 1'b1;

    // Good packet of a tile that is not live
    u_harness.u_frontend.inject(build_packet_bits(4'(NUM_TILES - 1), PKT_SYNDROME, 1'b0, '0, '0));

    #(ClockPeriod * 0.45);
    rst_n = 1'b1;
    rise_cycle = cycle;
    first_open_cycle = -1;

    // Register write and read in cycle 1
    @(posedge clk);
    fork
      u_harness.u_cpu.csr_write(CSR_ROUND_PERIOD, 32'(ROUND_PERIOD_RESET), 4'hF, write_resp,
                      write_handshake);
      u_harness.u_cpu.csr_read(CSR_ID, data, read_resp, read_handshake);
    join
    $display("register write taken at edge %0d, read at edge %0d after reset",
             write_handshake - rise_cycle + 1, read_handshake - rise_cycle + 1);
    report_c::check(write_handshake - rise_cycle + 1 inside {[4 : 5]}, $sformatf(
                    "write started in cycle 1 taken at edge %0d after reset, expected 4 or 5",
                    write_handshake - rise_cycle + 1));
    report_c::check(read_handshake - rise_cycle + 1 inside {[4 : 5]}, $sformatf(
                    "read started in cycle 1 taken at edge %0d after reset, expected 4 or 5",
                    read_handshake - rise_cycle + 1));
    report_c::check_equal("write response after reset", write_resp, RespOkay);
    report_c::check_equal("read response after reset", read_resp, RespOkay);
    report_c::check_equal("ID after reset", data, CSR_ID_VALUE);
  endtask

  // Refuse a scenario whose checks need the taps on RTL names
  function automatic void check_ports_only(scenario_c sc);
    report_c::check(sc.windows == 0 && sc.commit_count() == 0 && sc.seam_count() == 0 &&
                    sc.upsets.size() == 0, $sformatf(
                    "%0d windows, %0d commit records, %0d seam records and %0d upsets: a netlist bench checks the ports only",
                    sc.windows, sc.commit_count(), sc.seam_count(), sc.upsets.size()));
  endfunction

  initial begin
    string path;
    string path_after_reset;
    int unsigned seed;
    int unsigned res_ready_permille;
    scenario_c sc;
    scenario_c sc_after_reset;

    // Start from a released reset and assert it before the first edge, so that every flop of
    // the design sees a falling edge whatever its random start value
    rst_n = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    started = 1'b0;
    expect_hold = 1'b0;
    start_cycle = 0;
    first_open_cycle = -1;
    hold_high_cycles = 0;
    u_harness.watchdog_cycle = InitPollLimit;
    sb = null;

    seed = plusarg_number("seed", 1);
    corrupt_permille = plusarg_number("corrupt_permille", 0);
    res_ready_permille = plusarg_number("res_ready_permille", 700);
    res_block_until_round = plusarg_number("res_block_until_round", 0);
    reaction_limit = plusarg_number("reaction_limit", 0);
    path = plusarg_text("scenario", "FILE");
    if (!$value$plusargs("scenario_after_reset=%s", path_after_reset)) begin
      path_after_reset = "";
    end
    u_harness.u_cpu.res_ready_permille = res_ready_permille;
    u_harness.u_cpu.res_block_until_round = res_block_until_round;
    $display("tb_top: seed %0d, SURGERY_EN %0d, corrupt %0d/1000, result ready %0d/1000, result port held until round %0d, reaction limit %0d, seam tap %0d",
             seed, SURGERY_EN, corrupt_permille, res_ready_permille, res_block_until_round,
             reaction_limit, SeamTap);

    // Read every scenario before the run
    sc = new(path);
    void'(sc.load());
    $display("%s", sc.summary());
    report_c::check(sc.surgery_en == SURGERY_EN, $sformatf(
                    "%s is for variant %s, the bench has SURGERY_EN %0d", path,
                    sc.surgery_en ? "A" : "B", SURGERY_EN));
    if (path_after_reset != "") begin
      sc_after_reset = new(path_after_reset);
      void'(sc_after_reset.load());
      $display("%s", sc_after_reset.summary());
      report_c::check(sc_after_reset.surgery_en == SURGERY_EN, $sformatf(
                      "%s is for another variant", path_after_reset));
    end
`ifdef PSC_TB_NETLIST
    // Commit records and engine times come from taps on RTL names, which a netlist lacks
    check_ports_only(sc);
    if (path_after_reset != "") begin
      check_ports_only(sc_after_reset);
    end
`endif
    if (report_c::failures != 0) begin
      $fatal(1, "FAIL: %0d scenario errors", report_c::failures);
    end

    // Reset, released between clock edges
    sb = new(sc);
    u_harness.sb = sb;
    set_watchdog(sc);
    repeat (ResetCycles) begin
      @(posedge clk);
    end
    #(ClockPeriod * 0.45);
    rst_n = 1'b1;
    rise_cycle = cycle;

    if (path_after_reset != "") begin
      run_scenario(sc, 1'b1);
      reset_midway(sc_after_reset);
      run_scenario(sc_after_reset, 1'b0);
    end else begin
      run_scenario(sc, 1'b0);
    end

    report_c::finish();
  end

endmodule
