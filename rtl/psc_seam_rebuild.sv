// Seam window rebuild requests

module psc_seam_rebuild
  import psc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned EntryW  = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tiles and window of each seam job queue entry, and entries that change now
    input tile_t        [ENTRIES-1:0] seam_rebuild_owner_i,
    input tile_t        [ENTRIES-1:0] seam_rebuild_partner_i,
    input rebuild_req_t [ENTRIES-1:0] seam_rebuild_window_i,
    input logic         [ENTRIES-1:0] seam_rebuild_change_i,

    // Window restarted after an uncorrectable tile word, and the sides that it read it from
    input logic              seam_rebuild_start_i,
    input logic [EntryW-1:0] seam_rebuild_entry_i,
    input logic [       1:0] seam_rebuild_sides_i,

    // Rebuild port of each tile
    output logic         [NUM_TILES-1:0] seam_arb_rebuild_valid_o,
    output rebuild_req_t [NUM_TILES-1:0] seam_arb_rebuild_o,
    input  logic         [NUM_TILES-1:0] arb_seam_rebuild_grant_i,
    input  logic         [NUM_TILES-1:0] arb_seam_rebuilt_valid_i,
    input  logic         [NUM_TILES-1:0] build_seam_rebuilt_failed_i,

    // Entries that wait for a rebuild or for a grant, and entries whose rebuild failed
    output logic [ENTRIES-1:0] rebuild_seam_busy_o,
    output logic [ENTRIES-1:0] rebuild_seam_ungranted_o,
    output logic [ENTRIES-1:0] rebuild_seam_failed_o
);

  typedef logic [EntryW-1:0] entry_t;

  // Tiles to rebuild and rebuilds granted, per entry and side: owner, partner
  logic [ENTRIES-1:0][1:0] need_q;
  logic [ENTRIES-1:0][1:0] flight_q;
  logic [ENTRIES-1:0] failed_q;

  // Pick per tile the lowest entry that needs that tile's rows rebuilt
  logic [NUM_TILES-1:0] request_valid;
  entry_t [NUM_TILES-1:0] request_entry;
  logic [NUM_TILES-1:0] request_side;
  entry_t [NUM_TILES-1:0] flight_entry_of_tile_q;
  logic [NUM_TILES-1:0] flight_side_of_tile_q;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      request_valid[t] = 1'b0;
      request_entry[t] = '0;
      request_side[t]  = 1'b0;
      for (int i = ENTRIES - 1; i >= 0; i--) begin
        if (need_q[i][0] && (seam_rebuild_owner_i[i] == tile_t'(t))) begin
          request_valid[t] = 1'b1;
          request_entry[t] = entry_t'(i);
          request_side[t]  = 1'b0;
        end else if (need_q[i][1] && (seam_rebuild_partner_i[i] == tile_t'(t))) begin
          request_valid[t] = 1'b1;
          request_entry[t] = entry_t'(i);
          request_side[t]  = 1'b1;
        end
      end
      seam_arb_rebuild_o[t] = seam_rebuild_window_i[request_entry[t]];
    end
  end

  assign seam_arb_rebuild_valid_o = request_valid;

  // Remember which entry each tile's rebuild serves
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NUM_TILES; t++) begin
      if (arb_seam_rebuild_grant_i[t]) begin
        flight_entry_of_tile_q[t] <= request_entry[t];
        flight_side_of_tile_q[t]  <= request_side[t];
      end
    end
  end

  // Ask for the rows of each tile that a restarted window read uncorrectable, and wait for them.
  // A window that changes drops its rebuilds; an answer that arrives later is ignored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q   <= '0;
      flight_q <= '0;
      failed_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (seam_rebuild_change_i[i]) begin
          need_q[i]   <= '0;
          flight_q[i] <= '0;
          failed_q[i] <= 1'b0;
        end else if (seam_rebuild_start_i && (seam_rebuild_entry_i == entry_t'(i))) begin
          need_q[i] <= seam_rebuild_sides_i;
        end else begin
          for (int t = 0; t < NUM_TILES; t++) begin
            if (arb_seam_rebuild_grant_i[t] && (request_entry[t] == entry_t'(i))) begin
              need_q[i][request_side[t]]   <= 1'b0;
              flight_q[i][request_side[t]] <= 1'b1;
            end
            if (arb_seam_rebuilt_valid_i[t] && (flight_entry_of_tile_q[t] == entry_t'(i)) &&
                flight_q[i][flight_side_of_tile_q[t]]) begin
              flight_q[i][flight_side_of_tile_q[t]] <= 1'b0;
              if (build_seam_rebuilt_failed_i[t]) begin
                failed_q[i] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      rebuild_seam_busy_o[i] = (need_q[i] != '0) || (flight_q[i] != '0);
      rebuild_seam_ungranted_o[i] = (need_q[i] != '0);
    end
  end

  assign rebuild_seam_failed_o = failed_q;

endmodule
