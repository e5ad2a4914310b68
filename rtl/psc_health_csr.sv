// Health and CSR unit

module psc_health_csr
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1,
    parameter int unsigned GRID_ROWS = 2,
    parameter int unsigned GRID_COLS = 4,
    parameter int unsigned FAULT_SOURCES = 4,
    parameter int unsigned LATE_SOURCES = 16,
    localparam int unsigned NumEngines = NUM_TILES + NUM_SEAM_ENGINES
) (
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input  logic                  csr_awvalid_i,
    output logic                  csr_awready_o,
    input  logic [CSR_ADDR_W-1:0] csr_awaddr_i,
    input  logic                  csr_wvalid_i,
    output logic                  csr_wready_o,
    input  logic [CSR_DATA_W-1:0] csr_wdata_i,
    input  logic [           3:0] csr_wstrb_i,
    output logic                  csr_bvalid_o,
    input  logic                  csr_bready_i,
    output logic [           1:0] csr_bresp_o,
    input  logic                  csr_arvalid_i,
    output logic                  csr_arready_o,
    input  logic [CSR_ADDR_W-1:0] csr_araddr_i,
    output logic                  csr_rvalid_o,
    input  logic                  csr_rready_i,
    output logic [CSR_DATA_W-1:0] csr_rdata_o,
    output logic [           1:0] csr_rresp_o,

    // Status
    input logic   init_done_i,
    input logic   link_health_running_i,
    input round_t link_health_round_i,

    // Counter events
    input logic [NUM_COUNTERS-1:0] unit_health_event_i,

    // Fault records, source 0 first
    input  logic          [FAULT_SOURCES-1:0] unit_health_fault_valid_i,
    input  fault_record_t [FAULT_SOURCES-1:0] unit_health_fault_i,
    output logic          [FAULT_SOURCES-1:0] health_unit_fault_ready_o,

    // Untrusted frames
    input  logic [NUM_TILES-1:0] unit_health_untrusted_set_i,
    input  logic [NUM_TILES-1:0] frame_health_alloc_i,
    output logic [NUM_TILES-1:0] csr_frame_untrusted_o,

    // Late windows and hold
    input  logic [LATE_SOURCES-1:0] sched_health_late_i,
    output logic                    hold_logical_clock_o,

    // Engine times, tile engines then seam engines
    input logic      [NumEngines-1:0] dec_health_done_valid_i,
    input dec_done_t [NumEngines-1:0] dec_health_done_i,

    // Configuration
    output logic        csr_link_start_o,
    output logic [15:0] csr_link_round_period_o,
    output logic [ 7:0] csr_cmd_lead_o,
    output logic [ 3:0] csr_link_miss_rounds_o,
    output logic [ 3:0] csr_link_retry_rounds_o,
    output logic [ 7:0] csr_link_replay_deadline_o,
    output logic [ 3:0] csr_link_ahead_rounds_o,
    output logic [ 7:0] csr_sched_soft_deadline_o,
    output logic [ 7:0] csr_sched_hard_deadline_o,
    output logic        csr_store_scrub_en_o,
    output logic [15:0] csr_store_scrub_interval_o
);

  localparam int unsigned WordW = CSR_ADDR_W - 2;
  localparam int unsigned CounterIndexW = $clog2(NUM_COUNTERS);
  localparam int unsigned FaultDepth = 16;
  localparam int unsigned LevelW = $clog2(FaultDepth + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef logic [WordW-1:0] word_t;
  typedef logic [CSR_DATA_W-1:0] data_t;

  // Word addresses
  localparam word_t WordId = CSR_ID[CSR_ADDR_W-1:2];
  localparam word_t WordConfig = CSR_CONFIG[CSR_ADDR_W-1:2];
  localparam word_t WordCtrl = CSR_CTRL[CSR_ADDR_W-1:2];
  localparam word_t WordStatus = CSR_STATUS[CSR_ADDR_W-1:2];
  localparam word_t WordRoundPeriod = CSR_ROUND_PERIOD[CSR_ADDR_W-1:2];
  localparam word_t WordCurrentRound = CSR_CURRENT_ROUND[CSR_ADDR_W-1:2];
  localparam word_t WordCmdLead = CSR_CMD_LEAD[CSR_ADDR_W-1:2];
  localparam word_t WordLinkTiming = CSR_LINK_TIMING[CSR_ADDR_W-1:2];
  localparam word_t WordDeadlines = CSR_DEADLINES[CSR_ADDR_W-1:2];
  localparam word_t WordScrubInterval = CSR_SCRUB_INTERVAL[CSR_ADDR_W-1:2];
  localparam word_t WordCounterClear = CSR_COUNTER_CLEAR[CSR_ADDR_W-1:2];
  localparam word_t WordFaultStatus = CSR_FAULT_STATUS[CSR_ADDR_W-1:2];
  localparam word_t WordFaultData = CSR_FAULT_DATA[CSR_ADDR_W-1:2];
  localparam word_t WordUntrusted = CSR_UNTRUSTED[CSR_ADDR_W-1:2];
  localparam word_t WordEngineCyclesMax = CSR_ENGINE_CYCLES_MAX[CSR_ADDR_W-1:2];
  localparam logic [WordW-CounterIndexW-1:0] CounterBlock =
      CSR_COUNTER_BASE[CSR_ADDR_W-1:CounterIndexW+2];

  // Register layouts
  typedef struct packed {
    logic [15:0] reserved_high;
    logic [3:0]  max_distance;
    logic [3:0]  grid_cols;
    logic [3:0]  grid_rows;
    logic [2:0]  reserved_low;
    logic        surgery_en;
  } config_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    logic        scrub_en;
    logic        start;
  } ctrl_reg_t;

  typedef struct packed {
    logic [28:0] reserved;
    logic        running;
    logic        hold;
    logic        init_done;
  } status_reg_t;

  typedef struct packed {
    logic [11:0] reserved;
    logic [3:0]  ahead_rounds;
    logic [7:0]  replay_deadline;
    logic [3:0]  retry_rounds;
    logic [3:0]  miss_rounds;
  } link_timing_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  hard_deadline;
    logic [7:0]  soft_deadline;
  } deadlines_reg_t;

  typedef struct packed {
    logic [22:0]       reserved_high;
    logic              overflow;
    logic [2:0]        reserved_low;
    logic [LevelW-1:0] level;
  } fault_status_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] round_period;
  } round_period_reg_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0]  cmd_lead;
  } cmd_lead_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] scrub_interval;
  } scrub_interval_reg_t;

  typedef struct packed {
    logic [30:0] reserved;
    logic        clear;
  } counter_clear_reg_t;

  // One written word seen as each writable register
  typedef union packed {
    ctrl_reg_t           ctrl;
    round_period_reg_t   round_period;
    cmd_lead_reg_t       cmd_lead;
    link_timing_reg_t    link_timing;
    deadlines_reg_t      deadlines;
    scrub_interval_reg_t scrub_interval;
    counter_clear_reg_t  counter_clear;
    fault_status_reg_t   fault_status;
  } write_view_t;

  // Writable fields
  typedef struct packed {
    logic        start;
    logic        scrub_en;
    logic [15:0] round_period;
    logic [7:0]  cmd_lead;
    logic [3:0]  miss_rounds;
    logic [3:0]  retry_rounds;
    logic [7:0]  replay_deadline;
    logic [3:0]  ahead_rounds;
    logic [7:0]  soft_deadline;
    logic [7:0]  hard_deadline;
    logic [15:0] scrub_interval;
  } settings_t;

  localparam settings_t SettingsReset = '{
      start: 1'b0,
      scrub_en: 1'b1,
      round_period: ROUND_PERIOD_RESET,
      cmd_lead: CMD_LEAD_RESET,
      miss_rounds: MISS_ROUNDS_RESET,
      retry_rounds: RETRY_ROUNDS_RESET,
      replay_deadline: REPLAY_DEADLINE_RESET,
      ahead_rounds: AHEAD_ROUNDS_RESET,
      soft_deadline: 8'd0,
      hard_deadline: 8'd0,
      scrub_interval: SCRUB_INTERVAL_RESET
  };

  localparam config_reg_t ConfigValue = '{
      reserved_high: '0,
      max_distance: 4'(MAX_DISTANCE),
      grid_cols: 4'(GRID_COLS),
      grid_rows: 4'(GRID_ROWS),
      reserved_low: '0,
      surgery_en: SURGERY_EN
  };

  function automatic logic is_writable(input word_t word);
    return (word == WordCtrl) || (word == WordRoundPeriod) || (word == WordCmdLead) ||
        (word == WordLinkTiming) || (word == WordDeadlines) || (word == WordScrubInterval) ||
        (word == WordCounterClear) || (word == WordFaultStatus);
  endfunction

  // Open the port one edge after reset
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Handshakes
  logic bvalid_q;
  logic rvalid_q;
  logic write_handshake;
  logic read_handshake;

  assign write_handshake = csr_awvalid_i && csr_wvalid_i && open_q && !bvalid_q;
  assign read_handshake = csr_arvalid_i && open_q && !rvalid_q;

  assign csr_awready_o = write_handshake;
  assign csr_wready_o = write_handshake;
  assign csr_arready_o = open_q && !rvalid_q;

  // Register the status inputs
  logic   init_done_q;
  logic   running_q;
  round_t round_q;
  logic   hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      running_q <= 1'b0;
      round_q <= '0;
      hold_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
      running_q <= link_health_running_i;
      round_q <= link_health_round_i;
      hold_q <= |sched_health_late_i;
    end
  end

  assign hold_logical_clock_o = hold_q;

  // Untrusted flags, a set wins over an allocation
  logic [NUM_TILES-1:0] untrusted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      untrusted_q <= '0;
    end else begin
      untrusted_q <= unit_health_untrusted_set_i | (untrusted_q & ~frame_health_alloc_i);
    end
  end

  assign csr_frame_untrusted_o = untrusted_q;

  // Current images of the read-write registers
  settings_t settings_q;
  settings_t settings_d;
  ctrl_reg_t ctrl_image;
  link_timing_reg_t link_timing_image;
  deadlines_reg_t deadlines_image;

  always_comb begin
    ctrl_image = '0;
    ctrl_image.start = settings_q.start;
    ctrl_image.scrub_en = settings_q.scrub_en;

    link_timing_image = '0;
    link_timing_image.miss_rounds = settings_q.miss_rounds;
    link_timing_image.retry_rounds = settings_q.retry_rounds;
    link_timing_image.replay_deadline = settings_q.replay_deadline;
    link_timing_image.ahead_rounds = settings_q.ahead_rounds;

    deadlines_image = '0;
    deadlines_image.soft_deadline = settings_q.soft_deadline;
    deadlines_image.hard_deadline = settings_q.hard_deadline;
  end

  // Decode the write
  word_t write_word;
  data_t write_mask;
  logic  write_okay;

  assign write_word = csr_awaddr_i[CSR_ADDR_W-1:2];
  assign write_mask = {
    {8{csr_wstrb_i[3]}}, {8{csr_wstrb_i[2]}}, {8{csr_wstrb_i[1]}}, {8{csr_wstrb_i[0]}}
  };
  assign write_okay = is_writable(write_word);

  // Merge the written bytes into the addressed register. W1C and WO registers merge into zero, and
  // START is ORed in afterwards, so each sees zero in a byte whose strobe is clear.
  data_t write_image;
  write_view_t write_merged;

  always_comb begin
    write_image = '0;
    unique case (write_word)
      WordCtrl: write_image = ctrl_image;
      WordRoundPeriod: write_image = CSR_DATA_W'(settings_q.round_period);
      WordCmdLead: write_image = CSR_DATA_W'(settings_q.cmd_lead);
      WordLinkTiming: write_image = link_timing_image;
      WordDeadlines: write_image = deadlines_image;
      WordScrubInterval: write_image = CSR_DATA_W'(settings_q.scrub_interval);
      default: write_image = '0;
    endcase
  end

  assign write_merged = (write_image & ~write_mask) | (csr_wdata_i & write_mask);

  // Side effects of the write
  logic counter_clear;
  logic overflow_clear;

  assign counter_clear = write_handshake && (write_word == WordCounterClear) &&
      write_merged.counter_clear.clear;
  assign overflow_clear = write_handshake && (write_word == WordFaultStatus) &&
      write_merged.fault_status.overflow;

  always_comb begin
    settings_d = settings_q;
    unique case (write_word)
      WordCtrl: begin
        settings_d.start = settings_q.start || write_merged.ctrl.start;
        settings_d.scrub_en = write_merged.ctrl.scrub_en;
      end
      WordRoundPeriod: settings_d.round_period = write_merged.round_period.round_period;
      WordCmdLead: settings_d.cmd_lead = write_merged.cmd_lead.cmd_lead;
      WordLinkTiming: begin
        settings_d.miss_rounds = write_merged.link_timing.miss_rounds;
        settings_d.retry_rounds = write_merged.link_timing.retry_rounds;
        settings_d.replay_deadline = write_merged.link_timing.replay_deadline;
        settings_d.ahead_rounds = write_merged.link_timing.ahead_rounds;
      end
      WordDeadlines: begin
        settings_d.soft_deadline = write_merged.deadlines.soft_deadline;
        settings_d.hard_deadline = write_merged.deadlines.hard_deadline;
      end
      WordScrubInterval: settings_d.scrub_interval = write_merged.scrub_interval.scrub_interval;
      default: settings_d = settings_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_q <= SettingsReset;
    end else if (write_handshake) begin
      settings_q <= settings_d;
    end
  end

  // Write response
  logic [1:0] bresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else begin
      bvalid_q <= write_handshake || (bvalid_q && !csr_bready_i);
      if (write_handshake) begin
        bresp_q <= write_okay ? RespOkay : RespSlverr;
      end
    end
  end

  assign csr_bvalid_o = bvalid_q;
  assign csr_bresp_o  = bresp_q;

  // Counters and engine times
  logic [NUM_COUNTERS-1:0][CSR_DATA_W-1:0] count;
  logic [CYCLE_W-1:0] engine_max;

  psc_csr_counters #(
      .NUM_ENGINES(NumEngines),
      .ENGINE_MASK({{NUM_SEAM_ENGINES{SURGERY_EN}}, {NUM_TILES{1'b1}}})
  ) u_counters (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_counters_clear_i(counter_clear),
      .unit_health_event_i(unit_health_event_i),
      .dec_health_done_valid_i(dec_health_done_valid_i),
      .dec_health_done_i(dec_health_done_i),
      .counters_regs_count_o(count),
      .counters_regs_engine_max_o(engine_max)
  );

  // Fault log
  word_t read_word;
  logic fault_pop;
  fault_record_t fault_head;
  logic [LevelW-1:0] fault_level;
  logic fault_overflow;

  assign read_word = csr_araddr_i[CSR_ADDR_W-1:2];
  assign fault_pop = read_handshake && (read_word == WordFaultData);

  psc_fault_log #(
      .FAULT_SOURCES(FAULT_SOURCES),
      .DEPTH(FaultDepth)
  ) u_fault_log (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .unit_health_fault_valid_i(unit_health_fault_valid_i),
      .unit_health_fault_i(unit_health_fault_i),
      .health_unit_fault_ready_o(health_unit_fault_ready_o),
      .regs_log_pop_i(fault_pop),
      .regs_log_overflow_clear_i(overflow_clear),
      .log_regs_head_o(fault_head),
      .log_regs_level_o(fault_level),
      .log_regs_overflow_o(fault_overflow)
  );

  // Read images of the read-only registers
  status_reg_t status_image;
  fault_status_reg_t fault_status_image;

  always_comb begin
    status_image = '0;
    status_image.init_done = init_done_q;
    status_image.hold = hold_q;
    status_image.running = running_q;

    fault_status_image = '0;
    fault_status_image.level = fault_level;
    fault_status_image.overflow = fault_overflow;
  end

  // Select the read data
  data_t read_data;
  logic  read_mapped;

  always_comb begin
    read_data   = '0;
    read_mapped = 1'b1;
    if (read_word[WordW-1:CounterIndexW] == CounterBlock) begin
      read_data = count[read_word[CounterIndexW-1:0]];
    end else begin
      unique case (read_word)
        WordId: read_data = CSR_ID_VALUE;
        WordConfig: read_data = ConfigValue;
        WordCtrl: read_data = ctrl_image;
        WordStatus: read_data = status_image;
        WordRoundPeriod: read_data = CSR_DATA_W'(settings_q.round_period);
        WordCurrentRound: read_data = CSR_DATA_W'(round_q);
        WordCmdLead: read_data = CSR_DATA_W'(settings_q.cmd_lead);
        WordLinkTiming: read_data = link_timing_image;
        WordDeadlines: read_data = deadlines_image;
        WordScrubInterval: read_data = CSR_DATA_W'(settings_q.scrub_interval);
        WordCounterClear: read_data = '0;
        WordFaultStatus: read_data = fault_status_image;
        WordFaultData: read_data = fault_head;
        WordUntrusted: read_data = CSR_DATA_W'(untrusted_q);
        WordEngineCyclesMax: read_data = CSR_DATA_W'(engine_max);
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // Read response
  data_t rdata_q;
  logic [1:0] rresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RespOkay;
    end else begin
      rvalid_q <= read_handshake || (rvalid_q && !csr_rready_i);
      if (read_handshake) begin
        rdata_q <= read_data;
        rresp_q <= read_mapped ? RespOkay : RespSlverr;
      end
    end
  end

  assign csr_rvalid_o = rvalid_q;
  assign csr_rdata_o  = rdata_q;
  assign csr_rresp_o  = rresp_q;

  // Ignore address bits 1:0
  logic unused_byte_address;

  assign unused_byte_address = ^{csr_awaddr_i[1:0], csr_araddr_i[1:0]};

  // Configuration outputs
  assign csr_link_start_o = settings_q.start;
  assign csr_link_round_period_o = settings_q.round_period;
  assign csr_cmd_lead_o = settings_q.cmd_lead;
  assign csr_link_miss_rounds_o = settings_q.miss_rounds;
  assign csr_link_retry_rounds_o = settings_q.retry_rounds;
  assign csr_link_replay_deadline_o = settings_q.replay_deadline;
  assign csr_link_ahead_rounds_o = settings_q.ahead_rounds;
  assign csr_sched_soft_deadline_o = settings_q.soft_deadline;
  assign csr_sched_hard_deadline_o = settings_q.hard_deadline;
  assign csr_store_scrub_en_o = settings_q.scrub_en;
  assign csr_store_scrub_interval_o = settings_q.scrub_interval;

endmodule
