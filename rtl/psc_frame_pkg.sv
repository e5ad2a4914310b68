// Frame unit types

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

  // Commit records of a tile's next patch that finish before its ALLOC takes effect. They are
  // folded into one set of parities, because the frame and offset updates are linear and any
  // number of windows can finish while the first rounds of the patch are erased
  typedef struct packed {
    logic valid;
    logic untrusted;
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
