// Frame unit types

// Hold queue depth, which the formal build overrides
`ifndef PSC_FRAME_HOLD_DEPTH
`define PSC_FRAME_HOLD_DEPTH 32
`endif

package psc_frame_pkg;
  import psc_pkg::*;

  // Allocation that takes effect on a tile
  typedef struct packed {
    round_t round;
    basis_e basis;
    logic erased;
    logic [NUM_GRAPHS-1:0] parity;
  } frame_alloc_t;

  // Parked ALLOC or READOUT event of a tile. While the tile's oldest unformed patch waits for
  // windows that hold raw-ring slots from its readout round M or before, the ring keeps the
  // builder at or before M + 62, and a tile sends one such event a round at most
  localparam int unsigned FRAME_PARK_DEPTH = 64;

  typedef struct packed {
    logic alloc;
    round_t round;
    basis_e basis;
    logic erased;
    logic [NUM_GRAPHS-1:0] parity;
  } frame_park_t;

  // Parked entries keep the low round bits, which the queue extends against its newest round
  localparam int unsigned FRAME_PARK_ROUND_W = 8;

  typedef logic [FRAME_PARK_ROUND_W-1:0] park_round_t;

  typedef struct packed {
    logic alloc;
    park_round_t round;
    basis_e basis;
    logic erased;
    logic [NUM_GRAPHS-1:0] parity;
  } frame_park_entry_t;

  // Commit records and window ends of the patches after a tile's live one, held in window order
  // until their patch starts. Only a record that holds a merge start or ends a patch takes an
  // entry, with the parities of the plain windows before it folded in. While the oldest
  // unformed patch waits, the builder stays at or before its readout round M + 62, and a patch
  // or a merge takes at least two rounds, so 31 entries at most are ever held
  localparam int unsigned FRAME_HOLD_DEPTH = `PSC_FRAME_HOLD_DEPTH;

  // Held record with the untrusted flag of the aborted windows folded into it
  typedef struct packed {
    logic untrusted;
    commit_rec_t record;
  } frame_held_t;

  // Held entries keep the low round bits, which the queue extends against its newest round.
  // The last round and the merge start round are added when the entry is written, each with
  // the carry out of its low bits, so a drain only selects them. The last round is counted from
  // the round before the first, so that its carry is 0 or 1 for any layer count
  typedef struct packed {
    logic untrusted;
    park_round_t first_round;
    park_round_t last_round;
    logic last_carry;
    logic final_window;
    logic [NUM_GRAPHS-1:0] cut_parity;
    logic segment_valid;
    park_round_t segment_round;
    logic segment_carry;
    logic [NUM_GRAPHS-1:0] cut_parity_late;
    logic facing_parity;
    logic [NUM_GRAPHS-1:0] offset_parity;
    logic [NUM_GRAPHS-1:0] cut_high;
    logic [NUM_GRAPHS-1:0] cut_high_late;
  } frame_hold_entry_t;

  // Plain windows and aborted ones behind the newest held entry, folded into one set of
  // parities, because the frame and offset updates are linear and any number of windows can
  // finish while the first rounds of a patch are erased. The newest window names the rounds
  typedef struct packed {
    logic valid;
    logic untrusted;
    round_t first_round;
    logic [LAYER_COUNT_W-1:0] commit_layers;
    round_t last_round;
    logic [NUM_GRAPHS-1:0] cut;
    logic [NUM_GRAPHS-1:0] cut_high;
    logic [NUM_GRAPHS-1:0] offset;
  } frame_hold_t;

  // Readout event held for the tile's next outcome
  typedef struct packed {
    logic   valid;
    logic   parity;
    logic   erased;
    round_t round;
  } frame_readout_t;

  // Byproduct and closure fold of the merge unit
  typedef struct packed {
    logic  valid;
    tile_t owner;
    tile_t partner;
    logic  vertical;
    logic  value;
    logic  owner_closure;
    logic  partner_closure;
  } frame_fold_t;

endpackage
