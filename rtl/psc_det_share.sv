// Shared builder port

module psc_det_share #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned DATA_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane requests
    input  logic [NUM_LANES-1:0]             lane_share_valid_i,
    input  logic [NUM_LANES-1:0][DATA_W-1:0] lane_share_data_i,
    output logic [NUM_LANES-1:0]             share_lane_taken_o,

    // Shared port
    output logic              share_out_valid_o,
    input  logic              share_out_ready_i,
    output logic [DATA_W-1:0] share_out_data_o
);

  localparam int unsigned LaneW = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;

  logic [LaneW-1:0] last_q;
  logic out_valid_q;
  logic [DATA_W-1:0] out_data_q;
  logic load;
  logic any_after;
  logic [LaneW-1:0] pick_after;
  logic any_first;
  logic [LaneW-1:0] pick_first;
  logic [LaneW-1:0] pick;

  // Pick round robin, the first request after the last taken lane
  always_comb begin
    any_after  = 1'b0;
    pick_after = '0;
    any_first  = 1'b0;
    pick_first = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (lane_share_valid_i[lane]) begin
        any_first  = 1'b1;
        pick_first = LaneW'(lane);
        if (LaneW'(lane) > last_q) begin
          any_after  = 1'b1;
          pick_after = LaneW'(lane);
        end
      end
    end
    pick = any_after ? pick_after : pick_first;
  end

  // Move the picked request into the output register once that is free
  assign load = any_first && (!out_valid_q || share_out_ready_i);

  always_comb begin
    share_lane_taken_o = '0;
    share_lane_taken_o[pick] = load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      last_q <= LaneW'(NUM_LANES - 1);
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        last_q <= pick;
      end else if (share_out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= '0;
    end else if (load) begin
      out_data_q <= lane_share_data_i[pick];
    end
  end

  assign share_out_valid_o = out_valid_q;
  assign share_out_data_o  = out_data_q;

endmodule
