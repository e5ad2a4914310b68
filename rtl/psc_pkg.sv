// Pescara-QEC shared definitions

// Product sizes, which the formal build overrides with a small configuration
`ifndef PSC_NUM_TILES
`define PSC_NUM_TILES 8
`endif
`ifndef PSC_MAX_DISTANCE
`define PSC_MAX_DISTANCE 13
`endif
`ifndef PSC_MAX_LAYERS
`define PSC_MAX_LAYERS 32
`endif

package psc_pkg;

  // Grid and lattice sizes
  localparam int unsigned NUM_TILES = `PSC_NUM_TILES;
  localparam int unsigned TILE_W = $clog2(NUM_TILES);
  localparam int unsigned TILE_FIELD_W = 4;
  localparam int unsigned MAX_DISTANCE = `PSC_MAX_DISTANCE;
  localparam int unsigned MIN_DISTANCE = 3;
  localparam int unsigned DIST_W = 4;
  localparam int unsigned NUM_GRAPHS = 2;
  localparam int unsigned NUM_MERGE_SLOTS = 4;
  localparam int unsigned NUM_SEAM_ENGINES = 2;

  // Round numbers
  localparam int unsigned ROUND_W = 24;
  localparam int unsigned PKT_ROUND_W = 16;
  localparam int unsigned CYCLE_W = 16;

  // Node addressing {layer, plaquette row, half-column}
  localparam int unsigned MAX_LAYERS = `PSC_MAX_LAYERS;
  localparam int unsigned LAYER_W = $clog2(MAX_LAYERS);
  localparam int unsigned LAYER_COUNT_W = LAYER_W + 1;
  localparam int unsigned MAX_ROWS = MAX_DISTANCE + 1;
  localparam int unsigned MAX_HCOLS = (MAX_DISTANCE - 1) / 2;
  localparam int unsigned ROW_W = $clog2(MAX_ROWS);
  localparam int unsigned HCOL_W = (MAX_HCOLS > 1) ? $clog2(MAX_HCOLS) : 1;
  localparam int unsigned NODE_ADDR_W = LAYER_W + ROW_W + HCOL_W;
  localparam int unsigned NODE_COUNT = 1 << NODE_ADDR_W;
  localparam int unsigned NODE_EDGES = 6;
  localparam int unsigned EDGE_IDX_W = 3;

  // Packed stabilizer fields: one byte per plaquette row in rows, six bits in packets
  localparam int unsigned DET_STRIDE = 8;
  localparam int unsigned PKT_STAB_STRIDE = MAX_HCOLS;
  localparam int unsigned STAB_BITS = MAX_ROWS * PKT_STAB_STRIDE;
  localparam int unsigned DATA_QUBITS = MAX_DISTANCE * MAX_DISTANCE;
  localparam int unsigned SEAM_STAB_BITS = MAX_DISTANCE + 1;
  localparam int unsigned SEAM_QUBITS = MAX_DISTANCE;

  // Window store banks
  localparam int unsigned WORD_W = 32;
  localparam int unsigned ECC_W = 7;
  localparam int unsigned CODE_W = WORD_W + ECC_W;
  localparam int unsigned BANK_WORDS = 2048;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned RING_SLOTS = 64;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned ROW_WORDS = 16;
  localparam int unsigned ROW_WORD_W = 4;

  // Detector row word map
  localparam int unsigned ROW_WORD_HEADER = 0;
  localparam int unsigned ROW_WORD_DET_Z = 1;
  localparam int unsigned ROW_WORD_DET_X = 5;
  localparam int unsigned DET_WORDS = 4;
  localparam int unsigned ROW_WORD_ERASURE = 9;
  localparam int unsigned ERASURE_WORDS = 6;
  localparam int unsigned ROW_WORD_SEAM = 15;

  // Raw row: header word, then packet payload bits 383:0 in words 1 to 12
  localparam int unsigned ROW_WORD_RAW_PAYLOAD = 1;
  localparam int unsigned RAW_PAYLOAD_WORDS = 12;

  // Syndrome packets
  localparam int unsigned SYN_DATA_W = 128;
  localparam int unsigned PKT_BEATS = 4;
  localparam int unsigned PKT_BITS = SYN_DATA_W * PKT_BEATS;
  localparam int unsigned PKT_HEADER_W = 64;
  localparam int unsigned PKT_PAYLOAD_W = 416;
  localparam int unsigned PKT_CRC_W = 32;
  localparam int unsigned PKT_CRC_LSB = PKT_HEADER_W + PKT_PAYLOAD_W;
  localparam logic [31:0] CRC32_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_XOROUT = 32'hFFFF_FFFF;

  // SYNDROME payload offsets
  localparam int unsigned PAY_STAB_Z_LSB = 0;
  localparam int unsigned PAY_STAB_X_LSB = PAY_STAB_Z_LSB + STAB_BITS;
  localparam int unsigned PAY_ERASURE_LSB = PAY_STAB_X_LSB + STAB_BITS;
  localparam int unsigned PAY_SEAM_LSB = PAY_ERASURE_LSB + DATA_QUBITS;
  localparam int unsigned PAY_SEAM_ERASURE_LSB = PAY_SEAM_LSB + SEAM_STAB_BITS;
  localparam int unsigned PAY_SYNDROME_USED = PAY_SEAM_ERASURE_LSB + SEAM_QUBITS;

  // READOUT payload offsets
  localparam int unsigned PAY_READOUT_LSB = 0;
  localparam int unsigned PAY_READOUT_ERASURE_LSB = DATA_QUBITS;
  localparam int unsigned PAY_READOUT_USED = 2 * DATA_QUBITS;

  // Stream widths
  localparam int unsigned CMD_W = 64;
  localparam int unsigned RESULT_W = 64;
  localparam int unsigned REPLAY_W = 32;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned CMD_ID_W = 8;
  localparam int unsigned MERGE_LEN_W = 6;

  // CSR reset values
  localparam logic [15:0] ROUND_PERIOD_RESET = 16'd480;
  localparam logic [7:0] CMD_LEAD_RESET = 8'd4;
  localparam logic [3:0] MISS_ROUNDS_RESET = 4'd2;
  localparam logic [3:0] RETRY_ROUNDS_RESET = 4'd2;
  localparam logic [7:0] REPLAY_DEADLINE_RESET = 8'd6;
  localparam logic [3:0] AHEAD_ROUNDS_RESET = 4'd2;
  localparam logic [15:0] SCRUB_INTERVAL_RESET = 16'd64;

  typedef logic [TILE_W-1:0] tile_t;
  typedef logic [ROUND_W-1:0] round_t;
  typedef logic [DIST_W-1:0] distance_t;
  typedef logic [NODE_ADDR_W-1:0] node_addr_t;
  typedef logic [CODE_W-1:0] code_word_t;

  // Lap of the ring: the bits of a round above its slot
  localparam int unsigned LAP_W = ROUND_W - SLOT_W;
  typedef logic [LAP_W-1:0] lap_t;

  typedef enum logic {
    GRAPH_Z = 1'b0,
    GRAPH_X = 1'b1
  } graph_e;

  typedef enum logic [1:0] {
    BASIS_Z = 2'd0,
    BASIS_X = 2'd1
  } basis_e;

  typedef enum logic [EDGE_IDX_W-1:0] {
    EDGE_TD = 3'd0,
    EDGE_UL = 3'd1,
    EDGE_UR = 3'd2,
    EDGE_DL = 3'd3,
    EDGE_DR = 3'd4,
    EDGE_TU = 3'd5
  } edge_idx_e;

  // Far end of an incident edge
  typedef enum logic [2:0] {
    FAR_NONE = 3'd0,
    FAR_NODE = 3'd1,
    FAR_BOUNDARY_LOW = 3'd2,
    FAR_BOUNDARY_HIGH = 3'd3,
    FAR_TIME_BOUNDARY = 3'd4,
    FAR_OPEN_TOP = 3'd5,
    FAR_SEAM = 3'd6
  } far_kind_e;

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [ROW_W-1:0]   row;
    logic [HCOL_W-1:0]  hcol;
  } node_t;

  typedef enum logic [1:0] {
    SEAM_NONE   = 2'd0,
    SEAM_FIRST  = 2'd1,
    SEAM_MERGED = 2'd2,
    SEAM_SPLIT  = 2'd3
  } seam_phase_e;

  typedef enum logic [1:0] {
    SIDE_WEST  = 2'd0,
    SIDE_EAST  = 2'd1,
    SIDE_NORTH = 2'd2,
    SIDE_SOUTH = 2'd3
  } side_e;

  // Layer tag of one round, indexed by graph where per graph
  typedef struct packed {
    logic reserved;
    logic seam_owner;
    side_e merged_side;
    logic [1:0] seam_slot;
    seam_phase_e seam_phase;
    logic readout;
    logic [NUM_GRAPHS-1:0] top;
    logic [NUM_GRAPHS-1:0] bottom;
    logic [NUM_GRAPHS-1:0] absent;
    logic erased;
  } layer_tag_t;

  // Header word of raw and detector rows
  typedef struct packed {
    logic [ROW_WORDS-1:0] summary;
    layer_tag_t tag;
  } row_header_t;

  // Packet header, bits 63:0 of beat 0
  typedef enum logic [3:0] {
    PKT_SYNDROME = 4'd1,
    PKT_READOUT  = 4'd2
  } packet_kind_e;

  typedef struct packed {
    logic [31:0] reserved_high;
    logic [PKT_ROUND_W-1:0] round;
    logic [6:0] reserved_low;
    logic replay;
    packet_kind_e kind;
    logic [TILE_FIELD_W-1:0] tile;
  } packet_header_t;

  // Replay request word
  typedef struct packed {
    logic [TILE_FIELD_W-1:0] tile;
    logic [3:0] reserved;
    round_t round;
  } replay_req_t;

  // Command word
  typedef enum logic [3:0] {
    OP_ALLOC   = 4'd1,
    OP_MERGE   = 4'd2,
    OP_SPLIT   = 4'd3,
    OP_MEASURE = 4'd4,
    OP_FRAME   = 4'd5,
    OP_FENCE   = 4'd6
  } opcode_e;

  typedef struct packed {
    logic [3:0] opcode;
    logic [CMD_ID_W-1:0] id;
    logic [TILE_FIELD_W-1:0] tile_a;
    logic [TILE_FIELD_W-1:0] tile_b;
    logic [1:0] basis;
    distance_t distance;
    logic [MERGE_LEN_W-1:0] length;
    logic [7:0] reserved;
    round_t round;
  } cmd_word_t;

  // Layout record of a tile, from the layout table to the builder. The shadow record is the
  // active record as the first queued command leaves it; op and round name the command that
  // made the record (the first queued one in a shadow, valid when the queue holds one).
  typedef struct packed {
    logic valid;
    opcode_e op;
    round_t round;
    logic live;
    distance_t distance;
    basis_e basis;
    round_t first_round;
    logic merge_valid;
    logic split_valid;
    tile_t partner;
    logic vertical;
    side_e merged_side;
    logic seam_owner;
    logic [1:0] seam_slot;
    basis_e merge_basis;
    round_t merge_start;
    round_t merge_end;
    basis_e split_basis;
    logic readout_valid;
    basis_e readout_basis;
    round_t readout_round;
  } layout_rec_t;

  // Timed commands queued per tile, and the patches they can open beyond the first
  localparam int unsigned LAYOUT_QUEUE_DEPTH = 4;
  localparam int unsigned LATER_PATCHES = LAYOUT_QUEUE_DEPTH / 2;

  // Live range of a queued patch, from its ALLOC round to its MEASURE round
  typedef struct packed {
    logic   valid;
    round_t alloc_round;
    logic   measure_valid;
    round_t measure_round;
  } link_patch_t;

  // Result word
  typedef enum logic [3:0] {
    RES_OUTCOME = 4'd1,
    RES_FRAME   = 4'd2,
    RES_FENCE   = 4'd3,
    RES_ERROR   = 4'd4
  } result_kind_e;

  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_BAD_OPCODE = 4'd1,
    ERR_BAD_FIELD = 4'd2,
    ERR_BAD_DISTANCE = 4'd3,
    ERR_NOT_ADJACENT = 4'd4,
    ERR_BAD_BASIS = 4'd5,
    ERR_TILE_BUSY = 4'd6,
    ERR_NOT_ALLOCATED = 4'd7,
    ERR_NOT_MERGED = 4'd8,
    ERR_PAST_ROUND = 4'd9,
    ERR_QUEUE_FULL = 4'd10,
    ERR_UNSUPPORTED = 4'd11
  } error_e;

  typedef struct packed {
    logic value;
    logic untrusted;
    logic readout;
    logic [1:0] basis;
    logic [14:0] reserved;
  } outcome_info_t;

  typedef struct packed {
    logic frame_x;
    logic frame_z;
    logic untrusted;
    logic live;
    logic [15:0] reserved;
  } frame_info_t;

  typedef struct packed {
    error_e code;
    logic [15:0] reserved;
  } error_info_t;

  localparam int unsigned RESULT_INFO_W = 20;

  typedef struct packed {
    logic [3:0] kind;
    logic [CMD_ID_W-1:0] id;
    logic [TILE_FIELD_W-1:0] tile_a;
    logic [TILE_FIELD_W-1:0] tile_b;
    logic [RESULT_INFO_W-1:0] info;
    round_t round;
  } result_word_t;

  // Fault log record
  typedef enum logic [3:0] {
    FAULT_NONE = 4'd0,
    FAULT_WINDOW_ABORT = 4'd1,
    FAULT_LOG_UNCORRECTABLE = 4'd2,
    FAULT_RING_UNCORRECTABLE = 4'd3,
    FAULT_ENGINE_UNCORRECTABLE = 4'd4,
    FAULT_SEAM_ABORT = 4'd5,
    FAULT_READOUT_ERASED = 4'd6,
    FAULT_SPLIT_ERASED = 4'd7,
    FAULT_ALLOC_ERASED = 4'd8
  } fault_kind_e;

  typedef struct packed {
    logic [3:0] kind;
    logic [TILE_FIELD_W-1:0] tile;
    round_t round;
  } fault_record_t;

  // Decode job from the scheduler to a tile decoder
  typedef struct packed {
    tile_t tile;
    round_t first_round;
    logic [LAYER_COUNT_W-1:0] num_layers;
    logic [LAYER_COUNT_W-1:0] commit_layers;
    distance_t distance;
    logic final_window;
    logic clear_carry;
  } dec_job_t;

  // Rebuild of a tile window's detector rows from the raw ring, from the scheduler to the builder
  typedef struct packed {
    round_t first_round;
    logic [LAYER_COUNT_W-1:0] num_layers;
    distance_t distance;
    logic patch_first;
  } rebuild_req_t;

  // Detector row read from a decoder to the window store
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROW_WORD_W-1:0] word;
  } row_req_t;

  // Read of the seam owner's word 15 by the partner tile's decoder
  typedef struct packed {
    tile_t tile;
    logic [SLOT_W-1:0] slot;
  } peer_req_t;

  typedef struct packed {
    logic uncorrectable;
    logic [WORD_W-1:0] data;
  } row_rsp_t;

  typedef enum logic [1:0] {
    DEC_OK = 2'd0,
    DEC_TABLE_UNCORRECTABLE = 2'd1,
    DEC_ROW_UNCORRECTABLE = 2'd2,
    DEC_ABORTED = 2'd3
  } dec_status_e;

  typedef struct packed {
    dec_status_e status;
    logic [CYCLE_W-1:0] cycles_z;
    logic [CYCLE_W-1:0] cycles_x;
  } dec_done_t;

  // Commit record of one window; the late cut parity and the facing parity
  // belong to a commit region that holds a merge start S at segment_layer
  typedef struct packed {
    tile_t tile;
    round_t first_round;
    logic [LAYER_COUNT_W-1:0] commit_layers;
    logic final_window;
    logic [NUM_GRAPHS-1:0] cut_parity;
    logic segment_valid;
    logic [LAYER_W-1:0] segment_layer;
    logic [NUM_GRAPHS-1:0] cut_parity_late;
    logic facing_parity;
    logic [NUM_GRAPHS-1:0] offset_parity;
    logic [NUM_GRAPHS-1:0] cut_high;
    logic [NUM_GRAPHS-1:0] cut_high_late;
  } commit_rec_t;

  // Seam store word: artificial defects of one merged round
  localparam int unsigned SEAM_STORE_WORDS = NUM_MERGE_SLOTS * RING_SLOTS;
  localparam int unsigned SEAM_STORE_ADDR_W = 8;
  localparam int unsigned SEAM_DEFECT_W = 26;
  localparam int unsigned SEAM_FIELD_MEASURED = 0;
  localparam int unsigned SEAM_FIELD_FACING_LOW = 14;
  localparam int unsigned SEAM_FIELD_FACING_HIGH = 20;
  localparam int unsigned FACING_NODES = MAX_HCOLS;

  // Detector row word 15 of a merged round
  localparam int unsigned SEAM_ROW_DET = 0;
  localparam int unsigned SEAM_ROW_ERASURE = 14;
  localparam int unsigned SEAM_ROW_EDGE_ERASURE = 27;

  // Crossings of one merged round, XORed into the seam store by a tile decoder
  typedef struct packed {
    logic [1:0] merge_slot;
    logic [SLOT_W-1:0] round_slot;
    logic [SEAM_DEFECT_W-1:0] defects;
  } seam_xor_t;

  // Carry bits of a seam window, one per node {row k, h 0} of each seam graph
  typedef logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0] seam_carry_t;

  // Seam window job from the scheduler to a seam decoder; window.tile is the seam owner, and
  // carry is the carry row of the merge's last window, which the row reader applies to layer 0
  typedef struct packed {
    dec_job_t window;
    seam_carry_t carry;
    tile_t partner;
    logic vertical;
    logic [1:0] merge_slot;
    round_t merge_start;
  } seam_job_t;

  // Sources of the uncorrectable words that a seam decoder read in its last window
  typedef struct packed {
    logic store;
    logic partner;
    logic owner;
  } seam_row_error_t;

  // Read of a seam decoder: a tile bank row word, or a seam store word
  typedef struct packed {
    logic seam_store;
    tile_t tile;
    logic [1:0] merge_slot;
    logic [SLOT_W-1:0] slot;
    logic [ROW_WORD_W-1:0] word;
  } seam_req_t;

  // Result of one seam window, from the scheduler to the frame unit; closure holds the closure
  // flip parities of the chain nodes with even k' in bit 0 and odd k' in bit 1
  typedef struct packed {
    tile_t owner;
    tile_t partner;
    logic vertical;
    round_t merge_start;
    logic final_window;
    logic aborted;
    logic outcome_cut;
    logic byproduct;
    logic [1:0] closure;
  } seam_result_t;

  // Committed correction, one flipped edge
  typedef struct packed {
    graph_e graph;
    node_addr_t node;
    edge_idx_e edge_idx;
  } correction_t;

  // Built round, from the builder to the scheduler, one per round of a live tile
  typedef struct packed {
    round_t round;
    layer_tag_t tag;
    logic patch_start;
    distance_t distance;
  } built_round_t;

  // Raw parity events, from the builder to the frame unit
  typedef enum logic [1:0] {
    RAW_ALLOC      = 2'd0,
    RAW_READOUT    = 2'd1,
    RAW_SEAM_START = 2'd2,
    RAW_SEAM_SPLIT = 2'd3
  } raw_event_e;

  // A split event also carries the seam readout parities of the chain nodes in closure: readouts
  // 0 to d - 2 in bit 0, 1 to d - 1 in bit 1
  typedef struct packed {
    tile_t tile;
    round_t round;
    raw_event_e kind;
    basis_e basis;
    logic erased;
    logic [NUM_GRAPHS-1:0] parity;
    logic [1:0] closure;
  } raw_event_t;

  // Window that ended without a commit record, from the scheduler to the frame unit
  typedef struct packed {
    tile_t  tile;
    round_t first_round;
    round_t last_round;
    logic   final_window;
  } window_end_t;

  // Fault sources of the health unit
  localparam int unsigned FAULT_SOURCE_SCHED = 0;
  localparam int unsigned FAULT_SOURCE_BUILD = 1;
  localparam int unsigned FAULT_SOURCE_FRAME = 2;
  localparam int unsigned FAULT_SOURCE_SEAM = 3;
  localparam int unsigned NUM_FAULT_SOURCES = 4;

  // Late flags of the health unit, tile windows then seam windows
  localparam int unsigned NUM_LATE_SOURCES = 16;

  // Result FIFO
  localparam int unsigned RESULT_SLOTS = 32;
  localparam int unsigned RESULT_INDEX_W = 5;

  // Node table word of the union-find engine
  localparam int unsigned GROWTH_W = 2;
  localparam logic [GROWTH_W-1:0] GROWTH_FULL = 2'd2;
  localparam logic [EDGE_IDX_W-1:0] PARENT_EDGE_NONE = 3'd7;

  typedef struct packed {
    logic visited;
    logic [EDGE_IDX_W-1:0] parent_edge;
    logic [NODE_EDGES-1:0][GROWTH_W-1:0] growth;
    logic boundary;
    logic parity;
    logic defect;
    logic is_root;
    logic [NODE_ADDR_W-1:0] link;
  } node_word_t;

  // Carry row, one bit per node of a layer
  typedef logic [NUM_GRAPHS-1:0][MAX_ROWS-1:0][DET_STRIDE-1:0] carry_row_t;

  // CSR map, byte addresses
  localparam logic [CSR_ADDR_W-1:0] CSR_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] CSR_CONFIG = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] CSR_CTRL = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_STATUS = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] CSR_ROUND_PERIOD = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] CSR_CURRENT_ROUND = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] CSR_CMD_LEAD = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] CSR_LINK_TIMING = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] CSR_DEADLINES = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] CSR_SCRUB_INTERVAL = 12'h024;
  localparam logic [CSR_ADDR_W-1:0] CSR_COUNTER_CLEAR = 12'h03C;
  localparam logic [CSR_ADDR_W-1:0] CSR_COUNTER_BASE = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] CSR_FAULT_STATUS = 12'h080;
  localparam logic [CSR_ADDR_W-1:0] CSR_FAULT_DATA = 12'h084;
  localparam logic [CSR_ADDR_W-1:0] CSR_UNTRUSTED = 12'h088;
  localparam logic [CSR_ADDR_W-1:0] CSR_ENGINE_CYCLES_MAX = 12'h08C;
  localparam logic [CSR_DATA_W-1:0] CSR_ID_VALUE = 32'h5053_4351;

  // Counter indices, each at CSR_COUNTER_BASE + 4 * index
  typedef enum logic [3:0] {
    CNT_PKT_GOOD = 4'd0,
    CNT_PKT_CRC = 4'd1,
    CNT_PKT_STRAY = 4'd2,
    CNT_PKT_DUPLICATE = 4'd3,
    CNT_PKT_LATE = 4'd4,
    CNT_REPLAY_REQUEST = 4'd5,
    CNT_REPLAY_DROP = 4'd6,
    CNT_ROUND_ERASED = 4'd7,
    CNT_ECC_CORRECTED = 4'd8,
    CNT_ECC_UNCORRECTABLE = 4'd9,
    CNT_WINDOW_DONE = 4'd10,
    CNT_WINDOW_LATE = 4'd11,
    CNT_WINDOW_ABORT = 4'd12,
    CNT_CMD_ACCEPT = 4'd13,
    CNT_CMD_REJECT = 4'd14,
    CNT_WINDOW_RESTART = 4'd15
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 16;

  // Bank address of a row word: {ring, slot, word}
  localparam logic RING_RAW = 1'b0;
  localparam logic RING_DET = 1'b1;

  function automatic logic [BANK_ADDR_W-1:0] bank_addr(logic ring, logic [SLOT_W-1:0] slot,
                                                       logic [ROW_WORD_W-1:0] word);
    return {ring, slot, word};
  endfunction

  // Round difference a - b modulo 2^24, by carry select over segments of 8 bits. Each segment
  // subtracts with and without a borrow in, and the borrows only choose between them. Synthesis
  // builds a plain subtraction as one ripple chain of 24 cells, which misses the clock where the
  // link receiver compares a port or a widely fanned-out register with a round.
  localparam int unsigned ROUND_SEG_W = 8;

  function automatic round_t round_diff(round_t a, round_t b);
    round_t difference;
    logic   borrow;
    borrow = 1'b0;
    for (int s = 0; s < ROUND_W / ROUND_SEG_W; s++) begin
      logic [ROUND_SEG_W:0] plain;
      logic [ROUND_SEG_W:0] lent;
      plain = {1'b0, a[s*ROUND_SEG_W+:ROUND_SEG_W]} + {1'b0, ~b[s*ROUND_SEG_W+:ROUND_SEG_W]} +
          (ROUND_SEG_W + 1)'(1);
      lent = {1'b0, a[s*ROUND_SEG_W+:ROUND_SEG_W]} + {1'b0, ~b[s*ROUND_SEG_W+:ROUND_SEG_W]};
      difference[s*ROUND_SEG_W+:ROUND_SEG_W] = borrow ? lent[ROUND_SEG_W-1:0] :
          plain[ROUND_SEG_W-1:0];
      borrow = borrow ? !lent[ROUND_SEG_W] : !plain[ROUND_SEG_W];
    end
    return difference;
  endfunction

  // Test whether round a has been reached by round b, modulo 2^24
  function automatic logic round_reached_by(round_t a, round_t b);
    round_t distance;
    distance = b - a;
    return !distance[ROUND_W-1];
  endfunction

  // Tell whether a tile of a grid of the given width lies at an odd row + column. Every pair of
  // neighbours holds one such tile and a tile is in one merge at a time, so merges that share a
  // round never share the slot of their odd tile, and a tile's next merge may start at E + 1.
  function automatic logic odd_tile(int unsigned cols, int unsigned tile);
    return (((tile / cols) + (tile % cols)) & 1) == 1;
  endfunction

  // Number the tiles of odd row + column in tile order as merge slots
  function automatic logic [1:0] odd_tile_slot(int unsigned cols, int unsigned tile);
    int unsigned slot;
    slot = 0;
    for (int unsigned t = 0; t < tile; t++) begin
      if (odd_tile(cols, t)) begin
        slot++;
      end
    end
    return 2'(slot);
  endfunction

  // Give the merge slot of two neighbouring tiles
  function automatic logic [1:0] pair_merge_slot(int unsigned cols, int unsigned tile_a,
                                                 int unsigned tile_b);
    return odd_tile_slot(cols, odd_tile(cols, tile_a) ? tile_a : tile_b);
  endfunction

endpackage
