// Peeling queue entries

package psc_peel_pkg;
  import psc_pkg::*;

  localparam int unsigned QUEUE_DEPTH = NODE_COUNT;
  localparam int unsigned QUEUE_ADDR_W = NODE_ADDR_W;

  // Row, column and parent edge share one mixed-radix field: at d = 13 the 14 x 6 x 6 values fit
  // 9 bits where the three fields take 10
  localparam int unsigned PLACE_COUNT = MAX_ROWS * MAX_HCOLS * NODE_EDGES;
  localparam int unsigned PLACE_W = $clog2(PLACE_COUNT);
  localparam int unsigned PLACE_SLOTS = 1 << PLACE_W;

  // Entry as the peeling stages see it
  typedef struct packed {
    logic parity;
    node_t node;
    logic [EDGE_IDX_W-1:0] parent_edge;
    logic [NODE_EDGES-1:0] full;
    logic [QUEUE_ADDR_W-1:0] parent_index;
  } peel_entry_t;

  // Entry as stored, the data word of the SECDED code. The defect and the toggles a node receives
  // only ever count as their XOR, so one parity bit holds both. The growth of the parent edge is
  // full by construction and is not stored; the root's growth bits stay in a register.
  typedef struct packed {
    logic parity;
    logic [LAYER_W-1:0] layer;
    logic [PLACE_W-1:0] place;
    logic [NODE_EDGES-2:0] full;
    logic [QUEUE_ADDR_W-1:0] parent_index;
  } queue_entry_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [HCOL_W-1:0] hcol;
    logic [EDGE_IDX_W-1:0] parent_edge;
  } place_t;

  // Row, column and parent edge of each place value
  function automatic place_t [PLACE_SLOTS-1:0] place_table();
    place_t [PLACE_SLOTS-1:0] table_value;
    int unsigned place;
    table_value = '0;
    place = 0;
    for (int unsigned row = 0; row < MAX_ROWS; row++) begin
      for (int unsigned hcol = 0; hcol < MAX_HCOLS; hcol++) begin
        for (int unsigned edge_idx = 0; edge_idx < NODE_EDGES; edge_idx++) begin
          table_value[place] = '{
              row: ROW_W'(row),
              hcol: HCOL_W'(hcol),
              parent_edge: EDGE_IDX_W'(edge_idx)
          };
          place++;
        end
      end
    end
    return table_value;
  endfunction

  localparam place_t [PLACE_SLOTS-1:0] PLACE_TABLE = place_table();

  function automatic queue_entry_t pack_entry(peel_entry_t entry);
    queue_entry_t packed_entry;
    logic [EDGE_IDX_W-1:0] parent_edge;
    logic [NODE_EDGES-2:0] below;

    // Take edge 0 for the root, whose parent edge may be none
    parent_edge = (entry.parent_edge < EDGE_IDX_W'(NODE_EDGES)) ? entry.parent_edge : '0;
    packed_entry.parity = entry.parity;
    packed_entry.layer = entry.node.layer;
    packed_entry.place = PLACE_W'(entry.node.row) * PLACE_W'(MAX_HCOLS * NODE_EDGES)
        + PLACE_W'(entry.node.hcol) * PLACE_W'(NODE_EDGES) + PLACE_W'(parent_edge);

    // Drop the parent edge's growth bit
    for (int unsigned i = 0; i < NODE_EDGES - 1; i++) begin
      below[i] = EDGE_IDX_W'(i) < parent_edge;
    end
    packed_entry.full = (below & entry.full[NODE_EDGES-2:0]) | (~below & entry.full[NODE_EDGES-1:1]);
    packed_entry.parent_index = entry.parent_index;
    return packed_entry;
  endfunction

  function automatic peel_entry_t unpack_entry(queue_entry_t packed_entry);
    peel_entry_t entry;
    place_t place;
    logic [NODE_EDGES-1:0] below;
    logic [NODE_EDGES-1:0] above;
    place = PLACE_TABLE[packed_entry.place];
    entry.parity = packed_entry.parity;
    entry.node = '{layer: packed_entry.layer, row: place.row, hcol: place.hcol};
    entry.parent_edge = place.parent_edge;

    // Put back the parent edge's growth bit as empty
    for (int unsigned i = 0; i < NODE_EDGES; i++) begin
      below[i] = EDGE_IDX_W'(i) < place.parent_edge;
      above[i] = EDGE_IDX_W'(i) > place.parent_edge;
    end
    entry.full = (below & {1'b0, packed_entry.full}) | (above & {packed_entry.full, 1'b0});
    entry.parent_index = packed_entry.parent_index;
    return entry;
  endfunction

endpackage
