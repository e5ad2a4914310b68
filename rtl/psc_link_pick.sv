// First set bit of a tile-by-slot mask

module psc_link_pick #(
    parameter  int unsigned ROWS   = 8,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned GROUPS = 8,
    localparam int unsigned GroupW = WIDTH / GROUPS
) (
    input logic clk_i,
    input logic rst_ni,

    // Mask of this cycle and of the next
    input logic [ROWS-1:0][WIDTH-1:0] mask_q_i,
    input logic [ROWS-1:0][WIDTH-1:0] mask_d_i,

    // Lowest set bit of the lowest row, one-hot
    output logic                       found_o,
    output logic [ROWS-1:0][WIDTH-1:0] pick_o
);

  // Each row is searched in groups, and whether a group holds a set bit is registered from the
  // next mask. Every priority chain is then at most one group or one row of groups long, because
  // synthesis turns a find-first over a whole row into a chain of its length to save area.
  logic [ROWS-1:0][GROUPS-1:0] group_any_q;
  logic [ROWS-1:0][GROUPS-1:0] group_any_d;
  logic [ROWS-1:0] row_first;
  logic [ROWS-1:0][GROUPS-1:0] group_first;
  logic [ROWS-1:0][GROUPS-1:0][GroupW-1:0] bit_first;

  // Register the groups that hold a set bit
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_d[r][g] = |mask_d_i[r][g*GroupW+:GroupW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q <= '0;
    end else begin
      group_any_q <= group_any_d;
    end
  end

  // Find the lowest row, its lowest group and the lowest bit of every group. The lowest set bit
  // of x is x & ~(x - 1).
  always_comb begin
    logic [ROWS-1:0] row_any;
    for (int r = 0; r < ROWS; r++) begin
      logic [GROUPS-1:0] groups;
      row_any[r] = |group_any_q[r];
      groups = group_any_q[r];
      group_first[r] = groups & ~(groups - GROUPS'(1));
      for (int g = 0; g < GROUPS; g++) begin
        logic [GroupW-1:0] bits;
        bits = mask_q_i[r][g*GroupW+:GroupW];
        bit_first[r][g] = bits & ~(bits - GroupW'(1));
      end
    end
    row_first = row_any & ~(row_any - ROWS'(1));
  end

  // Keep the lowest bit of the lowest group of the lowest row
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        pick_o[r][g*GroupW+:GroupW] = (row_first[r] && group_first[r][g]) ? bit_first[r][g] : '0;
      end
    end
  end

  assign found_o = |group_any_q;

endmodule
