// Timed queues and layout table

module psc_layout_table
  import psc_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted timed command, pushed on every tile that it names
    input  logic                      ctrl_table_push_i,
    input  logic      [NUM_TILES-1:0] ctrl_table_push_tiles_i,
    input  logic                      ctrl_table_two_tile_i,
    input  tile_t                     ctrl_table_tile_a_i,
    input  tile_t                     ctrl_table_tile_b_i,
    input  opcode_e                   ctrl_table_op_i,
    input  round_t                    ctrl_table_round_i,
    input  basis_e                    ctrl_table_basis_i,
    input  distance_t                 ctrl_table_distance_i,
    input  round_t                    ctrl_table_end_i,
    input  logic                      ctrl_table_vertical_i,
    input  logic      [          1:0] ctrl_table_seam_slot_i,
    output logic      [NUM_TILES-1:0] table_ctrl_full_o,

    // Promote handshake of the builder
    input  logic   [NUM_TILES-1:0] build_cmd_promote_i,
    input  round_t [NUM_TILES-1:0] build_cmd_promote_round_i,
    output logic   [NUM_TILES-1:0] cmd_build_promote_done_o,
    output logic   [NUM_TILES-1:0] cmd_build_promoted_o,

    // Shadow records
    output logic      [NUM_TILES-1:0] cmd_build_shadow_valid_o,
    output opcode_e   [NUM_TILES-1:0] cmd_build_shadow_op_o,
    output round_t    [NUM_TILES-1:0] cmd_build_shadow_round_o,
    output basis_e    [NUM_TILES-1:0] cmd_build_shadow_basis_o,
    output distance_t [NUM_TILES-1:0] cmd_build_shadow_distance_o,
    output tile_t     [NUM_TILES-1:0] cmd_build_shadow_partner_o,
    output round_t    [NUM_TILES-1:0] cmd_build_shadow_end_o,

    // Active records
    output logic      [NUM_TILES-1:0]      cmd_build_live_o,
    output distance_t [NUM_TILES-1:0]      cmd_build_distance_o,
    output basis_e    [NUM_TILES-1:0]      cmd_build_basis_o,
    output round_t    [NUM_TILES-1:0]      cmd_build_first_round_o,
    output logic      [NUM_TILES-1:0]      cmd_build_merge_valid_o,
    output logic      [NUM_TILES-1:0]      cmd_build_split_valid_o,
    output tile_t     [NUM_TILES-1:0]      cmd_build_partner_o,
    output side_e     [NUM_TILES-1:0]      cmd_build_merged_side_o,
    output logic      [NUM_TILES-1:0]      cmd_build_seam_owner_o,
    output logic      [NUM_TILES-1:0][1:0] cmd_build_seam_slot_o,
    output basis_e    [NUM_TILES-1:0]      cmd_build_merge_basis_o,
    output round_t    [NUM_TILES-1:0]      cmd_build_merge_start_o,
    output round_t    [NUM_TILES-1:0]      cmd_build_merge_end_o,
    output basis_e    [NUM_TILES-1:0]      cmd_build_split_basis_o,
    output logic      [NUM_TILES-1:0]      cmd_build_readout_valid_o,
    output basis_e    [NUM_TILES-1:0]      cmd_build_readout_basis_o,
    output round_t    [NUM_TILES-1:0]      cmd_build_readout_round_o,

    // Live range of the patch that the link receives
    output logic   [NUM_TILES-1:0] layout_link_live_o,
    output round_t [NUM_TILES-1:0] layout_link_alloc_round_o,
    output logic   [NUM_TILES-1:0] layout_link_measure_valid_o,
    output round_t [NUM_TILES-1:0] layout_link_measure_round_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned RoundMsb = ROUND_W - 1;

  typedef struct packed {
    opcode_e op;
    round_t round;
    basis_e basis;
    distance_t distance;
    tile_t partner;
    round_t merge_end;
    logic vertical;
    logic [1:0] seam_slot;
  } entry_t;

  typedef struct packed {
    logic live;
    distance_t distance;
    basis_e basis;
    round_t first_round;
    logic merge_valid;
    logic split_valid;
    tile_t partner;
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
  } active_t;

  // Round r has been reached by round x
  function automatic logic round_reached(input round_t r, input round_t x);
    round_t diff;
    diff = x - r;
    return !diff[RoundMsb];
  endfunction

  entry_t [NUM_TILES-1:0][QueueDepth-1:0] entry_q;
  logic [NUM_TILES-1:0][CountW-1:0] count_q;
  active_t [NUM_TILES-1:0] active_q;
  logic [NUM_TILES-1:0] request_q;
  logic [NUM_TILES-1:0] pop_q;
  logic [NUM_TILES-1:0] done_q;
  logic [NUM_TILES-1:0] promoted_q;

  logic [NUM_TILES-1:0] push;
  logic [NUM_TILES-1:0] pop;
  entry_t [NUM_TILES-1:0] push_entry;
  active_t [NUM_TILES-1:0] active_d;

  // Form the entry of each named tile
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      push[t] = ctrl_table_push_i && ctrl_table_push_tiles_i[t];
      push_entry[t].op = ctrl_table_op_i;
      push_entry[t].round = ctrl_table_round_i;
      push_entry[t].basis = ctrl_table_basis_i;
      push_entry[t].distance = ctrl_table_distance_i;
      push_entry[t].partner = '0;
      if (ctrl_table_two_tile_i) begin
        push_entry[t].partner = (ctrl_table_tile_a_i == tile_t'(t)) ? ctrl_table_tile_b_i
            : ctrl_table_tile_a_i;
      end
      push_entry[t].merge_end = (ctrl_table_op_i == OP_MERGE) ? ctrl_table_end_i : '0;
      push_entry[t].vertical  = ctrl_table_vertical_i;
      push_entry[t].seam_slot = ctrl_table_seam_slot_i;
    end
  end

  // Decide the promote in the request cycle and apply it in the next, behind a flop of wide fanout
  logic [NUM_TILES-1:0] hit;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      hit[t] = build_cmd_promote_i[t] && (count_q[t] != '0) &&
          round_reached(entry_q[t][0].round, build_cmd_promote_round_i[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      pop_q <= '0;
      done_q <= '0;
      promoted_q <= '0;
    end else begin
      request_q <= build_cmd_promote_i;
      pop_q <= hit;
      done_q <= request_q;
      promoted_q <= pop_q;
    end
  end

  assign pop = pop_q;

  // Shift out the shadow on a promote, append behind the last entry on a push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      entry_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        count_q[t] <= count_q[t] - CountW'(pop[t]) + CountW'(push[t]);
        for (int i = 0; i < QueueDepth; i++) begin
          if (pop[t] && (i + 1 < QueueDepth)) begin
            entry_q[t][i] <= entry_q[t][(i+1)%QueueDepth];
          end
          if (push[t] && (CountW'(i) == count_q[t] - CountW'(pop[t]))) begin
            entry_q[t][i] <= push_entry[t];
          end
        end
      end
    end
  end

  // Apply the shadow to the active record
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      entry_t shadow;
      logic   owner;
      shadow = entry_q[t][0];
      owner = (tile_t'(t) < shadow.partner);
      active_d[t] = active_q[t];
      unique case (shadow.op)
        OP_ALLOC: begin
          active_d[t].live = 1'b1;
          active_d[t].distance = shadow.distance;
          active_d[t].basis = shadow.basis;
          active_d[t].first_round = shadow.round;
          active_d[t].merge_valid = 1'b0;
          active_d[t].split_valid = 1'b0;
          active_d[t].readout_valid = 1'b0;
        end
        OP_MERGE: begin
          if (SURGERY_EN) begin
            active_d[t].merge_valid = 1'b1;
            active_d[t].split_valid = 1'b0;
            active_d[t].partner = shadow.partner;
            active_d[t].seam_owner = owner;
            active_d[t].seam_slot = shadow.seam_slot;
            active_d[t].merge_basis = shadow.basis;
            active_d[t].merge_start = shadow.round;
            active_d[t].merge_end = shadow.merge_end;
            if (shadow.vertical) begin
              active_d[t].merged_side = owner ? SIDE_SOUTH : SIDE_NORTH;
            end else begin
              active_d[t].merged_side = owner ? SIDE_EAST : SIDE_WEST;
            end
          end
        end
        OP_SPLIT: begin
          if (SURGERY_EN) begin
            active_d[t].split_valid = 1'b1;
            active_d[t].split_basis = shadow.basis;
          end
        end
        OP_MEASURE: begin
          active_d[t].readout_valid = 1'b1;
          active_d[t].readout_basis = shadow.basis;
          active_d[t].readout_round = shadow.round;
        end
        default: begin
          active_d[t] = active_q[t];
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (pop[t]) begin
          active_q[t] <= active_d[t];
        end
      end
    end
  end

  // Take the open active patch, else the first queued ALLOC, with the first queued MEASURE
  logic   [NUM_TILES-1:0] range_live_q;
  round_t [NUM_TILES-1:0] range_alloc_q;
  logic   [NUM_TILES-1:0] range_measure_valid_q;
  round_t [NUM_TILES-1:0] range_measure_q;
  logic   [NUM_TILES-1:0] range_live;
  round_t [NUM_TILES-1:0] range_alloc;
  logic   [NUM_TILES-1:0] range_measure_valid;
  round_t [NUM_TILES-1:0] range_measure;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      range_live[t] = active_q[t].live && !active_q[t].readout_valid;
      range_alloc[t] = active_q[t].first_round;
      range_measure_valid[t] = 1'b0;
      range_measure[t] = '0;
      for (int i = QueueDepth - 1; i >= 0; i--) begin
        if ((CountW'(i) < count_q[t]) && (entry_q[t][i].op == OP_MEASURE)) begin
          range_measure_valid[t] = 1'b1;
          range_measure[t] = entry_q[t][i].round;
        end
      end
      if (!range_live[t]) begin
        for (int i = QueueDepth - 1; i >= 0; i--) begin
          if ((CountW'(i) < count_q[t]) && (entry_q[t][i].op == OP_ALLOC)) begin
            range_live[t]  = 1'b1;
            range_alloc[t] = entry_q[t][i].round;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_live_q <= '0;
      range_alloc_q <= '0;
      range_measure_valid_q <= '0;
      range_measure_q <= '0;
    end else begin
      range_live_q <= range_live;
      range_alloc_q <= range_alloc;
      range_measure_valid_q <= range_measure_valid;
      range_measure_q <= range_measure;
    end
  end

  // Outputs
  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      table_ctrl_full_o[t] = (count_q[t] == CountW'(QueueDepth));
      cmd_build_shadow_valid_o[t] = (count_q[t] != '0);
      cmd_build_shadow_op_o[t] = entry_q[t][0].op;
      cmd_build_shadow_round_o[t] = entry_q[t][0].round;
      cmd_build_shadow_basis_o[t] = entry_q[t][0].basis;
      cmd_build_shadow_distance_o[t] = entry_q[t][0].distance;
      cmd_build_shadow_partner_o[t] = entry_q[t][0].partner;
      cmd_build_shadow_end_o[t] = entry_q[t][0].merge_end;
      cmd_build_live_o[t] = active_q[t].live;
      cmd_build_distance_o[t] = active_q[t].distance;
      cmd_build_basis_o[t] = active_q[t].basis;
      cmd_build_first_round_o[t] = active_q[t].first_round;
      cmd_build_merge_valid_o[t] = active_q[t].merge_valid;
      cmd_build_split_valid_o[t] = active_q[t].split_valid;
      cmd_build_partner_o[t] = active_q[t].partner;
      cmd_build_merged_side_o[t] = active_q[t].merged_side;
      cmd_build_seam_owner_o[t] = active_q[t].seam_owner;
      cmd_build_seam_slot_o[t] = active_q[t].seam_slot;
      cmd_build_merge_basis_o[t] = active_q[t].merge_basis;
      cmd_build_merge_start_o[t] = active_q[t].merge_start;
      cmd_build_merge_end_o[t] = active_q[t].merge_end;
      cmd_build_split_basis_o[t] = active_q[t].split_basis;
      cmd_build_readout_valid_o[t] = active_q[t].readout_valid;
      cmd_build_readout_basis_o[t] = active_q[t].readout_basis;
      cmd_build_readout_round_o[t] = active_q[t].readout_round;
    end
  end

  assign cmd_build_promote_done_o = done_q;
  assign cmd_build_promoted_o = promoted_q;
  assign layout_link_live_o = range_live_q;
  assign layout_link_alloc_round_o = range_alloc_q;
  assign layout_link_measure_valid_o = range_measure_valid_q;
  assign layout_link_measure_round_o = range_measure_q;

endmodule
