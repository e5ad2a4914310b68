// Window store bench model

package psc_tb_store_pkg;
  import psc_pkg::*;

  localparam int unsigned CodeW = CODE_W;
  localparam int unsigned HammingW = 6;
  localparam int unsigned ReadLatency = 4;
  localparam int unsigned WriteBackDepth = 4;

  // Requesters of the ECC event
  localparam int unsigned ReqBuild = 0;
  localparam int unsigned ReqDec = 1;
  localparam int unsigned ReqScrub = 2;
  localparam int unsigned ReqSeam = 3;
  localparam int unsigned NumRequesters = 4;

  // Seam store words and the latency of every read
  localparam int unsigned SeamWords = SEAM_STORE_WORDS;
  localparam int unsigned SeamLatency = 4;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic corrected;
    logic uncorrectable;
  } decoded_t;

  // Expected read response, or ECC event, of one read
  typedef struct {
    longint cycle;
    int unsigned requester;
    int unsigned addr;
    logic [WORD_W-1:0] data;
    bit corrected;
    bit uncorrectable;
    bit maybe_clean;
  } expect_t;

  // Read waiting for the cycle in which it reaches the RAM
  typedef struct {
    longint cycle;
    int unsigned bank;
    int unsigned requester;
    int unsigned engine;
    int unsigned addr;
  } read_t;

  // Seam store access whose RAM read comes at the next edge
  typedef enum {
    SEAM_ACCESS_READ,
    SEAM_ACCESS_CROSS,
    SEAM_ACCESS_SCRUB
  } seam_access_e;

  typedef struct {
    longint cycle;
    seam_access_e kind;
    int unsigned engine;
    int unsigned addr;
    bit word_valid;
    logic [WORD_W-1:0] data;
  } seam_read_t;

  // Expected seam decoder response, and expected seam store event
  typedef struct {
    longint cycle;
    bit seam_store;
    int unsigned addr;
    logic [WORD_W-1:0] data;
    bit uncorrectable;
  } seam_expect_t;

  typedef struct {
    longint cycle;
    int unsigned addr;
    bit corrected;
    bit uncorrectable;
  } seam_event_t;

  // Scripted crossing of one tile, or scripted read of one engine
  typedef struct {
    longint start_cycle;
    seam_xor_t record;
  } xor_script_t;

  typedef struct {
    longint start_cycle;
    seam_req_t request;
  } seam_script_t;

  // Scrub write-back that the bench has not yet seen land
  typedef struct {
    longint read_cycle;
    bit cancelled;
    bit certain_cancel;
  } write_back_t;

  // Scripted request of one port
  typedef struct {
    longint start_cycle;
    bit write;
    int unsigned addr;
    logic [WORD_W-1:0] data;
    logic [CodeW-1:0] mask;
  } script_t;

  // Extended Hamming code built position by position: data bits fill the positions 1 to 38
  // that are not powers of two, check bit k sits at position 2^k, position 0 is overall parity.
  function automatic logic [CodeW-1:0] to_stored(input logic [CodeW-1:0] positions);
    logic [HammingW-1:0] hamming;
    logic [WORD_W-1:0] data;
    int unsigned next;
    next = 0;
    for (int unsigned p = 1; p < CodeW; p++) begin
      if ((p & (p - 1)) == 0) begin
        hamming[$clog2(p)] = positions[p];
      end else begin
        data[next] = positions[p];
        next++;
      end
    end
    return {positions[0], hamming, data};
  endfunction

  function automatic logic [CodeW-1:0] to_positions(input logic [CodeW-1:0] stored);
    logic [CodeW-1:0] positions;
    int unsigned next;
    next = 0;
    positions[0] = stored[CodeW-1];
    for (int unsigned p = 1; p < CodeW; p++) begin
      if ((p & (p - 1)) == 0) begin
        positions[p] = stored[WORD_W+$clog2(p)];
      end else begin
        positions[p] = stored[next];
        next++;
      end
    end
    return positions;
  endfunction

  function automatic int unsigned position_syndrome(input logic [CodeW-1:0] positions);
    int unsigned syndrome;
    syndrome = 0;
    for (int unsigned p = 1; p < CodeW; p++) begin
      if (positions[p]) begin
        syndrome ^= p;
      end
    end
    return syndrome;
  endfunction

  function automatic logic [CodeW-1:0] ref_encode(input logic [WORD_W-1:0] data);
    logic [CodeW-1:0] positions;
    int unsigned next;
    int unsigned syndrome;
    positions = '0;
    next = 0;
    for (int unsigned p = 3; p < CodeW; p++) begin
      if ((p & (p - 1)) != 0) begin
        positions[p] = data[next];
        next++;
      end
    end

    // Set the checks so that the syndrome of the word is zero
    syndrome = position_syndrome(positions);
    for (int unsigned k = 0; k < HammingW; k++) begin
      positions[1<<k] = syndrome[k];
    end
    positions[0] = ^positions[CodeW-1:1];
    return to_stored(positions);
  endfunction

  // Uncorrectable words keep their raw data bits
  function automatic decoded_t ref_decode(input logic [CodeW-1:0] stored);
    logic [CodeW-1:0] positions;
    logic [CodeW-1:0] repaired;
    int unsigned syndrome;
    decoded_t result;
    positions = to_positions(stored);
    syndrome = position_syndrome(positions);
    result.data = stored[WORD_W-1:0];
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    if (^positions) begin
      if (syndrome < CodeW) begin
        positions[syndrome] = ~positions[syndrome];
        repaired = to_stored(positions);
        result.data = repaired[WORD_W-1:0];
        result.corrected = 1'b1;
      end else begin
        result.uncorrectable = 1'b1;
      end
    end else if (syndrome != 0) begin
      result.uncorrectable = 1'b1;
    end
    return result;
  endfunction

  // One tile bank as the ports see it
  class store_bank_c;
    logic [WORD_W-1:0] data[BANK_WORDS];
    logic [CodeW-1:0] fault[BANK_WORDS];
    write_back_t write_backs[int unsigned];
    expect_t build_expect[$];
    expect_t dec_expect[$];
    expect_t event_expect[$];
    int unsigned scrub_walk;
    bit scrub_due;
    int unsigned dec_outstanding;
    longint last_write_back_grant;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (data[a]) begin
        data[a]  = '0;
        fault[a] = '0;
      end
      write_backs.delete();
      build_expect.delete();
      dec_expect.delete();
      event_expect.delete();
      scrub_walk = 0;
      scrub_due = 1'b0;
      dec_outstanding = 0;
      last_write_back_grant = -1;
    endfunction

    function logic [CodeW-1:0] stored(input int unsigned addr);
      return ref_encode(data[addr]) ^ fault[addr];
    endfunction

    // A scrub write-back still open may or may not have landed
    function bit write_back_open(input int unsigned addr);
      return write_backs.exists(addr) && !write_backs[addr].cancelled;
    endfunction
  endclass

endpackage
