// Union-find engine definitions

package psc_uf_pkg;

  import psc_pkg::*;

  // Node word that no decode has written: a singleton root of size one
  localparam node_word_t CLEAN_WORD = '{
      visited: 1'b0,
      parent_edge: PARENT_EDGE_NONE,
      growth: '0,
      boundary: 1'b0,
      parity: 1'b0,
      defect: 1'b0,
      is_root: 1'b1,
      link: NODE_ADDR_W'(1)
  };

  // Work queue
  localparam int unsigned QUEUE_WORDS = NODE_COUNT / 2;
  localparam int unsigned QUEUE_ADDR_W = NODE_ADDR_W - 1;
  localparam int unsigned QUEUE_PUSH_DEPTH = 8;
  localparam int unsigned QUEUE_POP_DEPTH = 4;
  localparam int unsigned QUEUE_SPACE_W = 4;

  // Touched list and fused-edge buffer
  // A table of fewer than 630 nodes lists half of them
  localparam int unsigned TOUCHED_DEPTH = (NODE_COUNT / 2 > 315) ? 315 : NODE_COUNT / 2;
  localparam int unsigned TOUCHED_ADDR_W = $clog2(TOUCHED_DEPTH);
  // Two addresses to a RAM word, under one SECDED code
  localparam int unsigned TOUCHED_ENTRY_W = NODE_ADDR_W;
  localparam int unsigned TOUCHED_DATA_W = 2 * TOUCHED_ENTRY_W;
  localparam int unsigned TOUCHED_CHECK_W = psc_secded_pkg::hamming_width(TOUCHED_DATA_W) + 1;
  localparam int unsigned TOUCHED_CODE_W = TOUCHED_DATA_W + TOUCHED_CHECK_W;
  localparam int unsigned TOUCHED_WORDS = (TOUCHED_DEPTH + 1) / 2;
  localparam int unsigned TOUCHED_WORD_ADDR_W = (TOUCHED_WORDS > 1) ? $clog2(TOUCHED_WORDS) : 1;
  localparam int unsigned FUSED_DEPTH = 8;
  localparam int unsigned FUSED_SPACE_W = 4;

  // Detector words kept per graph: four per layer
  localparam int unsigned DET_INDEX_W = LAYER_W + 2;
  localparam int unsigned DET_ENTRIES = MAX_LAYERS * DET_WORDS;
  localparam int unsigned DET_CODE_W = psc_secded_pkg::CODE_W;

  // Find hops and outstanding row reads
  localparam int unsigned HOPS_W = 4;
  localparam int unsigned ROW_OUTSTANDING = 8;

  // Words written in free table cycles: corrected words and path compression
  localparam int unsigned SIDE_DEPTH = 4;

  // Idle cycles between scrub reads of a node table: a table of 4,096 words is walked in 262,144
  // idle cycles
  localparam int unsigned TABLE_SCRUB_INTERVAL = 64;
  localparam int unsigned TABLE_SCRUB_W = $clog2(TABLE_SCRUB_INTERVAL);

  // ECC event sources of a tile decoder, one bit per graph each: node table, list queue, parked
  // queue, detector words, touched list and peeling unit
  localparam int unsigned ECC_SOURCE_TABLE = 0;
  localparam int unsigned ECC_SOURCE_LIST = NUM_GRAPHS;
  localparam int unsigned ECC_SOURCE_PARKED = 2 * NUM_GRAPHS;
  localparam int unsigned ECC_SOURCE_DEFECTS = 3 * NUM_GRAPHS;
  localparam int unsigned ECC_SOURCE_TOUCHED = 4 * NUM_GRAPHS;
  localparam int unsigned ECC_SOURCE_PEEL = 5 * NUM_GRAPHS;
  localparam int unsigned GRAPH_ECC_SOURCES = 5;
  localparam int unsigned ENGINE_ECC_SOURCES = GRAPH_ECC_SOURCES * NUM_GRAPHS;
  localparam int unsigned DEC_ECC_SOURCES = 6 * NUM_GRAPHS;

  // Phases of the control of one graph
  typedef enum logic [3:0] {
    PH_SWEEP = 4'd0,
    PH_IDLE = 4'd1,
    PH_WAIT_ROWS = 4'd2,
    PH_DEFECTS = 4'd3,
    PH_SCAN = 4'd4,
    PH_SETTLE = 4'd5,
    PH_PASS_A = 4'd6,
    PH_PASS_B = 4'd7,
    PH_PEEL = 4'd8,
    PH_CLEAR = 4'd9,
    PH_STOPPED = 4'd10
  } phase_e;

  // Longest parent chain that union by size allows, one step per doubling of the table
  localparam int unsigned MAX_CHAIN = NODE_ADDR_W;

  typedef struct packed {
    logic odd;
    node_addr_t node;
  } queue_entry_t;

  // Operation kinds of the table pipeline
  typedef enum logic [3:0] {
    UOP_NOP = 4'd0,
    UOP_FIND_CLASSIFY = 4'd1,
    UOP_FIND_UNION = 4'd2,
    UOP_DEFECT = 4'd3,
    UOP_SET_FULL = 4'd4,
    UOP_GROW_OWN = 4'd5,
    UOP_GROW_FAR = 4'd6,
    UOP_LINK_CHILD = 4'd7,
    UOP_LINK_PARENT = 4'd8,
    UOP_ATTACH = 4'd9
  } uf_op_e;

  // One table operation: read a word, change it, write it back
  typedef struct packed {
    uf_op_e kind;
    node_addr_t addr;
    node_addr_t node;
    logic [NODE_EDGES-1:0] mask;
    logic [NODE_EDGES-1:0] boundary;
    node_addr_t [NODE_EDGES-1:0] far_nodes;
    logic [EDGE_IDX_W-1:0] edge_idx;
    logic first;
    logic last;
    logic side;
    logic slot;
    logic [HOPS_W-1:0] hops;
    logic fresh;
    node_addr_t value;
    logic child_parity;
    logic child_boundary;
    logic push;
  } uf_op_t;

  // Edges of one node that became fully grown in one operation
  typedef struct packed {
    node_addr_t node;
    logic [NODE_EDGES-1:0] mask;
    logic [NODE_EDGES-1:0] boundary;
    node_addr_t [NODE_EDGES-1:0] far_nodes;
  } fused_t;

  // Result of a union find
  typedef struct packed {
    logic side;
    logic slot;
    node_addr_t root;
    node_addr_t start;
    node_word_t word;
    logic [HOPS_W-1:0] hops;
    logic fresh;
  } found_t;

  // A singleton that no growth has reached yet
  function automatic logic is_fresh(input logic is_root, input node_addr_t link, input logic defect,
                                    input logic boundary);
    return is_root && (link == NODE_ADDR_W'(1)) && !defect && !boundary;
  endfunction

  // Operations that may push a queue entry or a fused record
  function automatic logic may_push(input uf_op_e kind, input logic push);
    return push || (kind == UOP_FIND_CLASSIFY) || (kind == UOP_DEFECT);
  endfunction

  function automatic logic may_fuse(input uf_op_e kind);
    return (kind == UOP_GROW_OWN) || (kind == UOP_GROW_FAR) || (kind == UOP_SET_FULL);
  endfunction

  // Cluster that still grows
  function automatic logic is_odd(input logic parity, input logic boundary);
    return parity && !boundary;
  endfunction

endpackage
