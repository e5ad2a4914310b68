// Commit region lookup

module psc_sched_cover
  import psc_pkg::*;
#(
    parameter int unsigned SLOTS = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Round whose covering window is asked for
    input round_t seam_cover_round_i,

    // Windows of the queue, kept after they leave it until their slot is written again
    input logic   [SLOTS-1:0]                    tile_cover_known_i,
    input logic   [SLOTS-1:0]                    tile_cover_write_i,
    input round_t [SLOTS-1:0]                    tile_cover_first_i,
    input logic   [SLOTS-1:0][LAYER_COUNT_W-1:0] tile_cover_commit_i,
    input round_t [SLOTS-1:0]                    tile_cover_last_i,

    // Last layer of the window whose commit region holds the round, two cycles later
    output logic               cover_seam_found_o,
    output round_t             cover_seam_last_o,
    output logic   [SLOTS-1:0] cover_seam_match_o
);

  // Compare the round with every commit region
  logic [SLOTS-1:0] match;
  logic [SLOTS-1:0] match_q;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      round_t offset;
      offset   = seam_cover_round_i - tile_cover_first_i[i];
      match[i] = tile_cover_known_i[i] && (offset < round_t'(tile_cover_commit_i[i]));
    end
  end

  // Drop a slot that is written now, because its window changes in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= match & ~tile_cover_write_i;
    end
  end

  // Select the matching slot; commit regions of one tile never overlap
  round_t select_last;

  always_comb begin
    select_last = '0;
    for (int i = 0; i < SLOTS; i++) begin
      select_last = select_last | (match_q[i] ? tile_cover_last_i[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_seam_found_o <= 1'b0;
      cover_seam_last_o  <= '0;
    end else begin
      cover_seam_found_o <= |match_q;
      cover_seam_last_o  <= select_last;
    end
  end

  assign cover_seam_match_o = match_q;

endmodule
