// Window store unit testbench

// Count a check, and format its message only when it fails
// Formatting every message in advance took a fifth of a run in Verilator.
`define PSC_STORE_CHECK(CONDITION, MESSAGE) \
  begin \
    checks++; \
    if (!(CONDITION)) begin \
      report_error(MESSAGE); \
    end \
  end

module tb_win_store;
  import psc_pkg::*;
  import psc_tb_store_pkg::*;

  localparam int unsigned NumBanks = NUM_TILES;
  localparam int unsigned BitW = $clog2(CodeW);
  localparam realtime ClockPeriod = 2ns;
  localparam longint InitCycles = longint'(BANK_WORDS);
  localparam longint ProgressCycles = 5_000;
  localparam int unsigned ErrorPrintLimit = 200;
  localparam int unsigned DrainCycles = 400;
  localparam int unsigned CodeChecks = 4_000;

  logic clk;
  logic rst_n;
  logic init_done;
  logic scrub_en;
  logic [15:0] scrub_interval;

  // Link writes
  logic [NumBanks-1:0] link_valid;
  logic [NumBanks-1:0] link_ready;
  logic [NumBanks-1:0][BANK_ADDR_W-1:0] link_addr;
  logic [NumBanks-1:0][WORD_W-1:0] link_data;

  // Builder port
  logic [NumBanks-1:0] build_valid;
  logic [NumBanks-1:0] build_ready;
  logic [NumBanks-1:0] build_write;
  logic [NumBanks-1:0][BANK_ADDR_W-1:0] build_addr;
  logic [NumBanks-1:0][WORD_W-1:0] build_wdata;
  logic [NumBanks-1:0] build_rsp_valid;
  logic [NumBanks-1:0][WORD_W-1:0] build_rsp_data;
  logic [NumBanks-1:0] build_rsp_corrected;
  logic [NumBanks-1:0] build_rsp_uncorrectable;

  // Decoder port
  logic [NumBanks-1:0] dec_valid;
  logic [NumBanks-1:0] dec_ready;
  row_req_t [NumBanks-1:0] dec_req;
  logic [NumBanks-1:0] dec_rsp_valid;
  row_rsp_t [NumBanks-1:0] dec_rsp;

  // ECC events
  logic [NumBanks-1:0] ecc_corrected;
  logic [NumBanks-1:0] ecc_uncorrectable;

  // Built rounds, seam crossings and seam decoder reads
  logic [NumBanks-1:0] built_valid;
  built_round_t [NumBanks-1:0] built;
  logic [NumBanks-1:0] xor_valid;
  logic [NumBanks-1:0] xor_ready;
  seam_xor_t [NumBanks-1:0] xor_record;
  logic [NUM_SEAM_ENGINES-1:0] seam_valid;
  logic [NUM_SEAM_ENGINES-1:0] seam_ready;
  seam_req_t [NUM_SEAM_ENGINES-1:0] seam_req;
  logic [NUM_SEAM_ENGINES-1:0] seam_rsp_valid;
  row_rsp_t [NUM_SEAM_ENGINES-1:0] seam_rsp;

  // Owner word reads of the decoders, not driven here
  logic [NumBanks-1:0] peer_req_ready;
  logic [NumBanks-1:0] peer_rsp_valid;
  row_rsp_t [NumBanks-1:0] peer_rsp;

  // Events of the banks themselves, before the seam store's are folded into bank 0
  logic [NumBanks-1:0] bank_corrected;
  logic [NumBanks-1:0] bank_uncorrectable;

  // Seam store internals
  logic seam_ecc_corrected;
  logic seam_out_corrected;
  logic seam_out_uncorrectable;
  logic seam_ecc_uncorrectable;
  logic seam_scrub_grant;
  logic [SEAM_STORE_ADDR_W-1:0] seam_scrub_addr;
  logic seam_cross_write_grant;
  logic seam_scrub_write_grant;
  logic [SEAM_STORE_ADDR_W-1:0] seam_grant_addr;
  logic [SEAM_STORE_ADDR_W-1:0] seam_write_addr_s1;
  logic seam_write_s1;
  logic seam_write_s0;
  logic [6:0] seam_pending_valid;
  logic [6:0][SEAM_STORE_ADDR_W-1:0] seam_pending_addr;
  logic seam_scrub_write_valid;
  logic [SEAM_STORE_ADDR_W-1:0] seam_scrub_write_addr;
  logic seam_claim_any;

  // Bank internals
  logic [NumBanks-1:0] scrub_grant;
  logic [NumBanks-1:0][BANK_ADDR_W-1:0] scrub_addr;
  logic [NumBanks-1:0] write_back_grant;
  int unsigned queue_count[NumBanks];

  // Reference encoder check
  logic [WORD_W-1:0] enc_data;
  logic [CodeW-1:0] enc_code;

  // Bench state; loop bounds held in variables keep Verilator from unrolling the loops
  int unsigned bank_count;
  int unsigned bank_code_width;
  longint cycle;
  longint total_cycles;
  store_bank_c banks[NumBanks];
  read_t reads_pending[$];
  longint written_prev[NumBanks];
  bit link_fired[NumBanks];
  bit build_fired[NumBanks];
  bit dec_fired[NumBanks];
  longint written_now[NumBanks];
  bit write_back_grant_prev[NumBanks];
  int unsigned timer_count;
  bit init_audited;
  bit model_cleared;

  // Seam store model: the data a reader sees, the data in the RAM, and faults not yet rewritten
  logic [WORD_W-1:0] seam_data[SeamWords];
  logic [WORD_W-1:0] seam_ram_data[SeamWords];
  logic [CodeW-1:0] seam_fault[SeamWords];
  bit seam_word_valid[SeamWords];
  bit seam_generation[SeamWords];
  bit seam_built[SeamWords][2];
  seam_read_t seam_reads_pending[$];
  seam_expect_t seam_expect[NUM_SEAM_ENGINES][$];
  seam_event_t seam_event_expect[$];
  bit xor_fired[NumBanks];
  bit seam_fired[NUM_SEAM_ENGINES];
  longint built_last[NumBanks];
  xor_script_t xor_script[NumBanks][$];
  seam_script_t seam_script[NUM_SEAM_ENGINES][$];

  // Seam stimulus settings
  bit seam_on;
  int unsigned xor_ppt;
  int unsigned seam_read_ppt;
  int unsigned seam_store_ppt;
  int unsigned seam_hot_ppt;
  int unsigned seam_hot_base;
  int unsigned claim_ppm;
  int unsigned seam_flip_ppm;
  int unsigned seam_double_ppt;

  // Seam statistics of one test
  int unsigned n_crossings;
  int unsigned n_crossing_waits;
  int unsigned n_same_cycle_crossings;
  int unsigned n_back_to_back;
  int unsigned n_seam_row_reads;
  int unsigned n_seam_store_reads;
  int unsigned n_claims;
  int unsigned n_seam_flips;
  int unsigned n_seam_scrub_reads;
  int unsigned n_seam_scrub_writes;
  int unsigned n_seam_cross_writes;
  int unsigned n_seam_corrected;
  int unsigned n_seam_uncorrectable;
  int unsigned n_folded[2];
  longint last_crossing_cycle[SeamWords];
  longint claim_last[SeamWords];

  // Stimulus settings
  bit traffic_on;
  logic [15:0] scrub_interval_list[10] = '{
      16'd2,
      16'd3,
      16'd64,
      16'd7,
      16'd50,
      16'd5,
      16'd1,
      16'd200,
      16'd9,
      16'd4
  };
  logic [NumBanks-1:0] traffic_banks;
  int unsigned link_ppt;
  int unsigned build_ppt;
  int unsigned build_write_ppt;
  int unsigned dec_ppt;
  int unsigned dec_limit;
  int unsigned near_scrub_ppt;
  int unsigned hot_ppt;
  int unsigned hot_span;
  int unsigned hot_base[NumBanks];
  int unsigned flip_ppm;
  int unsigned double_ppt;
  script_t link_script[NumBanks][$];
  script_t build_script[NumBanks][$];
  script_t dec_script[NumBanks][$];
  script_t flip_script[NumBanks][$];

  // Aim a write at the scrub read of one word
  bit aim_armed[NumBanks];
  bit aim_fired[NumBanks];
  int unsigned aim_addr[NumBanks];
  int unsigned aim_offset[NumBanks];
  bit aim_by_link[NumBanks];
  int unsigned aim_hold[NumBanks];
  logic [WORD_W-1:0] aim_data[NumBanks];
  longint aim_scrub_cycle[NumBanks];

  // Handshake cycles of the last request per port
  longint link_seen[NumBanks];
  longint build_seen[NumBanks];
  longint dec_seen[NumBanks];
  longint scrub_seen[NumBanks];
  longint scrub_history[NumBanks][$];

  // Statistics of one test
  int unsigned n_link_writes;
  int unsigned n_build_writes;
  int unsigned n_build_reads;
  int unsigned n_dec_reads;
  int unsigned n_scrub_reads;
  int unsigned n_flip_single;
  int unsigned n_flip_double;
  int unsigned n_corrected[NumRequesters];
  int unsigned n_uncorrectable[NumRequesters];
  int unsigned n_write_back_grants;
  int unsigned n_rewrites;
  int unsigned n_cancels;
  int unsigned n_certain_cancels;
  int unsigned n_open_reads;
  int unsigned n_resets;
  int unsigned n_held_ports;

  // Test bookkeeping
  string test_name;
  int unsigned checks;
  int unsigned errors;
  int unsigned total_checks;
  int passed;
  int failed;
  longint watchdog_cycle;

  psc_win_store u_dut (
      .clk_i                          (clk),
      .rst_ni                         (rst_n),
      .init_done_o                    (init_done),
      .csr_store_scrub_en_i           (scrub_en),
      .csr_store_scrub_interval_i     (scrub_interval),
      .link_store_write_valid_i       (link_valid),
      .store_link_write_ready_o       (link_ready),
      .link_store_write_addr_i        (link_addr),
      .link_store_write_data_i        (link_data),
      .build_store_req_valid_i        (build_valid),
      .store_build_req_ready_o        (build_ready),
      .build_store_req_write_i        (build_write),
      .build_store_req_addr_i         (build_addr),
      .build_store_req_wdata_i        (build_wdata),
      .store_build_rsp_valid_o        (build_rsp_valid),
      .store_build_rsp_data_o         (build_rsp_data),
      .store_build_rsp_corrected_o    (build_rsp_corrected),
      .store_build_rsp_uncorrectable_o(build_rsp_uncorrectable),
      .dec_store_req_valid_i          (dec_valid),
      .store_dec_req_ready_o          (dec_ready),
      .dec_store_req_i                (dec_req),
      .store_dec_rsp_valid_o          (dec_rsp_valid),
      .store_dec_rsp_o                (dec_rsp),
      .dec_peer_req_valid_i           ('0),
      .store_peer_req_ready_o         (peer_req_ready),
      .dec_peer_req_i                 ('0),
      .store_peer_rsp_valid_o         (peer_rsp_valid),
      .store_peer_rsp_o               (peer_rsp),
      .build_store_built_valid_i      (built_valid),
      .build_store_built_i            (built),
      .dec_store_xor_valid_i          (xor_valid),
      .store_dec_xor_ready_o          (xor_ready),
      .dec_store_xor_i                (xor_record),
      .seam_store_req_valid_i         (seam_valid),
      .store_seam_req_ready_o         (seam_ready),
      .seam_store_req_i               (seam_req),
      .store_seam_rsp_valid_o         (seam_rsp_valid),
      .store_seam_rsp_o               (seam_rsp),
      .store_unit_ecc_corrected_o     (ecc_corrected),
      .store_unit_ecc_uncorrectable_o (ecc_uncorrectable),
      .store_unit_seam_ecc_corrected_o(seam_out_corrected),
      .store_unit_seam_ecc_uncorrectable_o(seam_out_uncorrectable)
  );

  psc_secded_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  // Bank taps for the internals and the RAM backdoor
  for (genvar t = 0; t < NumBanks; t++) begin : g_tap
    assign scrub_grant[t] = u_dut.g_bank[t].u_bank.scrub_grant_s0;
    assign scrub_addr[t] = u_dut.g_bank[t].u_bank.scrub_addr_q;
    assign write_back_grant[t] = u_dut.g_bank[t].u_bank.write_back_grant_s0;
    assign queue_count[t] = int'(u_dut.g_bank[t].u_bank.queue_count_q);

    function automatic logic [CodeW-1:0] peek(input int unsigned addr);
      return u_dut.g_bank[t].u_bank.u_ram.g_model.peek(BANK_ADDR_W'(addr));
    endfunction

    function automatic void poke(input int unsigned addr, input logic [CodeW-1:0] value);
      u_dut.g_bank[t].u_bank.u_ram.g_model.poke(BANK_ADDR_W'(addr), value);
    endfunction

    function automatic void flip(input int unsigned addr, input int unsigned index);
      u_dut.g_bank[t].u_bank.u_ram.g_model.flip_bit(BANK_ADDR_W'(addr), BitW'(index));
    endfunction
  end

  // Seam store taps and backdoor
  assign bank_corrected = u_dut.bank_ecc_corrected;
  assign bank_uncorrectable = u_dut.bank_ecc_uncorrectable;
  assign seam_ecc_corrected = u_dut.g_seam.u_seam_store.store_unit_ecc_corrected_o;
  assign seam_ecc_uncorrectable = u_dut.g_seam.u_seam_store.store_unit_ecc_uncorrectable_o;
  assign seam_scrub_grant = u_dut.g_seam.u_seam_store.scrub_read_grant_s0;
  assign seam_scrub_addr = u_dut.g_seam.u_seam_store.scrub_addr_q;
  assign seam_cross_write_grant = u_dut.g_seam.u_seam_store.write_back_grant_s0;
  assign seam_scrub_write_grant = u_dut.g_seam.u_seam_store.scrub_write_grant_s0;
  assign seam_grant_addr = u_dut.g_seam.u_seam_store.access_s0.addr;
  assign seam_write_s0 = u_dut.g_seam.u_seam_store.any_grant_s0
      && (u_dut.g_seam.u_seam_store.access_s0.kind == 2'd3);
  assign seam_write_s1 = u_dut.g_seam.u_seam_store.access_s1_q.valid
      && (u_dut.g_seam.u_seam_store.access_s1_q.kind == 2'd3);
  assign seam_write_addr_s1 = u_dut.g_seam.u_seam_store.access_s1_q.addr;
  assign seam_pending_valid = u_dut.g_seam.u_seam_store.pending_valid;
  assign seam_pending_addr = u_dut.g_seam.u_seam_store.pending_addr;
  assign seam_scrub_write_valid = u_dut.g_seam.u_seam_store.scrub_write_valid_q;
  assign seam_scrub_write_addr = u_dut.g_seam.u_seam_store.scrub_write_addr_q;
  assign seam_claim_any = u_dut.g_seam.u_seam_store.claim_any;

  function automatic logic [CodeW-1:0] seam_peek(input int unsigned addr);
    return u_dut.g_seam.u_seam_store.u_ram.g_model.peek(BANK_ADDR_W'(addr));
  endfunction

  function automatic void seam_poke(input int unsigned addr, input logic [CodeW-1:0] value);
    u_dut.g_seam.u_seam_store.u_ram.g_model.poke(BANK_ADDR_W'(addr), value);
  endfunction

  function automatic void seam_flip(input int unsigned addr, input int unsigned index);
    u_dut.g_seam.u_seam_store.u_ram.g_model.flip_bit(BANK_ADDR_W'(addr), BitW'(index));
  endfunction

  // Ready rules of the port list
  a_link_ready :
  assert property (@(posedge clk) disable iff (!rst_n) link_ready == {NumBanks{init_done}});
  a_build_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    build_ready == ({NumBanks{init_done}} & ~link_valid));
  a_dec_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ready == ({NumBanks{init_done}} & ~link_valid & ~build_valid));
  a_ecc_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc_corrected & ecc_uncorrectable) == '0);

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Cycle n begins at the n-th rising edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
  end

  function automatic void report_error(input string message);
    errors++;
    if (errors <= ErrorPrintLimit) begin
      $display("ERROR cycle %0d [%s]: %s", cycle, test_name, message);
    end
  endfunction

  // Backdoor by bank index
  function automatic logic [CodeW-1:0] ram_peek(input int unsigned bank, input int unsigned addr);
    case (bank)
      0: return g_tap[0].peek(addr);
      1: return g_tap[1].peek(addr);
      2: return g_tap[2].peek(addr);
      3: return g_tap[3].peek(addr);
      4: return g_tap[4].peek(addr);
      5: return g_tap[5].peek(addr);
      6: return g_tap[6].peek(addr);
      default: return g_tap[7].peek(addr);
    endcase
  endfunction

  function automatic void ram_poke(input int unsigned bank, input int unsigned addr,
                                   input logic [CodeW-1:0] value);
    case (bank)
      0: g_tap[0].poke(addr, value);
      1: g_tap[1].poke(addr, value);
      2: g_tap[2].poke(addr, value);
      3: g_tap[3].poke(addr, value);
      4: g_tap[4].poke(addr, value);
      5: g_tap[5].poke(addr, value);
      6: g_tap[6].poke(addr, value);
      default: g_tap[7].poke(addr, value);
    endcase
  endfunction

  function automatic void ram_flip(input int unsigned bank, input int unsigned addr,
                                   input int unsigned index);
    case (bank)
      0: g_tap[0].flip(addr, index);
      1: g_tap[1].flip(addr, index);
      2: g_tap[2].flip(addr, index);
      3: g_tap[3].flip(addr, index);
      4: g_tap[4].flip(addr, index);
      5: g_tap[5].flip(addr, index);
      6: g_tap[6].flip(addr, index);
      default: g_tap[7].flip(addr, index);
    endcase
  endfunction

  function automatic int unsigned random_word_addr();
    return $urandom_range(BANK_WORDS - 1);
  endfunction

  // Pick an address: near the scrub walk, in the hot window or anywhere
  function automatic int unsigned pick_addr(input int unsigned bank, input bit behind_walk);
    int unsigned roll;
    roll = $urandom_range(999);
    if (roll < near_scrub_ppt) begin
      if (behind_walk) begin
        return (banks[bank].scrub_walk + BANK_WORDS - 1 - $urandom_range(3)) % BANK_WORDS;
      end
      return (banks[bank].scrub_walk + $urandom_range(24, 2)) % BANK_WORDS;
    end
    if (roll < near_scrub_ppt + hot_ppt) begin
      return (hot_base[bank] + $urandom_range(hot_span - 1)) % BANK_WORDS;
    end
    return random_word_addr();
  endfunction

  // Safe to change a stored word at this negedge without racing a write to it
  function automatic bit word_quiet(input int unsigned bank, input int unsigned addr);
    return written_prev[bank] != longint'(addr) && written_now[bank] != longint'(addr)
        && !banks[bank].write_backs.exists(addr);
  endfunction

  // Functional write reaches the model at its handshake
  function automatic void model_write(input int unsigned bank, input int unsigned addr,
                                      input logic [WORD_W-1:0] data);
    store_bank_c model;
    model = banks[bank];
    if (model.write_backs.exists(addr) && !model.write_backs[addr].cancelled) begin
      model.write_backs[addr].cancelled = 1'b1;
      n_cancels++;

      // Before the write-back's grant for sure when no write-back was granted since it was due
      if (model.last_write_back_grant < model.write_backs[addr].read_cycle + longint'(ReadLatency)) begin
        model.write_backs[addr].certain_cancel = 1'b1;
        n_certain_cancels++;
      end
    end
    model.data[addr]  = data;
    model.fault[addr] = '0;
    written_now[bank] = longint'(addr);
  endfunction

  // Flip one or two bits of a quiet word
  function automatic void inject_flip(input int unsigned bank, input int unsigned addr,
                                      input logic [CodeW-1:0] mask);
    for (int unsigned k = 0; k < bank_code_width; k++) begin
      if (mask[k]) begin
        ram_flip(bank, addr, k);
      end
    end
    banks[bank].fault[addr] ^= mask;
    if ($countones(mask) == 1) begin
      n_flip_single++;
    end else begin
      n_flip_double++;
    end
  endfunction

  function automatic logic [CodeW-1:0] random_mask(input int unsigned bits);
    logic [CodeW-1:0] mask;
    int unsigned first;
    int unsigned second;
    first = $urandom_range(CodeW - 1);
    mask  = CodeW'(1) << first;
    if (bits == 2) begin
      second = $urandom_range(CodeW - 2);
      if (second >= first) begin
        second++;
      end
      mask |= CodeW'(1) << second;
    end
    return mask;
  endfunction

  function automatic void random_flips(input int unsigned bank);
    int unsigned addr;
    logic [CodeW-1:0] mask;
    if (flip_script[bank].size() > 0) begin
      addr = flip_script[bank][0].addr;
      if (word_quiet(bank, addr)) begin
        mask = flip_script[bank][0].mask;
        void'(flip_script[bank].pop_front());
        inject_flip(bank, addr, mask);
      end
      return;
    end
    if (flip_ppm == 0 || $urandom_range(999_999) >= flip_ppm) begin
      return;
    end
    addr = pick_addr(bank, 1'b0);
    if (!word_quiet(bank, addr) || banks[bank].fault[addr] != '0) begin
      return;
    end
    mask = random_mask(($urandom_range(999) < double_ppt) ? 2 : 1);
    inject_flip(bank, addr, mask);
  endfunction

  // Expected response and ECC event of a read that reaches the RAM now
  function automatic void snapshot_read(input read_t read);
    store_bank_c model;
    logic [CodeW-1:0] stored;
    decoded_t decoded;
    expect_t expected;
    model = banks[read.bank];
    stored = model.stored(read.addr);
    decoded = ref_decode(stored);
    expected.cycle = read.cycle + longint'(ReadLatency);
    expected.requester = read.requester;
    expected.addr = read.addr;
    expected.data = decoded.data;
    expected.corrected = decoded.corrected;
    expected.uncorrectable = decoded.uncorrectable;
    expected.maybe_clean = decoded.corrected && model.write_back_open(read.addr);
    if (expected.maybe_clean) begin
      n_open_reads++;
    end
    model.event_expect.push_back(expected);
    case (expected.requester)
      ReqBuild: model.build_expect.push_back(expected);
      ReqDec:   model.dec_expect.push_back(expected);
      ReqSeam: begin
        seam_expect[read.engine].push_back('{cycle: expected.cycle, seam_store: 1'b0,
                                           addr: read.addr, data: expected.data,
                                           uncorrectable: expected.uncorrectable});
      end
      default: begin
        if (decoded.corrected && !expected.maybe_clean) begin
          model.write_backs[read.addr] = '{
              read_cycle: read.cycle,
              cancelled: 1'b0,
              certain_cancel: 1'b0
          };
        end
      end
    endcase
  endfunction

  // Builder response of this cycle
  function automatic void check_build_rsp(input int unsigned bank, input longint c);
    store_bank_c model;
    expect_t expected;
    model = banks[bank];
    if (model.build_expect.size() > 0 && model.build_expect[0].cycle == c) begin
      expected = model.build_expect.pop_front();
      `PSC_STORE_CHECK(build_rsp_valid[bank] === 1'b1, $sformatf(
            "bank %0d: no builder response for the read of %h", bank, expected.addr));
      if (build_rsp_valid[bank] === 1'b1) begin
        `PSC_STORE_CHECK(build_rsp_data[bank] === expected.data, $sformatf(
              "bank %0d builder read %h: data %h, expected %h",
              bank,
              expected.addr,
              build_rsp_data[bank],
              expected.data
              ));
        `PSC_STORE_CHECK(build_rsp_uncorrectable[bank] === expected.uncorrectable, $sformatf(
              "bank %0d builder read %h: uncorrectable %b, expected %b",
              bank,
              expected.addr,
              build_rsp_uncorrectable[bank],
              expected.uncorrectable
              ));
        if (expected.maybe_clean) begin
          `PSC_STORE_CHECK(!$isunknown(build_rsp_corrected[bank]), $sformatf(
                "bank %0d builder read %h: corrected flag unknown", bank, expected.addr));
        end else begin
          `PSC_STORE_CHECK(build_rsp_corrected[bank] === expected.corrected, $sformatf(
                "bank %0d builder read %h: corrected %b, expected %b",
                bank,
                expected.addr,
                build_rsp_corrected[bank],
                expected.corrected
                ));
        end
      end
    end else begin
      `PSC_STORE_CHECK(build_rsp_valid[bank] === 1'b0, $sformatf(
            "bank %0d: builder response with no read 4 cycles before", bank));
    end
  endfunction

  // Decoder response of this cycle
  function automatic void check_dec_rsp(input int unsigned bank, input longint c);
    store_bank_c model;
    expect_t expected;
    model = banks[bank];
    if (model.dec_expect.size() > 0 && model.dec_expect[0].cycle == c) begin
      expected = model.dec_expect.pop_front();
      `PSC_STORE_CHECK(dec_rsp_valid[bank] === 1'b1, $sformatf(
            "bank %0d: no decoder response for the read of %h", bank, expected.addr));
      if (dec_rsp_valid[bank] === 1'b1) begin
        `PSC_STORE_CHECK(dec_rsp[bank].data === expected.data, $sformatf(
              "bank %0d decoder read %h: data %h, expected %h",
              bank,
              expected.addr,
              dec_rsp[bank].data,
              expected.data
              ));
        `PSC_STORE_CHECK(dec_rsp[bank].uncorrectable === expected.uncorrectable, $sformatf(
              "bank %0d decoder read %h: uncorrectable %b, expected %b",
              bank,
              expected.addr,
              dec_rsp[bank].uncorrectable,
              expected.uncorrectable
              ));
      end
    end else begin
      `PSC_STORE_CHECK(dec_rsp_valid[bank] === 1'b0, $sformatf(
            "bank %0d: decoder response with no read 4 cycles before", bank));
    end
    if (dec_rsp_valid[bank] === 1'b1 && banks[bank].dec_outstanding > 0) begin
      banks[bank].dec_outstanding--;
    end
  endfunction

  // ECC event of this cycle, as the bank reports it
  function automatic void check_event(input int unsigned bank, input longint c);
    store_bank_c model;
    expect_t expected;
    bit flagged;
    model   = banks[bank];
    flagged = bank_corrected[bank] || bank_uncorrectable[bank];
    `PSC_STORE_CHECK(!$isunknown({bank_corrected[bank], bank_uncorrectable[bank]}), $sformatf(
          "bank %0d: ECC event bits unknown", bank));
    if (model.event_expect.size() > 0 && model.event_expect[0].cycle == c) begin
      expected = model.event_expect.pop_front();
      if (expected.maybe_clean) begin
        `PSC_STORE_CHECK(
            !bank_uncorrectable[bank], $sformatf(
            "bank %0d: uncorrectable event for %h, expected corrected or none", bank, expected.addr
            ));
        if (expected.requester == ReqBuild) begin
          `PSC_STORE_CHECK(bank_corrected[bank] === build_rsp_corrected[bank], $sformatf(
                "bank %0d: event corrected %b but response corrected %b",
                bank,
                bank_corrected[bank],
                build_rsp_corrected[bank]
                ));
        end
      end else begin
        `PSC_STORE_CHECK(bank_corrected[bank] === expected.corrected, $sformatf(
              "bank %0d read %h by requester %0d: event corrected %b, expected %b",
              bank,
              expected.addr,
              expected.requester,
              bank_corrected[bank],
              expected.corrected
              ));
        `PSC_STORE_CHECK(bank_uncorrectable[bank] === expected.uncorrectable, $sformatf(
              "bank %0d read %h by requester %0d: event uncorrectable %b, expected %b",
              bank,
              expected.addr,
              expected.requester,
              bank_uncorrectable[bank],
              expected.uncorrectable
              ));
      end
      if (flagged) begin
        if (bank_corrected[bank]) begin
          n_corrected[expected.requester]++;
        end
        if (bank_uncorrectable[bank]) begin
          n_uncorrectable[expected.requester]++;
        end
      end
    end else begin
      `PSC_STORE_CHECK(!flagged, $sformatf("bank %0d: ECC event with no read 4 cycles before", bank));
    end
  endfunction

  // Close the write-backs of a bank whose queue has drained, and check the stored words
  function automatic void settle_write_backs(input int unsigned bank, input longint c);
    store_bank_c model;
    int unsigned done  [$];
    model = banks[bank];
    if (model.write_backs.size() == 0 || queue_count[bank] != 0 || write_back_grant[bank]
        || write_back_grant_prev[bank]) begin
      return;
    end
    foreach (model.write_backs[addr]) begin
      if (model.write_backs[addr].read_cycle + longint'(ReadLatency) + 1 <= c
          && written_prev[bank] != longint'(addr) && written_now[bank] != longint'(addr)) begin
        done.push_back(addr);
      end
    end
    foreach (done[i]) begin
      logic [CodeW-1:0] seen;
      int unsigned addr;
      addr = done[i];
      if (!model.write_backs[addr].cancelled) begin
        model.fault[addr] = '0;
        n_rewrites++;
      end
      seen = ram_peek(bank, addr);
      `PSC_STORE_CHECK(seen === model.stored(addr), $sformatf(
            "bank %0d word %h after its scrub (read in cycle %0d, %s): stored %h, expected %h",
            bank,
            addr,
            model.write_backs[addr].read_cycle,
            model.write_backs[addr].cancelled ? "written since" : "not written since",
            seen,
            model.stored(
                addr
            )
            ));
      model.write_backs.delete(addr);
    end
  endfunction

  // Every word of every bank is the code word of zero data
  function automatic void audit_init();
    for (int unsigned b = 0; b < bank_count; b++) begin
      int unsigned wrong;
      int unsigned first;
      wrong = 0;
      first = 0;
      for (int unsigned a = 0; a < BANK_WORDS; a++) begin
        if (ram_peek(b, a) !== '0) begin
          if (wrong == 0) begin
            first = a;
          end
          wrong++;
        end
      end
      `PSC_STORE_CHECK(wrong == 0, $sformatf(
            "bank %0d: %0d words not zero after the sweep, first %h = %h",
            b,
            wrong,
            first,
            ram_peek(
                b, first
            )
            ));
    end
  endfunction

  // Every word of every bank against the model
  function automatic void audit_banks();
    for (int unsigned b = 0; b < bank_count; b++) begin
      int unsigned wrong;
      int unsigned first;
      wrong = 0;
      first = 0;
      for (int unsigned a = 0; a < BANK_WORDS; a++) begin
        if (ram_peek(b, a) !== banks[b].stored(a)) begin
          if (wrong == 0) begin
            first = a;
          end
          wrong++;
        end
      end
      `PSC_STORE_CHECK(wrong == 0, $sformatf(
            "bank %0d: %0d words differ from the model, first %h = %h, expected %h",
            b,
            wrong,
            first,
            ram_peek(
                b, first
            ),
            banks[b].stored(
                first
            )
            ));
    end
  endfunction


  //------------------------------------------------------------------------------------------
  // Seam store model
  //------------------------------------------------------------------------------------------

  // Crossing write-backs that the model expects, in queue order
  typedef struct {
    int unsigned addr;
    logic [WORD_W-1:0] data;
  } seam_write_t;

  seam_write_t seam_writes[$];
  row_rsp_t last_seam_rsp[NUM_SEAM_ENGINES];
  int unsigned n_seam_scrub_cancels;
  int unsigned seam_near_scrub_ppt;

  function automatic void seam_model_reset();
    for (int unsigned w = 0; w < SeamWords; w++) begin
      seam_data[w] = '0;
      seam_ram_data[w] = '0;
      seam_fault[w] = '0;
      seam_word_valid[w] = 1'b0;
      seam_generation[w] = 1'b0;
      seam_built[w][0] = 1'b0;
      seam_built[w][1] = 1'b0;
      last_crossing_cycle[w] = -1000;
      claim_last[w] = -1000;
    end
    seam_reads_pending.delete();
    seam_event_expect.delete();
    seam_writes.delete();
    for (int unsigned e = 0; e < NUM_SEAM_ENGINES; e++) begin
      seam_expect[e].delete();
      seam_fired[e] = 1'b0;
    end
    for (int unsigned t = 0; t < NumBanks; t++) begin
      xor_fired[t] = 1'b0;
    end
  endfunction

  function automatic int unsigned seam_addr_of(input seam_req_t request);
    return int'({request.merge_slot, request.slot});
  endfunction

  // Pick a seam store word: near the scrub walk, among four hot words, or anywhere
  function automatic int unsigned pick_seam_addr();
    int unsigned roll;
    roll = $urandom_range(999);
    if (roll < seam_near_scrub_ppt) begin
      return (int'(seam_scrub_addr) + $urandom_range(3)) % SeamWords;
    end
    if (roll < seam_near_scrub_ppt + seam_hot_ppt) begin
      return (seam_hot_base + $urandom_range(3)) % SeamWords;
    end
    return $urandom_range(SeamWords - 1);
  endfunction

  // A crossing of the word waits or is between its read and its write, which a claim of a new
  // round never meets on the chip
  function automatic bit seam_word_crossed(input int unsigned addr);
    for (int unsigned t = 0; t < NumBanks; t++) begin
      if (xor_valid[t] && int'({xor_record[t].merge_slot, xor_record[t].round_slot}) == addr) begin
        return 1'b1;
      end
    end
    for (int p = 0; p < 7; p++) begin
      if (seam_pending_valid[p] && int'(seam_pending_addr[p]) == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A word that no write of the store reaches before the next edge
  function automatic bit seam_word_quiet(input int unsigned addr);
    if ((seam_write_s0 && int'(seam_grant_addr) == addr)
        || (seam_write_s1 && int'(seam_write_addr_s1) == addr)
        || (seam_scrub_write_valid && int'(seam_scrub_write_addr) == addr)) begin
      return 1'b0;
    end
    for (int p = 0; p < 7; p++) begin
      if (seam_pending_valid[p] && int'(seam_pending_addr[p]) == addr) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void inject_seam_flip(input int unsigned addr, input logic [CodeW-1:0] mask);
    for (int unsigned k = 0; k < bank_code_width; k++) begin
      if (mask[k]) begin
        seam_flip(addr, k);
      end
    end
    seam_fault[addr] ^= mask;
    n_seam_flips++;
  endfunction

  function automatic void random_seam_flips();
    int unsigned addr;
    if (seam_flip_ppm == 0 || $urandom_range(999_999) >= seam_flip_ppm) begin
      return;
    end
    addr = pick_seam_addr();
    if (!seam_word_quiet(addr) || seam_fault[addr] != '0) begin
      return;
    end
    inject_seam_flip(addr, random_mask(($urandom_range(999) < seam_double_ppt) ? 2 : 1));
  endfunction

  // RAM read of a seam store access: response, event and the crossing's new word
  function automatic void snapshot_seam(input seam_read_t read);
    decoded_t decoded;
    logic [WORD_W-1:0] data;
    decoded = ref_decode(ref_encode(seam_ram_data[read.addr]) ^ seam_fault[read.addr]);
    if (read.kind == SEAM_ACCESS_SCRUB || read.word_valid) begin
      seam_event_expect.push_back('{cycle: read.cycle + longint'(SeamLatency), addr: read.addr,
                                  corrected: decoded.corrected,
                                  uncorrectable: decoded.uncorrectable});
    end
    case (read.kind)
      SEAM_ACCESS_READ: begin
        seam_expect[read.engine].push_back(
            '{cycle: read.cycle + longint'(SeamLatency), seam_store: 1'b1, addr: read.addr,
            data: read.word_valid ? decoded.data : '0,
            uncorrectable: read.word_valid && decoded.uncorrectable});
      end
      SEAM_ACCESS_CROSS: begin
        // A crossing into an uncorrectable word leaves it for its readers to fail on
        if (!(read.word_valid && decoded.uncorrectable)) begin
          data = read.word_valid ? decoded.data ^ read.data : read.data;
          seam_data[read.addr] = data;
          seam_writes.push_back('{addr: read.addr, data: data});
        end
      end
      default: begin
      end
    endcase
  endfunction

  // Rule of the seam store: a merged round claims its word at the first build by either tile
  function automatic void seam_claim(input built_round_t round);
    int unsigned addr;
    int unsigned side;
    addr = int'({round.tag.seam_slot, round.round[SLOT_W-1:0]});
    side = int'(round.tag.seam_owner);
    if (seam_generation[addr] != round.round[SLOT_W] || seam_built[addr][side]) begin
      seam_word_valid[addr] = 1'b0;
      seam_generation[addr] = round.round[SLOT_W];
      seam_built[addr][0]   = 1'b0;
      seam_built[addr][1]   = 1'b0;
    end
    seam_built[addr][side] = 1'b1;
    n_claims++;
  endfunction

  // Seam ports, responses and events of this cycle
  function automatic void seam_sample(input longint c, ref read_t reads_now[$],
                                      ref seam_read_t seam_now[$]);
    int unsigned grants;
    int unsigned waiting;

    // Faults land before the RAM reads of this cycle
    if (c > InitCycles + 1) begin
      random_seam_flips();
    end
    while (seam_reads_pending.size() > 0) begin
      seam_read_t read;
      read = seam_reads_pending.pop_front();
      `PSC_STORE_CHECK(read.cycle == c - 1, $sformatf("seam store read of cycle %0d left behind", read.cycle));
      snapshot_seam(read);
    end

    // Write-backs granted now
    grants = 0;
    if (seam_cross_write_grant) begin
      grants++;
      n_seam_cross_writes++;
      if (seam_writes.size() == 0) begin
        `PSC_STORE_CHECK(0, $sformatf("crossing write-back of %h with none expected", seam_grant_addr));
      end else begin
        seam_write_t write;
        write = seam_writes.pop_front();
        `PSC_STORE_CHECK(write.addr == int'(seam_grant_addr), $sformatf(
              "crossing write-back of %h, expected %h", seam_grant_addr, write.addr));
        seam_ram_data[write.addr] = write.data;
        seam_fault[write.addr] = '0;
      end
    end
    if (seam_scrub_write_grant) begin
      grants++;
      n_seam_scrub_writes++;
      `PSC_STORE_CHECK(seam_fault[seam_grant_addr] != '0, $sformatf(
            "scrub write-back of %h, which has no fault", seam_grant_addr));
      seam_fault[seam_grant_addr] = '0;
    end
    if (u_dut.g_seam.u_seam_store.match_s1 || u_dut.g_seam.u_seam_store.match_s2
        || u_dut.g_seam.u_seam_store.match_s3 || (seam_cross_write_grant && seam_scrub_write_valid
        && seam_scrub_write_addr == seam_grant_addr)) begin
      n_seam_scrub_cancels++;
    end

    // Reads of the seam decoders
    for (int unsigned e = 0; e < NUM_SEAM_ENGINES; e++) begin
      seam_fired[e] = seam_valid[e] && seam_ready[e];
      `PSC_STORE_CHECK(!$isunknown(seam_ready[e]), $sformatf("engine %0d: seam ready unknown", e));
      if (!(seam_valid[e] && seam_ready[e])) begin
        continue;
      end
      if (seam_req[e].seam_store) begin
        int unsigned addr;
        addr = seam_addr_of(seam_req[e]);
        grants++;
        seam_now.push_back('{cycle: c, kind: SEAM_ACCESS_READ, engine: e, addr: addr,
                           word_valid: seam_word_valid[addr], data: '0});
        n_seam_store_reads++;
      end else begin
        int unsigned b;
        b = int'(seam_req[e].tile);
        `PSC_STORE_CHECK(init_done && !link_valid[b] && !build_valid[b] && !dec_valid[b], $sformatf(
              "engine %0d: tile %0d row read taken over a bank request of higher priority", e, b));
        reads_now.push_back('{cycle: c, bank: b, requester: ReqSeam, engine: e,
                            addr: int'(bank_addr(RING_DET, seam_req[e].slot, seam_req[e].word))});
        n_seam_row_reads++;
      end
    end
    if (seam_valid[0] && seam_valid[1] && seam_ready[0] && seam_ready[1]) begin
      `PSC_STORE_CHECK(
          seam_req[0].seam_store != seam_req[1].seam_store || seam_req[0].tile != seam_req[1].tile,
          "two engines served by one source");
    end

    // Crossings
    waiting = 0;
    for (int unsigned t = 0; t < NumBanks; t++) begin
      xor_fired[t] = xor_valid[t] && xor_ready[t];
      `PSC_STORE_CHECK(!$isunknown(xor_ready[t]), $sformatf("tile %0d: crossing ready unknown", t));
      waiting += int'(xor_valid[t]);
      if (xor_valid[t] && !xor_ready[t]) begin
        n_crossing_waits++;
      end
      if (xor_valid[t] && xor_ready[t]) begin
        int unsigned addr;
        addr = int'({xor_record[t].merge_slot, xor_record[t].round_slot});
        grants++;
        seam_now.push_back('{cycle: c, kind: SEAM_ACCESS_CROSS, engine: 0, addr: addr,
                           word_valid: seam_word_valid[addr], data: WORD_W'(xor_record[t].defects)
                           });
        seam_word_valid[addr] = 1'b1;
        if (last_crossing_cycle[addr] + 8 >= c) begin
          n_back_to_back++;
        end
        last_crossing_cycle[addr] = c;
        n_crossings++;
      end
    end
    if (waiting >= 2) begin
      n_same_cycle_crossings++;
    end
    if (seam_scrub_grant) begin
      grants++;
      seam_now.push_back('{cycle: c, kind: SEAM_ACCESS_SCRUB, engine: 0,
                         addr: int'(seam_scrub_addr), word_valid: 1'b1, data: '0});
      n_seam_scrub_reads++;
    end
    `PSC_STORE_CHECK(grants <= 1, $sformatf("%0d seam store accesses in one cycle", grants));

    // Merged rounds built now claim their words after the accesses of this cycle
    for (int unsigned t = 0; t < NumBanks; t++) begin
      if (built_valid[t] && built[t].tag.seam_phase != SEAM_NONE) begin
        seam_claim(built[t]);
      end
    end

    // Check no owner word response without its read
    `PSC_STORE_CHECK(peer_rsp_valid === '0, $sformatf(
                     "owner word response %b with no read", peer_rsp_valid));

    // Responses
    for (int unsigned e = 0; e < NUM_SEAM_ENGINES; e++) begin
      if (seam_expect[e].size() > 0 && seam_expect[e][0].cycle == c) begin
        seam_expect_t expected;
        expected = seam_expect[e].pop_front();
        `PSC_STORE_CHECK(seam_rsp_valid[e] === 1'b1, $sformatf(
              "engine %0d: no response for the %s read of %h",
              e,
              expected.seam_store ? "seam store" : "tile row",
              expected.addr
              ));
        if (seam_rsp_valid[e] === 1'b1) begin
          last_seam_rsp[e] = seam_rsp[e];
          `PSC_STORE_CHECK(seam_rsp[e].uncorrectable === expected.uncorrectable, $sformatf(
                "engine %0d %s read of %h: uncorrectable %b, expected %b",
                e,
                expected.seam_store ? "seam store" : "tile row",
                expected.addr,
                seam_rsp[e].uncorrectable,
                expected.uncorrectable
                ));
          if (!expected.uncorrectable) begin
            `PSC_STORE_CHECK(seam_rsp[e].data === expected.data, $sformatf(
                  "engine %0d %s read of %h: data %h, expected %h",
                  e,
                  expected.seam_store ? "seam store" : "tile row",
                  expected.addr,
                  seam_rsp[e].data,
                  expected.data
                  ));
          end
        end
      end else begin
        `PSC_STORE_CHECK(seam_rsp_valid[e] === 1'b0, $sformatf(
              "engine %0d: response with no read 4 cycles before", e));
      end
    end

    // Seam store events
    if (seam_event_expect.size() > 0 && seam_event_expect[0].cycle == c) begin
      seam_event_t expected;
      expected = seam_event_expect.pop_front();
      `PSC_STORE_CHECK(
          seam_ecc_corrected === expected.corrected
            && seam_ecc_uncorrectable === expected.uncorrectable,
          $sformatf(
          "seam store word %h: events %b/%b, expected %b/%b",
          expected.addr,
          seam_ecc_corrected,
          seam_ecc_uncorrectable,
          expected.corrected,
          expected.uncorrectable
          ));
      n_seam_corrected += int'(seam_ecc_corrected === 1'b1);
      n_seam_uncorrectable += int'(seam_ecc_uncorrectable === 1'b1);
    end else begin
      `PSC_STORE_CHECK(!seam_ecc_corrected && !seam_ecc_uncorrectable,
            "seam store event with no read 4 cycles before");
    end

    // Outputs are the banks' and the seam store's own events
    for (int unsigned b = 0; b < bank_count; b++) begin
      `PSC_STORE_CHECK(
          ecc_corrected[b] === bank_corrected[b] && ecc_uncorrectable[b] === bank_uncorrectable[b],
          $sformatf("bank %0d: event outputs differ from the bank's", b));
    end
    `PSC_STORE_CHECK(seam_out_corrected === seam_ecc_corrected
            && seam_out_uncorrectable === seam_ecc_uncorrectable,
          "seam store event outputs differ from the seam store's");
    n_folded[0] += int'(seam_out_corrected === 1'b1);
    n_folded[1] += int'(seam_out_uncorrectable === 1'b1);
  endfunction

  // Every seam store word against the model
  function automatic void audit_seam();
    int unsigned wrong;
    int unsigned first;
    wrong = 0;
    first = 0;
    for (int unsigned w = 0; w < SeamWords; w++) begin
      if (seam_peek(
              w
          ) !== (ref_encode(
              seam_ram_data[w]
          ) ^ seam_fault[w]) || (seam_word_valid[w] && seam_data[w] !== seam_ram_data[w])) begin
        if (wrong == 0) begin
          first = w;
        end
        wrong++;
      end
    end
    `PSC_STORE_CHECK(wrong == 0, $sformatf(
          "seam store: %0d words differ from the model, first %h = %h, expected %h",
          wrong,
          first,
          seam_peek(
              first
          ),
          ref_encode(
              seam_ram_data[first]
          ) ^ seam_fault[first]
          ));
  endfunction

  function automatic bit seam_idle();
    return xor_valid == '0 && seam_valid == '0 && built_valid == '0
        && seam_reads_pending.size() == 0 && seam_expect[0].size() == 0
        && seam_expect[1].size() == 0 && seam_event_expect.size() == 0 && seam_writes.size() == 0
        && seam_pending_valid == '0 && !seam_scrub_write_valid && !seam_claim_any && seam_script[0].size() == 0
        && seam_script[1].size() == 0 && xor_scripts_empty();
  endfunction

  function automatic bit xor_scripts_empty();
    for (int unsigned t = 0; t < NumBanks; t++) begin
      if (xor_script[t].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Drive crossings, seam reads and built rounds for the next cycle
  function automatic void drive_seam(input longint next_cycle);
    for (int unsigned e = 0; e < NUM_SEAM_ENGINES; e++) begin
      if (seam_fired[e]) begin
        seam_valid[e] = 1'b0;
        seam_fired[e] = 1'b0;
      end
      if (!seam_valid[e]) begin
        if (seam_script[e].size() > 0 && seam_script[e][0].start_cycle <= next_cycle) begin
          seam_valid[e] = 1'b1;
          seam_req[e]   = seam_script[e].pop_front().request;
        end else if (seam_on && $urandom_range(999) < seam_read_ppt) begin
          seam_req_t request;
          request = seam_req_t'($urandom());
          if ($urandom_range(999) < seam_store_ppt) begin
            int unsigned addr;
            addr = pick_seam_addr();
            request.seam_store = 1'b1;
            request.merge_slot = 2'(addr >> SLOT_W);
            request.slot = SLOT_W'(addr);
          end else begin
            int unsigned addr;
            request.seam_store = 1'b0;
            request.tile = tile_t'($urandom_range(NumBanks - 1));
            addr = pick_addr(int'(request.tile), 1'b0);
            request.slot = SLOT_W'(addr >> ROW_WORD_W);
            request.word = ROW_WORD_W'(addr);
          end
          seam_valid[e] = 1'b1;
          seam_req[e]   = request;
        end
      end
    end
    for (int unsigned t = 0; t < NumBanks; t++) begin
      if (xor_fired[t]) begin
        xor_valid[t] = 1'b0;
        xor_fired[t] = 1'b0;
      end
      if (!xor_valid[t]) begin
        if (xor_script[t].size() > 0 && xor_script[t][0].start_cycle <= next_cycle) begin
          xor_valid[t]  = 1'b1;
          xor_record[t] = xor_script[t].pop_front().record;
        end else if (seam_on && $urandom_range(999) < xor_ppt) begin
          int unsigned addr;
          addr = pick_seam_addr();
          xor_valid[t] = 1'b1;
          xor_record[t] = '{
              merge_slot: 2'(addr >> SLOT_W),
              round_slot: SLOT_W'(addr),
              defects: SEAM_DEFECT_W'($urandom())
          };
        end
      end
    end

    for (int unsigned t = 0; t < NumBanks; t++) begin
      // A tile builds at most one round in 16 cycles here, one in a round period on the chip.
      // The store applies waiting claims in tile order, so claims of one word keep 16 cycles
      // apart as well; on the chip only the two builds of one round meet, in either order.
      built_valid[t] = 1'b0;
      if (seam_on && claim_ppm > 0 && next_cycle > built_last[t] + 16 && $urandom_range(
              999_999
          ) < claim_ppm) begin
        int unsigned addr;
        addr = pick_seam_addr();
        if (claim_last[addr] + 16 >= next_cycle || seam_word_crossed(addr)) begin
          continue;
        end
        claim_last[addr] = next_cycle;
        built_valid[t] = 1'b1;
        built[t] = '0;
        built[t].round = round_t'({$urandom_range(3), SLOT_W'(addr)});
        built[t].tag.seam_phase = SEAM_MERGED;
        built[t].tag.seam_slot = 2'(addr >> SLOT_W);
        built[t].tag.seam_owner = 1'($urandom_range(1));
        built_last[t] = next_cycle;
      end
    end
  endfunction

  // Claim one word for a round as the tile of one side builds it
  function automatic void script_claim(input int unsigned tile, input int unsigned addr,
                                       input round_t round_high, input bit owner);
    built_valid[tile] = 1'b1;
    built[tile] = '0;
    built[tile].round = {round_high[ROUND_W-1:SLOT_W], SLOT_W'(addr)};
    built[tile].tag.seam_phase = SEAM_MERGED;
    built[tile].tag.seam_slot = 2'(addr >> SLOT_W);
    built[tile].tag.seam_owner = owner;
  endfunction

  function automatic seam_req_t seam_store_request(input int unsigned addr);
    seam_req_t request;
    request = '0;
    request.seam_store = 1'b1;
    request.merge_slot = 2'(addr >> SLOT_W);
    request.slot = SLOT_W'(addr);
    return request;
  endfunction

  function automatic seam_xor_t crossing(input int unsigned addr,
                                         input logic [SEAM_DEFECT_W-1:0] defects);
    return '{merge_slot: 2'(addr >> SLOT_W), round_slot: SLOT_W'(addr), defects: defects};
  endfunction

  // Sample, check and update the model for the cycle that ends at the next edge
  task automatic sample_and_check();
    longint c;
    bit tick;
    int unsigned interval;
    read_t reads_now[$];
    read_t reads_due[$];
    seam_read_t seam_now[$];
    c = cycle;

    if (watchdog_cycle > 0 && total_cycles > watchdog_cycle) begin
      $display("ERROR [%s]: watchdog at cycle %0d", test_name, total_cycles);
      $fatal(1, "FAIL: watchdog in test %s", test_name);
    end

    // Outputs stay quiet in reset
    if (!rst_n && model_cleared) begin
      `PSC_STORE_CHECK(init_done === 1'b0 && link_ready === '0 && build_ready === '0 && dec_ready === '0,
            "ready or init_done in reset");
      return;
    end
    model_cleared = !rst_n;
    if (!rst_n) begin
      `PSC_STORE_CHECK(init_done === 1'b0 && link_ready === '0 && build_ready === '0 && dec_ready === '0,
            "ready or init_done in reset");
      `PSC_STORE_CHECK(
          build_rsp_valid === '0 && dec_rsp_valid === '0 && ecc_corrected === '0
            && ecc_uncorrectable === '0,
          "response or event in reset");
      for (int unsigned b = 0; b < bank_count; b++) begin
        banks[b].clear();
        written_prev[b] = -1;
        written_now[b] = -1;
        write_back_grant_prev[b] = 1'b0;
        aim_armed[b] = 1'b0;
        link_fired[b] = 1'b0;
        build_fired[b] = 1'b0;
        dec_fired[b] = 1'b0;
      end
      reads_pending.delete();
      seam_model_reset();
      timer_count  = 0;
      init_audited = 1'b0;
      return;
    end

    `PSC_STORE_CHECK(init_done === (c >= InitCycles), $sformatf("init_done %b in cycle %0d", init_done, c));
    if (c == InitCycles + 1) begin
      audit_init();
      init_audited = 1'b1;
    end

    // Scrub timer
    interval = (scrub_interval == 0) ? 1 : int'(scrub_interval);
    tick = (c >= InitCycles) && scrub_en && (timer_count >= interval - 1);

    for (int unsigned b = 0; b < bank_count; b++) begin
      store_bank_c model;
      bit link_fire;
      bit build_fire;
      bit dec_fire;
      bit functional;
      bit scrub_expected;
      model = banks[b];
      written_prev[b] = written_now[b];
      written_now[b] = -1;
      link_fire = link_valid[b] && link_ready[b];
      build_fire = build_valid[b] && build_ready[b];
      dec_fire = dec_valid[b] && dec_ready[b];
      link_fired[b] = link_fire;
      build_fired[b] = build_fire;
      dec_fired[b] = dec_fire;
      functional = link_valid[b] || build_valid[b] || dec_valid[b];
      for (int unsigned e = 0; e < NUM_SEAM_ENGINES; e++) begin
        functional |= seam_valid[e] && !seam_req[e].seam_store && int'(seam_req[e].tile) == b;
      end

      // Ready rules and grant priority
      `PSC_STORE_CHECK(link_ready[b] === init_done, $sformatf(
            "bank %0d: link ready %b, init_done %b", b, link_ready[b], init_done));
      `PSC_STORE_CHECK(build_ready[b] === (init_done && !link_valid[b]), $sformatf(
            "bank %0d: builder ready %b with link valid %b", b, build_ready[b], link_valid[b]));
      `PSC_STORE_CHECK(dec_ready[b] === (init_done && !link_valid[b] && !build_valid[b]), $sformatf(
            "bank %0d: decoder ready %b with link valid %b, builder valid %b",
            b,
            dec_ready[b],
            link_valid[b],
            build_valid[b]
            ));
      `PSC_STORE_CHECK(!(scrub_grant[b] && functional), $sformatf(
            "bank %0d: scrub read granted over a port request", b));
      `PSC_STORE_CHECK(!(write_back_grant[b] && (functional || scrub_grant[b])), $sformatf(
            "bank %0d: write-back granted over a port request or a scrub read", b));
      `PSC_STORE_CHECK(!write_back_grant[b] || queue_count[b] > 0, $sformatf(
            "bank %0d: write-back granted from an empty queue", b));
      `PSC_STORE_CHECK(queue_count[b] <= WriteBackDepth, $sformatf(
            "bank %0d: %0d write-backs waiting", b, queue_count[b]));
      `PSC_STORE_CHECK(c >= InitCycles || (!scrub_grant[b] && !write_back_grant[b]), $sformatf(
            "bank %0d: scrubber active during the sweep", b));

      // Scrub read grant from the timer and the due flag
      scrub_expected = model.scrub_due && !functional && queue_count[b] == 0;
      if (scrub_en || !model.scrub_due) begin
        int unsigned cancelled;
        cancelled = 0;
        foreach (model.write_backs[addr]) begin
          cancelled += int'(model.write_backs[addr].cancelled);
        end
        `PSC_STORE_CHECK(scrub_grant[b] === scrub_expected, $sformatf(
              "bank %0d: scrub grant %b, expected %b (due %b, %0d write-backs waiting, %0d open ones cancelled)",
              b,
              scrub_grant[b],
              scrub_expected,
              model.scrub_due,
              queue_count[b],
              cancelled
              ));
      end
      model.scrub_due = scrub_en && (tick || (model.scrub_due && !scrub_grant[b]));

      // Faults land before the RAM read of this cycle
      if (c > InitCycles + 1) begin
        if (link_fire) begin
          written_now[b] = longint'(link_addr[b]);
        end else if (build_fire && build_write[b]) begin
          written_now[b] = longint'(build_addr[b]);
        end
        random_flips(b);
        written_now[b] = -1;
      end
    end

    // Reads of the last cycle reach the RAM at the coming edge
    while (reads_pending.size() > 0) begin
      read_t read;
      read = reads_pending.pop_front();
      if (read.cycle == c - 1) begin
        reads_due.push_back(read);
      end else begin
        `PSC_STORE_CHECK(0, $sformatf("read of cycle %0d left behind", read.cycle));
      end
    end
    foreach (reads_due[i]) begin
      snapshot_read(reads_due[i]);
    end

    for (int unsigned b = 0; b < bank_count; b++) begin
      store_bank_c model;
      model = banks[b];

      // Writes and reads of this cycle
      if (link_valid[b] && link_ready[b]) begin
        model_write(b, int'(link_addr[b]), link_data[b]);
        n_link_writes++;
        link_seen[b] = c;
      end
      if (build_valid[b] && build_ready[b]) begin
        build_seen[b] = c;
        if (build_write[b]) begin
          model_write(b, int'(build_addr[b]), build_wdata[b]);
          n_build_writes++;
        end else begin
          reads_now.push_back('{cycle: c, bank: b, requester: ReqBuild, engine: 0,
                              addr: int'(build_addr[b])});
          n_build_reads++;
        end
      end
      if (dec_valid[b] && dec_ready[b]) begin
        dec_seen[b] = c;
        reads_now.push_back('{cycle: c, bank: b, requester: ReqDec, engine: 0,
                            addr: int'(bank_addr(RING_DET, dec_req[b].slot, dec_req[b].word))});
        model.dec_outstanding++;
        `PSC_STORE_CHECK(model.dec_outstanding <= 8, $sformatf(
              "bank %0d: %0d decoder reads outstanding", b, model.dec_outstanding));
        n_dec_reads++;
      end
      if (scrub_grant[b]) begin
        scrub_seen[b] = c;
        scrub_history[b].push_back(c);
        `PSC_STORE_CHECK(int'(scrub_addr[b]) == model.scrub_walk, $sformatf(
              "bank %0d: scrub read of %h, expected %h", b, scrub_addr[b], model.scrub_walk));
        reads_now.push_back('{cycle: c, bank: b, requester: ReqScrub, engine: 0,
                            addr: model.scrub_walk});
        if (aim_armed[b] && model.scrub_walk == aim_addr[b]) begin
          script_t write;
          aim_armed[b] = 1'b0;
          aim_fired[b] = 1'b1;
          aim_scrub_cycle[b] = c;
          write = make_script(c + longint'(aim_offset[b]), 1'b1, aim_addr[b], aim_data[b]);
          if (aim_offset[b] != 0 && aim_by_link[b]) begin
            link_script[b].push_back(write);
          end else if (aim_offset[b] != 0) begin
            build_script[b].push_back(write);
          end

          // Hold the write-back off with decoder reads
          for (int unsigned i = 0; i < aim_hold[b]; i++) begin
            dec_script[b].push_back(make_script(c + 1, 1'b0, random_word_addr(), '0));
          end
        end
        model.scrub_walk = (model.scrub_walk + 1) % BANK_WORDS;
        n_scrub_reads++;
      end
      if (write_back_grant[b]) begin
        model.last_write_back_grant = c;
        n_write_back_grants++;
      end
      n_held_ports += int'(link_valid[b] && !link_ready[b]) + int'(build_valid[b] && !build_ready[b])
          + int'(dec_valid[b] && !dec_ready[b]);

      // Responses and events of this cycle
      check_build_rsp(b, c);
      check_dec_rsp(b, c);
      check_event(b, c);
      settle_write_backs(b, c);
      write_back_grant_prev[b] = write_back_grant[b];
    end
    seam_sample(c, reads_now, seam_now);
    reads_pending = reads_now;
    seam_reads_pending = seam_now;

    timer_count = ((c >= InitCycles) && scrub_en && !tick) ? timer_count + 1 : 0;

    if (c > 0 && c % ProgressCycles == 0) begin
      $display(
          "[%s] cycle %0d: %0d link writes, %0d builder writes, %0d builder reads, %0d decoder reads, %0d scrub reads, %0d errors",
          test_name, c, n_link_writes, n_build_writes, n_build_reads, n_dec_reads, n_scrub_reads,
          errors);
    end
  endtask

  // Start a scripted request whose cycle has come, else a random one
  function automatic bit take_script(input int unsigned port, input int unsigned bank,
                                     input longint next_cycle, output script_t request);
    script_t head;
    case (port)
      0: begin
        if (link_script[bank].size() == 0) return 1'b0;
        head = link_script[bank][0];
      end
      1: begin
        if (build_script[bank].size() == 0) return 1'b0;
        head = build_script[bank][0];
      end
      default: begin
        if (dec_script[bank].size() == 0) return 1'b0;
        head = dec_script[bank][0];
      end
    endcase
    if (head.start_cycle > next_cycle) begin
      return 1'b0;
    end
    case (port)
      0: void'(link_script[bank].pop_front());
      1: void'(build_script[bank].pop_front());
      default: void'(dec_script[bank].pop_front());
    endcase
    request = head;
    return 1'b1;
  endfunction

  function automatic script_t make_script(input longint start_cycle, input bit write,
                                          input int unsigned addr, input logic [WORD_W-1:0] data);
    script_t request;
    request.start_cycle = start_cycle;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.mask = '0;
    return request;
  endfunction

  // Drive the ports for the next cycle; a request is held until its handshake
  task automatic drive();
    longint next_cycle;
    next_cycle = rst_n ? cycle : 0;
    for (int unsigned b = 0; b < bank_count; b++) begin
      script_t request;
      bit random_on;
      random_on = traffic_on && traffic_banks[b];

      if (link_fired[b]) begin
        link_valid[b] = 1'b0;
      end
      if (!link_valid[b]) begin
        if (take_script(0, b, next_cycle, request)) begin
          link_valid[b] = 1'b1;
          link_addr[b]  = BANK_ADDR_W'(request.addr);
          link_data[b]  = request.data;
        end else if (random_on && $urandom_range(999) < link_ppt) begin
          link_valid[b] = 1'b1;
          link_addr[b]  = BANK_ADDR_W'(pick_addr(b, 1'b1));
          link_data[b]  = $urandom();
        end
      end

      if (build_fired[b]) begin
        build_valid[b] = 1'b0;
      end
      if (!build_valid[b]) begin
        if (take_script(1, b, next_cycle, request)) begin
          build_valid[b] = 1'b1;
          build_write[b] = request.write;
          build_addr[b]  = BANK_ADDR_W'(request.addr);
          build_wdata[b] = request.data;
        end else if (random_on && $urandom_range(999) < build_ppt) begin
          build_valid[b] = 1'b1;
          build_write[b] = $urandom_range(999) < build_write_ppt;
          build_addr[b]  = BANK_ADDR_W'(pick_addr(b, build_write[b]));
          build_wdata[b] = $urandom();
        end
      end

      if (dec_fired[b]) begin
        dec_valid[b] = 1'b0;
      end
      if (!dec_valid[b]) begin
        if (take_script(2, b, next_cycle, request)) begin
          dec_valid[b] = 1'b1;
          dec_req[b]   = row_req_t'(request.addr[SLOT_W+ROW_WORD_W-1:0]);
        end else if (random_on && banks[b].dec_outstanding < dec_limit && $urandom_range(
                999
            ) < dec_ppt) begin
          int unsigned addr;
          addr = pick_addr(b, 1'b0);
          dec_valid[b] = 1'b1;
          dec_req[b] = row_req_t'(addr[SLOT_W+ROW_WORD_W-1:0]);
        end
      end
    end
    drive_seam(next_cycle);
  endtask

  // Sample in the middle of a cycle, drive just after the edge that starts the next one
  // Skip the falling edge that the clock's first value makes at time 0
  always @(negedge clk) begin
    if ($realtime > 0) begin
      sample_and_check();
    end
  end

  always @(posedge clk) begin
    #(ClockPeriod / 8);
    drive();
  end

  // Tests act after the drive of each cycle
  task automatic step();
    @(posedge clk);
    #(ClockPeriod / 4);
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) begin
      step();
    end
  endtask

  function automatic bit banks_idle();
    if (link_valid != '0 || build_valid != '0 || dec_valid != '0 || reads_pending.size() > 0) begin
      return 1'b0;
    end
    for (int unsigned b = 0; b < bank_count; b++) begin
      if (banks[b].build_expect.size() > 0 || banks[b].dec_expect.size() > 0
          || banks[b].event_expect.size() > 0 || banks[b].write_backs.size() > 0
          || queue_count[b] != 0 || write_back_grant[b] || write_back_grant_prev[b]
          || link_script[b].size() > 0 || build_script[b].size() > 0
          || dec_script[b].size() > 0) begin
        return 1'b0;
      end
    end
    return seam_idle();
  endfunction

  // Stop traffic and wait until every request, response and write-back is done
  task automatic drain();
    int unsigned waited;
    traffic_on = 1'b0;
    seam_on = 1'b0;
    flip_ppm = 0;
    seam_flip_ppm = 0;
    scrub_en = 1'b0;
    waited = 0;
    while (!banks_idle() && waited < DrainCycles) begin
      step();
      waited++;
    end
    `PSC_STORE_CHECK(banks_idle(), $sformatf("bank traffic not drained after %0d cycles", DrainCycles));
    run_cycles(3);
  endtask

  // Reset with garbage in the RAMs; the ports keep what they drive
  task automatic reset_dut(input int unsigned hold_cycles);
    rst_n = 1'b0;
    n_resets++;
    for (int unsigned b = 0; b < bank_count; b++) begin
      for (int unsigned a = 0; a < BANK_WORDS; a++) begin
        ram_poke(b, a, CodeW'({$urandom(), $urandom()}));
      end
      flip_script[b].delete();
    end
    for (int unsigned w = 0; w < SeamWords; w++) begin
      seam_poke(w, CodeW'({$urandom(), $urandom()}));
    end
    run_cycles(hold_cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!(rst_n && cycle > InitCycles + 1)) begin
      step();
    end
    `PSC_STORE_CHECK(init_audited, "sweep not audited");
  endtask

  task automatic defaults();
    traffic_on = 1'b0;
    traffic_banks = '1;
    link_ppt = 150;
    build_ppt = 250;
    build_write_ppt = 500;
    dec_ppt = 300;
    dec_limit = 8;
    near_scrub_ppt = 0;
    hot_ppt = 300;
    hot_span = 32;
    flip_ppm = 0;
    double_ppt = 250;
    scrub_en = 1'b1;
    scrub_interval = 16'd4;
    seam_on = 1'b0;
    xor_ppt = 300;
    seam_read_ppt = 300;
    seam_store_ppt = 500;
    seam_hot_ppt = 500;
    seam_near_scrub_ppt = 0;
    seam_hot_base = $urandom_range(SeamWords - 1);
    claim_ppm = 0;
    seam_flip_ppm = 0;
    seam_double_ppt = 250;
    for (int unsigned b = 0; b < bank_count; b++) begin
      hot_base[b]  = random_word_addr();
      aim_armed[b] = 1'b0;
      aim_fired[b] = 1'b0;
    end
  endtask

  task automatic begin_test(input string name, input longint watchdog);
    test_name = name;
    $display("[%s] start", name);
    checks = 0;
    errors = 0;
    n_link_writes = 0;
    n_build_writes = 0;
    n_build_reads = 0;
    n_dec_reads = 0;
    n_scrub_reads = 0;
    n_flip_single = 0;
    n_flip_double = 0;
    n_corrected = '{0, 0, 0, 0};
    n_uncorrectable = '{0, 0, 0, 0};
    n_write_back_grants = 0;
    n_rewrites = 0;
    n_cancels = 0;
    n_certain_cancels = 0;
    n_open_reads = 0;
    n_resets = 0;
    n_held_ports = 0;
    n_crossings = 0;
    n_crossing_waits = 0;
    n_same_cycle_crossings = 0;
    n_back_to_back = 0;
    n_seam_row_reads = 0;
    n_seam_store_reads = 0;
    n_claims = 0;
    n_seam_flips = 0;
    n_seam_scrub_reads = 0;
    n_seam_scrub_writes = 0;
    n_seam_scrub_cancels = 0;
    n_seam_cross_writes = 0;
    n_seam_corrected = 0;
    n_seam_uncorrectable = 0;
    n_folded = '{0, 0};
    watchdog_cycle = total_cycles + watchdog;
    defaults();
    for (int unsigned b = 0; b < bank_count; b++) begin
      link_script[b].delete();
      build_script[b].delete();
      dec_script[b].delete();
      flip_script[b].delete();
      xor_script[b].delete();
      scrub_history[b].delete();
      link_seen[b]  = -1;
      build_seen[b] = -1;
      dec_seen[b]   = -1;
      scrub_seen[b] = -1;
      aim_hold[b]   = 0;
    end
  endtask

  task automatic end_test();
    drain();
    audit_banks();
    audit_seam();
    `PSC_STORE_CHECK(n_folded[0] == n_seam_corrected && n_folded[1] == n_seam_uncorrectable, $sformatf(
          "seam store events %0d/%0d, passed out %0d/%0d",
          n_seam_corrected,
          n_seam_uncorrectable,
          n_folded[0],
          n_folded[1]
          ));
    if (n_crossings + n_seam_row_reads + n_seam_store_reads + n_seam_scrub_reads > 0) begin
      $display(
          "[%s] seam: %0d crossings (%0d waiting cycles, %0d cycles with several, %0d to a word crossed within 8 cycles), %0d tile row reads, %0d seam store reads, %0d claims",
          test_name, n_crossings, n_crossing_waits, n_same_cycle_crossings, n_back_to_back,
          n_seam_row_reads, n_seam_store_reads, n_claims);
      $display(
          "[%s] seam store: %0d flips, %0d corrected and %0d uncorrectable events, %0d scrub reads, %0d scrub rewrites, %0d cancelled by crossings, %0d crossing writes",
          test_name, n_seam_flips, n_seam_corrected, n_seam_uncorrectable, n_seam_scrub_reads,
          n_seam_scrub_writes, n_seam_scrub_cancels, n_seam_cross_writes);
    end
    $display(
        "[%s] writes: %0d link, %0d builder; reads: %0d builder, %0d decoder, %0d scrub; %0d held port cycles",
        test_name, n_link_writes, n_build_writes, n_build_reads, n_dec_reads, n_scrub_reads,
        n_held_ports);
    $display(
        "[%s] flips: %0d single, %0d double; corrected events %0d/%0d/%0d, uncorrectable %0d/%0d/%0d (builder/decoder/scrubber)",
        test_name, n_flip_single, n_flip_double, n_corrected[0], n_corrected[1], n_corrected[2],
        n_uncorrectable[0], n_uncorrectable[1], n_uncorrectable[2]);
    $display(
        "[%s] write-backs: %0d granted, %0d rewrites seen, %0d cancelled (%0d before the grant for sure), %0d reads of open write-backs; %0d resets",
        test_name, n_write_back_grants, n_rewrites, n_cancels, n_certain_cancels, n_open_reads,
        n_resets);
    total_checks += checks;
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("[%s] PASS, %0d checks", test_name, checks);
    end else begin
      failed++;
      if (checks == 0) begin
        $display("[%s] FAIL, no check was made", test_name);
      end else begin
        $display("[%s] FAIL, %0d errors in %0d checks", test_name, errors, checks);
      end
    end
    watchdog_cycle = 0;
  endtask

  // Reference code against the encoder, and its own decoder on single and double flips
  task automatic test_code();
    begin_test("code", 10_000);
    for (int unsigned i = 0; i < CodeChecks; i++) begin
      logic [WORD_W-1:0] data;
      logic [CodeW-1:0] code;
      logic [CodeW-1:0] mask;
      decoded_t decoded;
      data = (i < 40) ? WORD_W'(i < 32 ? (1 << i) : (i == 32 ? 0 : '1)) : $urandom();
      enc_data = data;
      #1;
      code = ref_encode(data);
      `PSC_STORE_CHECK(enc_code === code, $sformatf("encode %h: encoder %h, reference %h", data, enc_code, code
            ));
      decoded = ref_decode(code);
      `PSC_STORE_CHECK(decoded.data == data && !decoded.corrected && !decoded.uncorrectable, $sformatf(
            "reference decode of clean %h", data));
      mask = random_mask(1);
      decoded = ref_decode(code ^ mask);
      `PSC_STORE_CHECK(decoded.data == data && decoded.corrected && !decoded.uncorrectable, $sformatf(
            "reference decode of %h with flip %h", data, mask));
      mask = random_mask(2);
      decoded = ref_decode(code ^ mask);
      `PSC_STORE_CHECK(
          !decoded.corrected && decoded.uncorrectable && decoded.data == (data ^ mask[WORD_W-1:0]),
          $sformatf("reference decode of %h with flips %h", data, mask));
    end
    `PSC_STORE_CHECK(ref_encode('0) == '0, "code word of zero data is not zero");
    total_checks += checks;
    if (errors == 0) begin
      passed++;
      $display("[%s] PASS, %0d checks", test_name, checks);
    end else begin
      failed++;
      $display("[%s] FAIL, %0d errors in %0d checks", test_name, errors, checks);
    end
    watchdog_cycle = 0;
  endtask

  function automatic bit any_armed();
    foreach (aim_armed[b]) begin
      if (aim_armed[b]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Requests wait from the first cycle after reset until the sweep ends
  task automatic test_init();
    begin_test("init", 3 * InitCycles);
    for (int unsigned b = 0; b < bank_count; b++) begin
      if (b >= 2) begin
        link_script[b].push_back(make_script(0, 1'b1, random_word_addr(), $urandom()));
      end
      if (b != 1) begin
        build_script[b].push_back(make_script(0, b[0], random_word_addr(), $urandom()));
      end
      dec_script[b].push_back(make_script(0, 1'b0, random_word_addr(), '0));
    end
    reset_dut(3);
    `PSC_STORE_CHECK(link_valid[2] && build_valid[2] && dec_valid[2],
          "requests not driven at the reset's end");
    while (cycle < InitCycles) begin
      step();
    end
    run_cycles(8);
    for (int unsigned b = 0; b < bank_count; b++) begin
      if (b >= 2) begin
        `PSC_STORE_CHECK(link_seen[b] == InitCycles, $sformatf(
              "bank %0d: link write in cycle %0d, expected %0d", b, link_seen[b], InitCycles));
      end
      if (b != 1) begin
        `PSC_STORE_CHECK(build_seen[b] == InitCycles + (b >= 2), $sformatf(
              "bank %0d: builder request in cycle %0d, expected %0d",
              b,
              build_seen[b],
              InitCycles + (b >= 2)
              ));
      end
      `PSC_STORE_CHECK(dec_seen[b] == InitCycles + (b >= 2) + (b != 1), $sformatf(
            "bank %0d: decoder read in cycle %0d, expected %0d",
            b,
            dec_seen[b],
            InitCycles + (b >= 2) + (b != 1)
            ));
    end
    end_test();
  endtask

  // Random traffic on every port of every bank
  task automatic test_traffic();
    begin_test("traffic", 200_000);
    scrub_interval = 16'($urandom_range(8, 1));
    traffic_on = 1'b1;
    reset_dut(2);
    wait_init();
    for (int phase = 0; phase < 6; phase++) begin
      link_ppt = $urandom_range(400, 50);
      build_ppt = $urandom_range(600, 100);
      dec_ppt = $urandom_range(800, 100);
      dec_limit = $urandom_range(8, 1);
      hot_ppt = $urandom_range(800);
      traffic_banks = (phase == 5) ? NumBanks'($urandom()) : '1;
      $display("[%s] phase %0d: link %0d, builder %0d, decoder %0d per mille, decoder limit %0d",
               test_name, phase, link_ppt, build_ppt, dec_ppt, dec_limit);
      run_cycles(4_000);
    end
    `PSC_STORE_CHECK(n_held_ports > 0, "no request ever waited");
    end_test();
  endtask

  // Single and double flips under traffic, with the scrubber close to the traffic
  task automatic test_faults();
    begin_test("faults", 300_000);
    reset_dut(2);
    wait_init();
    for (int phase = 0; phase < 8; phase++) begin
      scrub_interval = 16'($urandom_range(3, 1));
      link_ppt = $urandom_range(200, 50);
      build_ppt = $urandom_range(300, 50);
      dec_ppt = $urandom_range(300, 50);
      near_scrub_ppt = $urandom_range(600, 300);
      hot_ppt = 200;
      flip_ppm = 20_000;
      double_ppt = 200;
      traffic_on = 1'b1;
      run_cycles(4_000);
    end
    `PSC_STORE_CHECK(n_corrected[ReqBuild] > 0 && n_corrected[ReqDec] > 0 && n_corrected[ReqScrub] > 0,
          "a requester never saw a corrected word");
    `PSC_STORE_CHECK(
        n_uncorrectable[ReqBuild] > 0 && n_uncorrectable[ReqDec] > 0
          && n_uncorrectable[ReqScrub] > 0,
        "a requester never saw an uncorrectable word");
    `PSC_STORE_CHECK(n_rewrites > 0, "no scrub rewrite seen");
    `PSC_STORE_CHECK(n_certain_cancels > 0, "no write fell between a scrub read and its write-back");
    end_test();
  endtask

  // Aim writes at the scrub read of a corrupted word; offset 0 writes nothing
  task automatic test_scrub_cancel();
    int unsigned offsets[8] = '{0, 1, 2, 3, 4, 6, 9, 0};
    begin_test("scrub_cancel", 200_000);
    scrub_interval = 16'd1;
    reset_dut(2);
    wait_init();
    foreach (offsets[k]) begin
      int unsigned certain_before;
      int unsigned rewrites_before;
      bit cancels;
      certain_before = n_certain_cancels;
      rewrites_before = n_rewrites;
      cancels = offsets[k] != 0 && (offsets[k] <= ReadLatency || offsets[k] == 9);
      $display("[%s] write %0d cycles after the scrub read", test_name, offsets[k]);

      // A known word ahead of the walk, then one bit flipped
      for (int unsigned b = 0; b < bank_count; b++) begin
        aim_addr[b] = (banks[b].scrub_walk + 48 + b) % BANK_WORDS;
        link_script[b].push_back(make_script(0, 1'b1, aim_addr[b], $urandom()));
      end
      run_cycles(4);
      for (int unsigned b = 0; b < bank_count; b++) begin
        script_t flip;
        flip = make_script(0, 1'b0, aim_addr[b], '0);
        flip.mask = random_mask(1);
        flip_script[b].push_back(flip);
        aim_offset[b] = offsets[k];
        aim_by_link[b] = b[0] ^ k[0];
        aim_hold[b] = (offsets[k] == 9) ? 8 : 0;
        aim_data[b] = $urandom();
        aim_fired[b] = 1'b0;
        aim_armed[b] = 1'b1;
      end
      while (any_armed()) begin
        step();
      end
      run_cycles(40);
      `PSC_STORE_CHECK(n_certain_cancels == certain_before + (cancels ? NumBanks : 0), $sformatf(
            "offset %0d: %0d write-backs cancelled before their grant, expected %0d",
            offsets[k],
            n_certain_cancels - certain_before,
            cancels ? NumBanks : 0
            ));
      `PSC_STORE_CHECK(n_rewrites == rewrites_before + (cancels ? 0 : NumBanks) || offsets[k] != 0, $sformatf(
            "offset %0d: %0d scrub rewrites, expected %0d",
            offsets[k],
            n_rewrites - rewrites_before,
            NumBanks
            ));
      for (int unsigned b = 0; b < bank_count; b++) begin
        logic [CodeW-1:0] expected;
        `PSC_STORE_CHECK(aim_fired[b], $sformatf("bank %0d: aimed word never scrubbed", b));
        if (!cancels) begin
          `PSC_STORE_CHECK(banks[b].last_write_back_grant == aim_scrub_cycle[b] + longint'(ReadLatency),
                $sformatf(
                "bank %0d: write-back in cycle %0d, scrub read in %0d",
                b,
                banks[b].last_write_back_grant,
                aim_scrub_cycle[b]
                ));
        end
        expected = ref_encode(offsets[k] == 0 ? banks[b].data[aim_addr[b]] : aim_data[b]);
        `PSC_STORE_CHECK(ram_peek(b, aim_addr[b]) === expected, $sformatf(
              "bank %0d offset %0d: word %h stored %h, expected %h",
              b,
              offsets[k],
              aim_addr[b],
              ram_peek(
                  b, aim_addr[b]
              ),
              expected
              ));
        build_script[b].push_back(make_script(0, 1'b0, aim_addr[b], '0));
      end
      run_cycles(10);
    end

    // A double flip is reported by the scrubber and left alone
    begin
      int unsigned scrub_before;
      int unsigned grants_before;
      scrub_before  = n_uncorrectable[ReqScrub];
      grants_before = n_write_back_grants;
      for (int unsigned b = 0; b < bank_count; b++) begin
        script_t flip;
        aim_addr[b] = (banks[b].scrub_walk + 40 + b) % BANK_WORDS;
        flip = make_script(0, 1'b0, aim_addr[b], '0);
        flip.mask = random_mask(2);
        flip_script[b].push_back(flip);
      end
      run_cycles(80);
      `PSC_STORE_CHECK(n_uncorrectable[ReqScrub] == scrub_before + NumBanks, $sformatf(
            "%0d uncorrectable scrub events, expected %0d",
            n_uncorrectable[ReqScrub] - scrub_before,
            NumBanks
            ));
      `PSC_STORE_CHECK(n_write_back_grants == grants_before, "write-back of an uncorrectable word");
      for (int unsigned b = 0; b < bank_count; b++) begin
        `PSC_STORE_CHECK(ram_peek(b, aim_addr[b]) === banks[b].stored(aim_addr[b]), $sformatf(
              "bank %0d: uncorrectable word %h changed to %h",
              b,
              aim_addr[b],
              ram_peek(
                  b, aim_addr[b]
              )
              ));
      end
    end
    end_test();
  endtask

  // Timer ticks, interval changes, enable and the wrap of the walk
  task automatic test_scrub_timer();
    begin_test("scrub_timer", 100_000);
    reset_dut(2);
    scrub_interval = 16'd0;
    wait_init();
    run_cycles(2 * BANK_WORDS + 10);
    `PSC_STORE_CHECK(n_scrub_reads >= NumBanks * 2 * BANK_WORDS, $sformatf(
          "%0d scrub reads at interval 0, expected at least %0d",
          n_scrub_reads,
          NumBanks * 2 * BANK_WORDS
          ));
    foreach (scrub_interval_list[i]) begin
      scrub_interval = scrub_interval_list[i];
      run_cycles($urandom_range(400, 100));
      if ($urandom_range(1) == 1) begin
        scrub_en = 1'b0;
        run_cycles($urandom_range(5, 1));
        scrub_en = 1'b1;
      end
    end

    // Light traffic makes due reads wait
    traffic_on = 1'b1;
    link_ppt = 100;
    build_ppt = 100;
    dec_ppt = 100;
    for (int i = 0; i < 20; i++) begin
      scrub_interval = 16'($urandom_range(12));
      scrub_en = $urandom_range(7) != 0;
      run_cycles($urandom_range(300, 20));
    end
    end_test();
  endtask

  // Order of service when several ports ask in the same cycle
  task automatic test_priority();
    begin_test("priority", 100_000);
    scrub_interval = 16'd1;
    reset_dut(2);
    wait_init();
    for (int trial = 0; trial < 40; trial++) begin
      longint start;
      logic [2:0] ports;
      ports = (trial < 8) ? 3'b111 : 3'($urandom_range(7, 1));
      start = cycle + 2;
      for (int unsigned b = 0; b < bank_count; b++) begin
        scrub_history[b].delete();
        if (ports[0]) begin
          link_script[b].push_back(make_script(start, 1'b1, random_word_addr(), $urandom()));
        end
        if (ports[1]) begin
          build_script[b].push_back(make_script(
                                    start, 1'($urandom_range(1)), random_word_addr(), $urandom()));
        end
        if (ports[2]) begin
          dec_script[b].push_back(make_script(start, 1'b0, random_word_addr(), '0));
        end
      end
      run_cycles(12);
      for (int unsigned b = 0; b < bank_count; b++) begin
        longint expected;
        bit scrub_next;
        expected = start;
        if (ports[0]) begin
          `PSC_STORE_CHECK(link_seen[b] == expected, $sformatf(
                "bank %0d: link served in %0d, expected %0d", b, link_seen[b], expected));
          expected++;
        end
        if (ports[1]) begin
          `PSC_STORE_CHECK(build_seen[b] == expected, $sformatf(
                "bank %0d: builder served in %0d, expected %0d", b, build_seen[b], expected));
          expected++;
        end
        if (ports[2]) begin
          `PSC_STORE_CHECK(dec_seen[b] == expected, $sformatf(
                "bank %0d: decoder served in %0d, expected %0d", b, dec_seen[b], expected));
          expected++;
        end

        // The due scrub read goes last, right after the ports
        scrub_next = 1'b0;
        for (int i = 0; i < scrub_history[b].size(); i++) begin
          `PSC_STORE_CHECK(scrub_history[b][i] < start || scrub_history[b][i] >= expected, $sformatf(
                "bank %0d: scrub read in cycle %0d while ports waited", b, scrub_history[b][i]));
          scrub_next |= scrub_history[b][i] == expected;
        end
        `PSC_STORE_CHECK(scrub_next, $sformatf(
              "bank %0d: no scrub read in cycle %0d after the ports", b, expected));
      end
    end

    // Saturated ports starve the lower ones
    traffic_on = 1'b1;
    link_ppt = 1000;
    build_ppt = 1000;
    dec_ppt = 1000;
    run_cycles(1_000);
    link_ppt = 0;
    run_cycles(1_000);
    build_ppt = 0;
    run_cycles(1_000);
    end_test();
  endtask

  // Reset in the middle of traffic and faults
  task automatic test_reset();
    begin_test("reset", 300_000);
    traffic_on = 1'b1;
    reset_dut(2);
    flip_ppm = 5_000;
    near_scrub_ppt = 300;
    scrub_interval = 16'd2;
    wait_init();
    for (int i = 0; i < 3; i++) begin
      run_cycles($urandom_range(3_000, 50));
      reset_dut($urandom_range(4, 1));
      wait_init();
    end
    run_cycles(2_000);
    `PSC_STORE_CHECK(n_resets == 4, "resets not done");
    end_test();
  endtask


  // Read one seam store word through an engine and wait for its response
  task automatic seam_read_wait(input int unsigned engine, input int unsigned addr,
                                output row_rsp_t rsp);
    int unsigned waited;
    seam_script[engine].push_back('{start_cycle: 0, request: seam_store_request(addr)});
    waited = 0;
    step();
    while ((seam_script[engine].size() > 0 || seam_valid[engine] || seam_fired[engine]
            || seam_reads_pending.size() > 0 || seam_expect[engine].size() > 0) && waited < 200) begin
      step();
      waited++;
    end
    `PSC_STORE_CHECK(waited < 200, $sformatf(
          "engine %0d: read of seam store word %h not answered", engine, addr));
    rsp = last_seam_rsp[engine];
  endtask

  // Send crossings and wait until every one is written
  task automatic seam_settle();
    int unsigned waited;
    waited = 0;
    step();
    while ((!xor_scripts_empty() || xor_valid != '0 || seam_writes.size() > 0
            || seam_pending_valid != '0 || seam_claim_any || seam_reads_pending.size() > 0)
           && waited < 400) begin
      step();
      waited++;
    end
    `PSC_STORE_CHECK(waited < 400, "crossings not written within 400 cycles");
    run_cycles(2);
  endtask

  task automatic seam_claim_now(input int unsigned tile, input int unsigned addr,
                                input round_t round_high, input bit owner);
    script_claim(tile, addr, round_high, owner);
    run_cycles(20);
  endtask

  function automatic int unsigned quiet_bit(input logic [CodeW-1:0] avoid);
    int unsigned index;
    do begin
      index = $urandom_range(CodeW - 1);
    end while (avoid[index]);
    return index;
  endfunction

  // Directed seam store cases: claims, SECDED, crossings in one cycle and back to back
  task automatic test_seam_code();
    int unsigned word;
    int unsigned other;
    logic [SEAM_DEFECT_W-1:0] defects[8];
    logic [WORD_W-1:0] expected;
    row_rsp_t rsp;
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    int unsigned first_bit;
    longint start;
    begin_test("seam_code", 100_000);
    scrub_en = 1'b0;
    reset_dut(2);
    wait_init();
    word  = $urandom_range(SeamWords - 1);
    other = (word + 1 + $urandom_range(SeamWords - 2)) % SeamWords;

    $display("[%s] claim, crossing and read of word %h", test_name, word);
    seam_claim_now(2, word, round_t'(64), 1'b1);
    seam_read_wait(0, word, rsp);
    `PSC_STORE_CHECK(rsp.data == '0 && !rsp.uncorrectable, $sformatf("claimed word reads %h", rsp.data));
    defects[0] = SEAM_DEFECT_W'($urandom() | 1);
    xor_script[3].push_back('{start_cycle: 0, record: crossing(word, defects[0])});
    seam_settle();
    seam_read_wait(1, word, rsp);
    `PSC_STORE_CHECK(rsp.data == WORD_W'(defects[0]) && !rsp.uncorrectable, $sformatf(
          "first crossing: word reads %h, expected %h", rsp.data, defects[0]));

    $display("[%s] single and double flips", test_name);
    corrected_before = n_seam_corrected;
    first_bit = $urandom_range(CodeW - 1);
    inject_seam_flip(word, CodeW'(1) << first_bit);
    seam_read_wait(0, word, rsp);
    run_cycles(4);
    `PSC_STORE_CHECK(rsp.data == WORD_W'(defects[0]) && !rsp.uncorrectable, $sformatf(
          "single flip: word reads %h, uncorrectable %b", rsp.data, rsp.uncorrectable));
    `PSC_STORE_CHECK(n_seam_corrected == corrected_before + 1, "single flip: no corrected event");
    uncorrectable_before = n_seam_uncorrectable;
    inject_seam_flip(word, CodeW'(1) << quiet_bit(CodeW'(1) << first_bit));
    seam_read_wait(0, word, rsp);
    run_cycles(4);
    `PSC_STORE_CHECK(rsp.uncorrectable, "double flip: read not uncorrectable");
    `PSC_STORE_CHECK(n_seam_uncorrectable == uncorrectable_before + 1, "double flip: no uncorrectable event");

    $display("[%s] crossing into an uncorrectable word", test_name);
    xor_script[4].push_back('{start_cycle: 0, record: crossing(word, SEAM_DEFECT_W'($urandom()))
                            });
    seam_settle();
    seam_read_wait(1, word, rsp);
    `PSC_STORE_CHECK(rsp.uncorrectable, "crossing rewrote an uncorrectable word");

    $display("[%s] claims of new rounds and of the same round", test_name);
    seam_claim_now(5, word, round_t'(64), 1'b1);
    corrected_before = n_seam_corrected;
    uncorrectable_before = n_seam_uncorrectable;
    seam_read_wait(0, word, rsp);
    run_cycles(4);
    `PSC_STORE_CHECK(rsp.data == '0 && !rsp.uncorrectable, "second build of one side did not clear the word");
    `PSC_STORE_CHECK(n_seam_corrected == corrected_before && n_seam_uncorrectable == uncorrectable_before,
          "event for a word that no crossing has written");
    defects[1] = SEAM_DEFECT_W'($urandom());
    xor_script[0].push_back('{start_cycle: 0, record: crossing(word, defects[1])});
    seam_settle();
    `PSC_STORE_CHECK(seam_peek(word) === ref_encode(WORD_W'(defects[1])), "first crossing did not rewrite");
    seam_claim_now(6, word, round_t'(64), 1'b0);
    seam_read_wait(1, word, rsp);
    `PSC_STORE_CHECK(rsp.data == WORD_W'(defects[1]), $sformatf(
          "build of the other side cleared the word: reads %h", rsp.data));
    seam_claim_now(6, word, round_t'(128), 1'b0);
    seam_read_wait(0, word, rsp);
    `PSC_STORE_CHECK(rsp.data == '0, "build of the next generation did not clear the word");

    $display("[%s] crossings of every tile into one word in one cycle", test_name);
    seam_claim_now(1, other, round_t'(0), 1'b0);
    expected = '0;
    start = cycle + 2;
    for (int unsigned t = 0; t < NumBanks; t++) begin
      defects[t] = SEAM_DEFECT_W'($urandom());
      expected ^= WORD_W'(defects[t]);
      xor_script[t].push_back('{start_cycle: start, record: crossing(other, defects[t])});
    end
    seam_settle();
    `PSC_STORE_CHECK(n_same_cycle_crossings > 0, "crossings never waited together");
    seam_read_wait(1, other, rsp);
    `PSC_STORE_CHECK(rsp.data == expected, $sformatf(
          "eight crossings: word reads %h, expected %h", rsp.data, expected));

    $display("[%s] back-to-back crossings of one tile, then a read right behind", test_name);
    start = cycle + 2;
    for (int unsigned k = 0; k < 4; k++) begin
      defects[k] = SEAM_DEFECT_W'($urandom());
      expected ^= WORD_W'(defects[k]);
      xor_script[5].push_back('{start_cycle: start, record: crossing(other, defects[k])});
    end
    seam_script[0].push_back('{start_cycle: start + 1, request: seam_store_request(other)});
    seam_settle();
    seam_read_wait(0, other, rsp);
    `PSC_STORE_CHECK(n_back_to_back >= 3, "crossings of one word not back to back");
    `PSC_STORE_CHECK(rsp.data == expected, $sformatf(
          "back to back: word reads %h, expected %h", rsp.data, expected));
    end_test();
  endtask

  // Random crossings from every tile and seam store reads, many to four hot words
  task automatic test_seam_xor();
    begin_test("seam_xor", 400_000);
    reset_dut(2);
    wait_init();
    seam_on = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      xor_ppt = (phase == 0) ? 1000 : $urandom_range(900, 50);
      seam_read_ppt = $urandom_range(800, 100);
      seam_store_ppt = $urandom_range(1000, 600);
      seam_hot_ppt = $urandom_range(950, 300);
      seam_hot_base = $urandom_range(SeamWords - 1);
      claim_ppm = (phase < 2) ? 0 : $urandom_range(20_000, 1_000);
      scrub_interval = 16'($urandom_range(16, 1));
      $display(
          "[%s] phase %0d: crossings %0d, reads %0d, at the store %0d, hot %0d per mille, claims %0d ppm",
          test_name, phase, xor_ppt, seam_read_ppt, seam_store_ppt, seam_hot_ppt, claim_ppm);
      run_cycles(4_000);
    end
    `PSC_STORE_CHECK(n_same_cycle_crossings > 0, "crossings never waited together");
    `PSC_STORE_CHECK(n_back_to_back > 0, "no word crossed back to back");
    `PSC_STORE_CHECK(n_crossing_waits > 0, "no crossing waited");
    `PSC_STORE_CHECK(n_claims > 0, "no word claimed");
    end_test();
  endtask

  // Scrubbing of the seam store with faults and crossings at the scrub walk
  task automatic test_seam_scrub();
    begin_test("seam_scrub", 400_000);
    reset_dut(2);
    wait_init();
    seam_on = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      scrub_interval = 16'($urandom_range(3, 1));
      seam_flip_ppm = 30_000;
      seam_double_ppt = 100;
      seam_near_scrub_ppt = $urandom_range(900, 500);
      seam_hot_ppt = 50;
      xor_ppt = $urandom_range(300, 50);
      seam_read_ppt = $urandom_range(300, 50);
      seam_store_ppt = 800;
      run_cycles(4_000);
    end
    `PSC_STORE_CHECK(n_seam_scrub_writes > 0, "no scrub rewrite of the seam store");
    `PSC_STORE_CHECK(n_seam_scrub_cancels > 0, "no crossing fell between a scrub read and its write-back");
    `PSC_STORE_CHECK(n_seam_corrected > 0 && n_seam_uncorrectable > 0,
          "seam store never reported both kinds of event");
    end_test();
  endtask

  // Seam reads of tile rows against bank traffic and faults
  task automatic test_seam_rows();
    int unsigned waits_before;
    begin_test("seam_rows", 400_000);
    scrub_interval = 16'($urandom_range(8, 1));
    reset_dut(2);
    wait_init();
    traffic_on = 1'b1;
    seam_on = 1'b1;
    flip_ppm = 5_000;
    seam_flip_ppm = 2_000;
    for (int phase = 0; phase < 6; phase++) begin
      link_ppt = (phase == 1) ? 900 : $urandom_range(400, 50);
      build_ppt = (phase == 1) ? 900 : $urandom_range(600, 100);
      dec_ppt = (phase == 2) ? 1000 : $urandom_range(800, 100);
      seam_read_ppt = $urandom_range(1000, 300);
      seam_store_ppt = $urandom_range(300);
      xor_ppt = $urandom_range(200);
      hot_ppt = $urandom_range(800);
      $display("[%s] phase %0d: link %0d, builder %0d, decoder %0d, seam reads %0d per mille",
               test_name, phase, link_ppt, build_ppt, dec_ppt, seam_read_ppt);
      run_cycles(4_000);
    end
    `PSC_STORE_CHECK(n_seam_row_reads > 0, "no tile row read by a seam engine");
    `PSC_STORE_CHECK(n_corrected[ReqSeam] > 0, "no seam read of a tile row found a corrected word");
    end_test();
  endtask

  task automatic run_named(input string name);
    case (name)
      "code": test_code();
      "init": test_init();
      "traffic": test_traffic();
      "faults": test_faults();
      "scrub_cancel": test_scrub_cancel();
      "scrub_timer": test_scrub_timer();
      "priority": test_priority();
      "reset": test_reset();
      "seam_code": test_seam_code();
      "seam_xor": test_seam_xor();
      "seam_scrub": test_seam_scrub();
      "seam_rows": test_seam_rows();
      default: begin
        failed++;
        $display("ERROR: unknown test %s", name);
      end
    endcase
  endtask

  initial begin
    string tests;
    string names[$];
    string word;
    int seed;
    rst_n = 1'b0;
    bank_count = NumBanks;
    bank_code_width = CodeW;
    total_cycles = 0;
    passed = 0;
    failed = 0;
    total_checks = 0;
    watchdog_cycle = 0;
    test_name = "setup";
    timer_count = 0;
    init_audited = 1'b0;
    model_cleared = 1'b0;
    reads_pending.delete();
    link_valid = '0;
    build_valid = '0;
    dec_valid = '0;
    built_valid = '0;
    built = '0;
    xor_valid = '0;
    xor_record = '0;
    seam_valid = '0;
    seam_req = '0;
    seam_model_reset();
    link_addr = '0;
    link_data = '0;
    build_write = '0;
    build_addr = '0;
    build_wdata = '0;
    dec_req = '0;
    enc_data = '0;
    for (int unsigned b = 0; b < bank_count; b++) begin
      banks[b] = new();
      written_prev[b] = -1;
      written_now[b] = -1;
      write_back_grant_prev[b] = 1'b0;
      link_fired[b] = 1'b0;
      build_fired[b] = 1'b0;
      dec_fired[b] = 1'b0;
      link_seen[b] = -1;
      build_seen[b] = -1;
      dec_seen[b] = -1;
      scrub_seen[b] = -1;
      built_last[b] = -100;
    end
    defaults();
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("test=%s", tests)) begin
      tests = "code,init,traffic,faults,scrub_cancel,scrub_timer,priority,reset,seam_code,seam_xor,seam_scrub,seam_rows";
    end

    // Split the list at commas
    word = "";
    for (int i = 0; i < tests.len(); i++) begin
      if (tests[i] == ",") begin
        names.push_back(word);
        word = "";
      end else begin
        word = {word, tests.substr(i, i)};
      end
    end
    if (word.len() != 0) begin
      names.push_back(word);
    end

    foreach (names[i]) begin
      run_named(names[i]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0 && total_checks > 0) begin
      $display("PASS: %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d test cases failed", failed, passed + failed);
    end
  end

endmodule
