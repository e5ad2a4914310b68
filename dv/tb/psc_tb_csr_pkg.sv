// Health and CSR bench classes

`ifndef PSC_CHECK_EQ
`define PSC_CHECK_EQ(WHAT, SEEN, EXPECTED) \
  psc_tb_csr_report::expect_equal(WHAT, 64'(SEEN), 64'(EXPECTED))
`endif

package psc_tb_csr_pkg;
  import psc_pkg::*;
  import psc_tb_csr_regs_pkg::*;

  localparam int unsigned TB_FAULT_SOURCES = 4;
  localparam int unsigned TB_LATE_SOURCES = 16;
  localparam int unsigned TB_NUM_ENGINES = NUM_TILES + NUM_SEAM_ENGINES;
  localparam int unsigned TB_LOG_DEPTH = PSC_FAULT_LOG_DEPTH;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [31:0] COUNTER_MAX = 32'hFFFF_FFFF;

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
  } csr_in_t;

  // Register port, unit side
  typedef struct packed {
    logic awready;
    logic wready;
    logic bvalid;
    logic [1:0] bresp;
    logic arready;
    logic rvalid;
    logic [CSR_DATA_W-1:0] rdata;
    logic [1:0] rresp;
  } csr_out_t;

  // Unit inputs other than the register port
  typedef struct packed {
    logic init_done;
    logic running;
    round_t round;
    logic [NUM_COUNTERS-1:0] events;
    logic [TB_FAULT_SOURCES-1:0] fault_valid;
    fault_record_t [TB_FAULT_SOURCES-1:0] fault;
    logic [NUM_TILES-1:0] untrusted_set;
    logic [NUM_TILES-1:0] alloc;
    logic [TB_LATE_SOURCES-1:0] late;
    logic [TB_NUM_ENGINES-1:0] done_valid;
    dec_done_t [TB_NUM_ENGINES-1:0] done;
  } unit_in_t;

  // Unit outputs other than the register port
  typedef struct packed {
    logic [TB_FAULT_SOURCES-1:0] fault_ready;
    logic [NUM_TILES-1:0] untrusted;
    logic hold;
    logic start;
    logic [15:0] round_period;
    logic [7:0] cmd_lead;
    logic [3:0] miss_rounds;
    logic [3:0] retry_rounds;
    logic [7:0] replay_deadline;
    logic [3:0] ahead_rounds;
    logic [7:0] soft_deadline;
    logic [7:0] hard_deadline;
    logic scrub_en;
    logic [15:0] scrub_interval;
  } unit_out_t;

  typedef struct packed {
    logic write;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] data;
    logic [3:0] strb;
  } csr_req_t;

  typedef struct {
    int tag;
    csr_req_t req;
    logic [CSR_DATA_W-1:0] rdata;
    logic [1:0] resp;
    longint hs_cycle;
    longint done_cycle;
  } csr_done_t;

  // Check counts shared by every class of the bench
  class psc_tb_csr_report;
    static int unsigned checks = 0;
    static int unsigned failures = 0;
    static longint cycle = 0;
    static int unsigned print_limit = 60;
    static int unsigned stop_limit = 2000;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        failures++;
        if (failures <= print_limit) begin
          $display("ERROR: cycle %0d: %s", cycle, what);
        end
        if (failures == print_limit) begin
          $display("further failures are counted but not printed");
        end
        if (failures >= stop_limit) begin
          $display("%0d passed, %0d failed", checks - failures, failures);
          $fatal(1, "FAIL: stopped after %0d failures", failures);
        end
      end
    endfunction

    static function void expect_equal(string what, logic [63:0] seen, logic [63:0] expected);
      check(seen === expected, $sformatf("%s: saw %0h, expected %0h", what, seen, expected));
    endfunction
  endclass

  // AXI4-Lite manager with random valid timing and response backpressure
  class psc_tb_csr_master;
    int max_delay;
    int ready_percent;
    int next_tag;
    csr_req_t write_queue[$];
    int write_tags[$];
    csr_req_t read_queue[$];
    int read_tags[$];
    csr_done_t done_queue[$];

    // Current write address and data phase
    bit write_active;
    csr_req_t write_current;
    int write_tag;
    int aw_wait;
    int w_wait;
    bit write_sent;
    csr_done_t write_flight;

    // Current read address phase
    bit read_active;
    csr_req_t read_current;
    int read_tag;
    int ar_wait;
    bit read_sent;
    csr_done_t read_flight;

    bit bready_now;
    bit rready_now;

    // Fixed valid delays of the next transaction of a channel, unused while negative, and
    // response channels held off while set
    int aw_delay_next = -1;
    int w_delay_next = -1;
    int ar_delay_next = -1;
    bit hold_b = 0;
    bit hold_r = 0;

    function new();
      max_delay = 0;
      ready_percent = 100;
      next_tag = 1;
      flush();
    endfunction

    function void flush();
      write_queue.delete();
      write_tags.delete();
      read_queue.delete();
      read_tags.delete();
      write_active = 0;
      read_active  = 0;
      drop_responses();
    endfunction

    // Forget the transactions whose response a reset has lost
    function void drop_responses();
      write_sent = 0;
      read_sent  = 0;
    endfunction

    function int push(csr_req_t req);
      int tag;
      tag = next_tag++;
      if (req.write) begin
        write_queue.push_back(req);
        write_tags.push_back(tag);
      end else begin
        read_queue.push_back(req);
        read_tags.push_back(tag);
      end
      return tag;
    endfunction

    function bit idle();
      return write_queue.size() == 0 && read_queue.size() == 0 && !write_active && !read_active &&
          !write_sent && !read_sent;
    endfunction

    function int pending_writes();
      return write_queue.size() + int'(write_active) + int'(write_sent);
    endfunction

    function int pending_reads();
      return read_queue.size() + int'(read_active) + int'(read_sent);
    endfunction

    function bit take_done(int tag, output csr_done_t done);
      foreach (done_queue[i]) begin
        if (done_queue[i].tag == tag) begin
          done = done_queue[i];
          done_queue.delete(i);
          return 1;
        end
      end
      return 0;
    endfunction

    function int pick_delay();
      if (max_delay == 0) return 0;
      if ($urandom_range(99) < 40) return 0;
      return $urandom_range(max_delay);
    endfunction

    // Drive one cycle
    function void drive(ref csr_in_t value);
      if (!write_active && write_queue.size() != 0) begin
        write_current = write_queue.pop_front();
        write_tag = write_tags.pop_front();
        write_active = 1;
        aw_wait = pick_delay();
        w_wait = pick_delay();
        if (aw_delay_next >= 0 || w_delay_next >= 0) begin
          aw_wait = aw_delay_next < 0 ? 0 : aw_delay_next;
          w_wait = w_delay_next < 0 ? 0 : w_delay_next;
          aw_delay_next = -1;
          w_delay_next = -1;
        end
      end
      if (!read_active && read_queue.size() != 0) begin
        read_current = read_queue.pop_front();
        read_tag = read_tags.pop_front();
        read_active = 1;
        ar_wait = pick_delay();
        if (ar_delay_next >= 0) begin
          ar_wait = ar_delay_next;
          ar_delay_next = -1;
        end
      end
      bready_now = ($urandom_range(99) < ready_percent);
      rready_now = ($urandom_range(99) < ready_percent);
      if (hold_b) bready_now = 0;
      if (hold_r) rready_now = 0;

      value.awvalid = write_active && aw_wait == 0;
      value.wvalid = write_active && w_wait == 0;
      value.awaddr = value.awvalid ? write_current.addr : CSR_ADDR_W'($urandom);
      value.wdata = value.wvalid ? write_current.data : $urandom;
      value.wstrb = value.wvalid ? write_current.strb : 4'($urandom);
      value.bready = bready_now;
      value.arvalid = read_active && ar_wait == 0;
      value.araddr = value.arvalid ? read_current.addr : CSR_ADDR_W'($urandom);
      value.rready = rready_now;
    endfunction

    // Observe the end of the cycle
    function void observe(csr_in_t value, csr_out_t out, longint cycle);
      if (write_sent && out.bvalid && value.bready) begin
        write_flight.resp = out.bresp;
        write_flight.done_cycle = cycle;
        done_queue.push_back(write_flight);
        write_sent = 0;
      end
      if (read_sent && out.rvalid && value.rready) begin
        read_flight.rdata = out.rdata;
        read_flight.resp = out.rresp;
        read_flight.done_cycle = cycle;
        done_queue.push_back(read_flight);
        read_sent = 0;
      end
      if (done_queue.size() > 256) begin
        void'(done_queue.pop_front());
      end

      if (value.awvalid && value.wvalid && out.awready && out.wready) begin
        write_flight.tag = write_tag;
        write_flight.req = write_current;
        write_flight.rdata = '0;
        write_flight.resp = '0;
        write_flight.hs_cycle = cycle;
        write_flight.done_cycle = 0;
        write_sent = 1;
        write_active = 0;
      end else if (write_active) begin
        if (aw_wait > 0) aw_wait--;
        if (w_wait > 0) w_wait--;
      end
      if (value.arvalid && out.arready) begin
        read_flight.tag = read_tag;
        read_flight.req = read_current;
        read_flight.rdata = '0;
        read_flight.resp = '0;
        read_flight.hs_cycle = cycle;
        read_flight.done_cycle = 0;
        read_sent = 1;
        read_active = 0;
      end else if (read_active) begin
        if (ar_wait > 0) ar_wait--;
      end
    endfunction
  endclass

  // Fault record source: holds valid and the record until ready
  class psc_tb_fault_source;
    int unsigned index;
    fault_record_t queue[$];
    bit valid;
    fault_record_t record;
    int offer_percent;
    int unsigned sent;

    function new(int unsigned source_index);
      index = source_index;
      offer_percent = 0;
      sent = 0;
      reset();
    endfunction

    function void reset();
      valid = 0;
      queue.delete();
    endfunction

    function void drive(bit quiet, ref logic valid_o, ref fault_record_t record_o);
      if (!valid && !quiet) begin
        if (queue.size() != 0) begin
          record = queue.pop_front();
          valid  = 1;
        end else if (offer_percent != 0 && $urandom_range(99) < offer_percent) begin
          record = $urandom;
          valid  = 1;
        end
      end
      valid_o  = valid;
      record_o = valid ? record : fault_record_t'($urandom);
    endfunction

    function void observe(logic ready);
      if (valid && ready) begin
        valid = 0;
        sent++;
      end
    endfunction
  endclass

  // Reference model of the unit
  class psc_tb_csr_model;
    bit surgery_en;

    // Register port
    bit open;
    bit bvalid;
    logic [1:0] bresp;
    bit rvalid;
    logic [CSR_DATA_W-1:0] rdata;
    logic [1:0] rresp;

    // Registers
    bit start;
    bit scrub_en;
    logic [31:0] round_period;
    logic [31:0] cmd_lead;
    logic [31:0] link_timing;
    logic [31:0] deadlines;
    logic [31:0] scrub_interval;

    // Registered inputs
    bit init_done;
    bit running;
    round_t round;
    bit hold;
    logic [NUM_TILES-1:0] untrusted;

    // Counters with their event stage
    logic [31:0] counter[NUM_COUNTERS];
    logic [NUM_COUNTERS-1:0] events_q;
    logic [15:0] engine_max;
    logic [15:0] engine_stage[3];
    bit engine_stage_valid[3];

    // Fault log with one buffer per source
    fault_record_t log_q[$];
    bit overflow;
    bit buffer_valid[TB_FAULT_SOURCES];
    fault_record_t buffer[TB_FAULT_SOURCES];
    int unsigned dropped;
    int unsigned logged;

    function new(bit surgery);
      surgery_en = surgery;
      reset();
    endfunction

    function void reset();
      open = 0;
      bvalid = 0;
      bresp = '0;
      rvalid = 0;
      rdata = '0;
      rresp = '0;
      start = PSC_CSR_CTRL_RESET[PSC_CTRL_START_SHIFT];
      scrub_en = PSC_CSR_CTRL_RESET[PSC_CTRL_SCRUB_EN_SHIFT];
      round_period = PSC_CSR_ROUND_PERIOD_RESET;
      cmd_lead = PSC_CSR_CMD_LEAD_RESET;
      link_timing = PSC_CSR_LINK_TIMING_RESET;
      deadlines = PSC_CSR_DEADLINES_RESET;
      scrub_interval = PSC_CSR_SCRUB_INTERVAL_RESET;
      init_done = 0;
      running = 0;
      round = '0;
      hold = 0;
      untrusted = '0;
      foreach (counter[i]) counter[i] = '0;
      events_q   = '0;
      engine_max = '0;
      foreach (engine_stage[i]) begin
        engine_stage[i] = '0;
        engine_stage_valid[i] = 0;
      end
      log_q.delete();
      overflow = 0;
      foreach (buffer_valid[i]) buffer_valid[i] = 0;
    endfunction

    function logic [31:0] config_value();
      return surgery_en ? PSC_CSR_CONFIG_RESET_A : PSC_CSR_CONFIG_RESET_B;
    endfunction

    // Read of a register in this cycle: {resp, data}
    function logic [33:0] read(logic [CSR_ADDR_W-1:0] addr);
      logic [CSR_ADDR_W-1:0] word;
      logic [31:0] value;
      word  = {addr[CSR_ADDR_W-1:2], 2'b00};
      value = '0;
      if (32'(word) >= PSC_CSR_COUNTER_BASE &&
          32'(word) < PSC_CSR_COUNTER_BASE + PSC_NUM_COUNTERS * PSC_CSR_COUNTER_STRIDE) begin
        return {RESP_OKAY, counter[(32'(word)-PSC_CSR_COUNTER_BASE)/PSC_CSR_COUNTER_STRIDE]};
      end
      case (32'(word))
        PSC_CSR_ID: value = PSC_CSR_ID_RESET;
        PSC_CSR_CONFIG: value = config_value();
        PSC_CSR_CTRL:
        value = (32'(start) << PSC_CTRL_START_SHIFT) | (32'(scrub_en) << PSC_CTRL_SCRUB_EN_SHIFT);
        PSC_CSR_STATUS:
        value = (32'(init_done) << PSC_STATUS_INIT_DONE_SHIFT) |
            (32'(hold) << PSC_STATUS_HOLD_SHIFT) | (32'(running) << PSC_STATUS_RUNNING_SHIFT);
        PSC_CSR_ROUND_PERIOD: value = round_period;
        PSC_CSR_CURRENT_ROUND: value = 32'(round) & PSC_CURRENT_ROUND_MASK;
        PSC_CSR_CMD_LEAD: value = cmd_lead;
        PSC_CSR_LINK_TIMING: value = link_timing;
        PSC_CSR_DEADLINES: value = deadlines;
        PSC_CSR_SCRUB_INTERVAL: value = scrub_interval;
        PSC_CSR_COUNTER_CLEAR: value = '0;
        PSC_CSR_FAULT_STATUS:
        value = (32'(log_q.size()) << PSC_FAULT_STATUS_LEVEL_SHIFT) |
            (32'(overflow) << PSC_FAULT_STATUS_OVERFLOW_SHIFT);
        PSC_CSR_FAULT_DATA: value = log_q.size() != 0 ? 32'(log_q[0]) : '0;
        PSC_CSR_UNTRUSTED: value = 32'(untrusted);
        PSC_CSR_ENGINE_CYCLES_MAX: value = 32'(engine_max);
        default: return {RESP_SLVERR, 32'h0};
      endcase
      return {RESP_OKAY, value};
    endfunction

    static function logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                            logic [31:0] mask);
      logic [31:0] bytes;
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
      return ((old & ~bytes) | (data & bytes)) & mask;
    endfunction

    // Write response of an address
    static function logic [1:0] write_resp(logic [CSR_ADDR_W-1:0] addr);
      case (32'({
        addr[CSR_ADDR_W-1:2], 2'b00
      }))
        PSC_CSR_CTRL, PSC_CSR_ROUND_PERIOD, PSC_CSR_CMD_LEAD, PSC_CSR_LINK_TIMING,
            PSC_CSR_DEADLINES, PSC_CSR_SCRUB_INTERVAL, PSC_CSR_COUNTER_CLEAR,
            PSC_CSR_FAULT_STATUS:
        return RESP_OKAY;
        default: return RESP_SLVERR;
      endcase
    endfunction

    // Outputs of this cycle against the model
    function void check_outputs(bit in_reset, csr_in_t ci, csr_out_t co, unit_out_t uo);
      logic aw_expected;
      logic ar_expected;
      aw_expected = !in_reset && open && ci.awvalid && ci.wvalid && !bvalid;
      ar_expected = !in_reset && open && !rvalid;
      `PSC_CHECK_EQ("awready", co.awready, aw_expected);
      `PSC_CHECK_EQ("wready", co.wready, aw_expected);
      `PSC_CHECK_EQ("arready", co.arready, ar_expected);
      `PSC_CHECK_EQ("bvalid", co.bvalid, bvalid && !in_reset);
      `PSC_CHECK_EQ("rvalid", co.rvalid, rvalid && !in_reset);
      if (bvalid && !in_reset) begin
        `PSC_CHECK_EQ("bresp", co.bresp, bresp);
      end
      if (rvalid && !in_reset) begin
        `PSC_CHECK_EQ("rresp", co.rresp, rresp);
        `PSC_CHECK_EQ("rdata", co.rdata, rdata);
      end

      `PSC_CHECK_EQ("csr_link_start_o", uo.start, start);
      `PSC_CHECK_EQ("csr_store_scrub_en_o", uo.scrub_en, scrub_en);
      `PSC_CHECK_EQ("csr_link_round_period_o", uo.round_period, round_period[15:0]);
      `PSC_CHECK_EQ("csr_cmd_lead_o", uo.cmd_lead, cmd_lead[7:0]);
      `PSC_CHECK_EQ("csr_link_miss_rounds_o", uo.miss_rounds, link_timing[3:0]);
      `PSC_CHECK_EQ("csr_link_retry_rounds_o", uo.retry_rounds, link_timing[7:4]);
      `PSC_CHECK_EQ("csr_link_replay_deadline_o", uo.replay_deadline, link_timing[15:8]);
      `PSC_CHECK_EQ("csr_link_ahead_rounds_o", uo.ahead_rounds, link_timing[19:16]);
      `PSC_CHECK_EQ("csr_sched_soft_deadline_o", uo.soft_deadline, deadlines[7:0]);
      `PSC_CHECK_EQ("csr_sched_hard_deadline_o", uo.hard_deadline, deadlines[15:8]);
      `PSC_CHECK_EQ("csr_store_scrub_interval_o", uo.scrub_interval, scrub_interval[15:0]);
      `PSC_CHECK_EQ("csr_frame_untrusted_o", uo.untrusted, untrusted);
      `PSC_CHECK_EQ("hold_logical_clock_o", uo.hold, hold);

      // Expect ready on source 0, and on any source with no record waiting at or above it
      if (!in_reset && open) begin
        for (int i = 0; i < TB_FAULT_SOURCES; i++) begin
          bit waiting;
          waiting = 0;
          for (int j = 0; j <= i; j++) waiting |= buffer_valid[j];
          if (i == 0 || !waiting) begin
            `PSC_CHECK_EQ($sformatf("fault ready %0d", i), uo.fault_ready[i], 1'b1);
          end
        end
      end
    endfunction

    // State after the rising edge that ends this cycle
    function void step(csr_in_t ci, csr_out_t co, unit_in_t ui, unit_out_t uo);
      bit write_hs;
      bit read_hs;
      bit clear;
      bit overflow_clear;
      bit pop;
      bit push;
      bit drop;
      fault_record_t pushed;
      int unsigned candidate;
      logic [33:0] read_value;
      logic [15:0] engine_figure;
      bit engine_valid;

      write_hs = ci.awvalid && ci.wvalid && co.awready && co.wready;
      read_hs = ci.arvalid && co.arready;
      clear = 0;
      overflow_clear = 0;
      pop = 0;

      // Sample a read before any change at this edge
      if (read_hs) begin
        read_value = read(ci.araddr);
        rresp = read_value[33:32];
        rdata = read_value[31:0];
        pop = ({ci.araddr[CSR_ADDR_W-1:2], 2'b00} == PSC_CSR_FAULT_DATA[CSR_ADDR_W-1:0]) &&
            log_q.size() != 0;
      end

      // Apply a write
      if (write_hs) begin
        bresp = write_resp(ci.awaddr);
        case (32'({
          ci.awaddr[CSR_ADDR_W-1:2], 2'b00
        }))
          PSC_CSR_CTRL: begin
            if (ci.wstrb[0]) begin
              start |= ci.wdata[PSC_CTRL_START_SHIFT];
              scrub_en = ci.wdata[PSC_CTRL_SCRUB_EN_SHIFT];
            end
          end
          PSC_CSR_ROUND_PERIOD:
          round_period = byte_merge(round_period, ci.wdata, ci.wstrb, PSC_ROUND_PERIOD_MASK);
          PSC_CSR_CMD_LEAD: cmd_lead = byte_merge(cmd_lead, ci.wdata, ci.wstrb, PSC_CMD_LEAD_MASK);
          PSC_CSR_LINK_TIMING:
          link_timing = byte_merge(
              link_timing,
              ci.wdata,
              ci.wstrb,
              PSC_LINK_TIMING_MISS_ROUNDS_MASK | PSC_LINK_TIMING_RETRY_ROUNDS_MASK |
                  PSC_LINK_TIMING_REPLAY_DEADLINE_MASK | PSC_LINK_TIMING_AHEAD_ROUNDS_MASK
          );
          PSC_CSR_DEADLINES:
          deadlines = byte_merge(
              deadlines,
              ci.wdata,
              ci.wstrb,
              PSC_DEADLINES_SOFT_DEADLINE_MASK | PSC_DEADLINES_HARD_DEADLINE_MASK
          );
          PSC_CSR_SCRUB_INTERVAL:
          scrub_interval = byte_merge(scrub_interval, ci.wdata, ci.wstrb, PSC_SCRUB_INTERVAL_MASK);
          PSC_CSR_COUNTER_CLEAR: clear = ci.wstrb[0] && ci.wdata[PSC_COUNTER_CLEAR_SHIFT];
          PSC_CSR_FAULT_STATUS:
          overflow_clear = ci.wstrb[PSC_FAULT_STATUS_OVERFLOW_SHIFT/8] &&
              ci.wdata[PSC_FAULT_STATUS_OVERFLOW_SHIFT];
          default: ;
        endcase
      end

      // Response channels
      if (write_hs) bvalid = 1;
      else if (bvalid && ci.bready) bvalid = 0;
      if (read_hs) rvalid = 1;
      else if (rvalid && ci.rready) rvalid = 0;

      // Counters: the event stage of the last cycle counts at this edge
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (clear) counter[i] = '0;
        else if (events_q[i] && counter[i] != COUNTER_MAX) counter[i] = counter[i] + 1;
      end
      events_q = clear ? '0 : ui.events;

      // Engine times: three stages, then the maximum
      engine_figure = '0;
      engine_valid = 0;
      for (int e = 0; e < TB_NUM_ENGINES; e++) begin
        if (ui.done_valid[e] && ui.done[e].status == DEC_OK && (e < NUM_TILES || surgery_en)) begin
          engine_valid = 1;
          if (ui.done[e].cycles_z > engine_figure) engine_figure = ui.done[e].cycles_z;
          if (ui.done[e].cycles_x > engine_figure) engine_figure = ui.done[e].cycles_x;
        end
      end
      if (clear) begin
        engine_max = '0;
        foreach (engine_stage[i]) engine_stage_valid[i] = 0;
      end else begin
        if (engine_stage_valid[2] && engine_stage[2] > engine_max) engine_max = engine_stage[2];
        engine_stage[2] = engine_stage[1];
        engine_stage_valid[2] = engine_stage_valid[1];
        engine_stage[1] = engine_stage[0];
        engine_stage_valid[1] = engine_stage_valid[0];
        engine_stage[0] = engine_figure;
        engine_stage_valid[0] = engine_valid;
      end

      // Fault log: pop, then write the buffered record of the lowest source
      push = 0;
      drop = 0;
      candidate = TB_FAULT_SOURCES;
      for (int i = TB_FAULT_SOURCES - 1; i >= 0; i--) begin
        if (buffer_valid[i]) candidate = i;
      end
      if (candidate < TB_FAULT_SOURCES) begin
        pushed = buffer[candidate];
        buffer_valid[candidate] = 0;
        if (log_q.size() >= TB_LOG_DEPTH && !pop) drop = 1;
        else push = 1;
      end
      if (pop) void'(log_q.pop_front());
      if (push) begin
        log_q.push_back(pushed);
        logged++;
      end
      if (drop) begin
        overflow = 1;
        dropped++;
      end else if (overflow_clear) begin
        overflow = 0;
      end

      // Buffer the records taken at this edge
      for (int i = 0; i < TB_FAULT_SOURCES; i++) begin
        if (ui.fault_valid[i] && uo.fault_ready[i]) begin
          psc_tb_csr_report::check(!buffer_valid[i], $sformatf(
                                   "fault source %0d taken while its buffered record waits", i));
          buffer_valid[i] = 1;
          buffer[i] = ui.fault[i];
        end
      end

      // Flags and registered inputs
      untrusted = ui.untrusted_set | (untrusted & ~ui.alloc);
      hold = |ui.late;
      init_done = ui.init_done;
      running = ui.running;
      round = ui.round;
      open = 1;
    endfunction
  endclass

endpackage
