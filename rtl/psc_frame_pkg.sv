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

  // Parked ALLOC or READOUT event of a tile. A tile's final window ends by its hard deadline, and
  // until then the builder builds at most HARD + AHEAD_ROUNDS + 1 later rounds of the tile, at
  // most 32 under the ring rule, with one such event a round at most
  localparam int unsigned FRAME_PARK_DEPTH = 32;

  typedef struct packed {
    logic alloc;
    round_t round;
    basis_e basis;
    logic erased;
    logic [NUM_GRAPHS-1:0] parity;
  } frame_park_t;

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
