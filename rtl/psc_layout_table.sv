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

    // Shadow and active records
    output layout_rec_t [NUM_TILES-1:0] cmd_build_shadow_o,
    output layout_rec_t [NUM_TILES-1:0] cmd_build_active_o,

    // Live range of the patch that the link receives
    output logic   [NUM_TILES-1:0] layout_link_live_o,
    output round_t [NUM_TILES-1:0] layout_link_alloc_round_o,
    output logic   [NUM_TILES-1:0] layout_link_measure_valid_o,
    output round_t [NUM_TILES-1:0] layout_link_measure_round_o,

    // Patches queued behind the first queued MEASURE
    output link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] layout_link_later_o
);

  localparam int unsigned QueueDepth = LAYOUT_QUEUE_DEPTH;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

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

  entry_t [NUM_TILES-1:0][QueueDepth-1:0] entry_q;
  logic [NUM_TILES-1:0][CountW-1:0] count_q;
  layout_rec_t [NUM_TILES-1:0] active_q;
  layout_rec_t [NUM_TILES-1:0] shadow_q;
  logic [NUM_TILES-1:0] request_q;
  logic [NUM_TILES-1:0] pop_q;
  logic [NUM_TILES-1:0] done_q;
  logic [NUM_TILES-1:0] promoted_q;

  logic [NUM_TILES-1:0] push;
  logic [NUM_TILES-1:0] pop;
  entry_t [NUM_TILES-1:0] push_entry;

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
  round_t [NUM_TILES-1:0] head_round;
  opcode_e [NUM_TILES-1:0] head_op;
  logic [NUM_TILES-1:0] hit;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      head_round[t] = entry_q[t][0].round;
      head_op[t] = entry_q[t][0].op;
      hit[t] = build_cmd_promote_i[t] && (count_q[t] != '0) &&
          round_reached_by(head_round[t], build_cmd_promote_round_i[t]);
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

  // Apply a queued command to the record that it follows
  function automatic layout_rec_t apply_entry(input layout_rec_t base, input entry_t entry,
                                              input logic valid, input tile_t tile);
    layout_rec_t record;
    logic owner;
    record = base;
    record.valid = valid;
    owner = (tile < entry.partner);
    if (valid) begin
      record.op = entry.op;
      record.round = entry.round;
      unique case (entry.op)
        OP_ALLOC: begin
          record.live = 1'b1;
          record.distance = entry.distance;
          record.basis = entry.basis;
          record.first_round = entry.round;
          record.merge_valid = 1'b0;
          record.split_valid = 1'b0;
          record.readout_valid = 1'b0;
        end
        OP_MERGE: begin
          if (SURGERY_EN) begin
            record.merge_valid = 1'b1;
            record.split_valid = 1'b0;
            record.partner = entry.partner;
            record.vertical = entry.vertical;
            record.seam_owner = owner;
            record.seam_slot = entry.seam_slot;
            record.merge_basis = entry.basis;
            record.merge_start = entry.round;
            record.merge_end = entry.merge_end;
            if (entry.vertical) begin
              record.merged_side = owner ? SIDE_SOUTH : SIDE_NORTH;
            end else begin
              record.merged_side = owner ? SIDE_EAST : SIDE_WEST;
            end

            // Take the seam readout basis that a SPLIT must name, since a merge may end without one
            record.split_basis = entry.vertical ? BASIS_Z : BASIS_X;
          end
        end
        OP_SPLIT: begin
          if (SURGERY_EN) begin
            record.split_valid = 1'b1;
            record.split_basis = entry.basis;
          end
        end
        OP_MEASURE: begin
          record.readout_valid = 1'b1;
          record.readout_basis = entry.basis;
          record.readout_round = entry.round;
        end
        default: begin
          record = base;
          record.valid = valid;
        end
      endcase
    end
    return record;
  endfunction

  // Keep the shadow as a copy of the active record with the head entry applied
  // A promote then copies the shadow, and the next shadow builds on it in the same cycle.
  logic [NUM_TILES-1:0] shadow_load;
  layout_rec_t [NUM_TILES-1:0] shadow_d;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      layout_rec_t base;
      entry_t head;
      logic head_valid;
      base = pop[t] ? shadow_q[t] : active_q[t];
      head = entry_q[t][0];
      if (pop[t]) begin
        head = (count_q[t] > CountW'(1)) ? entry_q[t][1] : push_entry[t];
      end else if (count_q[t] == '0) begin
        head = push_entry[t];
      end
      head_valid = (count_q[t] - CountW'(pop[t]) + CountW'(push[t])) != '0;
      shadow_load[t] = pop[t] || (push[t] && (count_q[t] == '0));
      shadow_d[t] = apply_entry(base, head, head_valid, tile_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      shadow_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TILES; t++) begin
        if (pop[t]) begin
          active_q[t] <= shadow_q[t];
        end
        if (shadow_load[t]) begin
          shadow_q[t] <= shadow_d[t];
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

  // Open a later patch at the first ALLOC after each queued MEASURE, and close it at the next one
  link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] range_later_q;
  link_patch_t [NUM_TILES-1:0][LATER_PATCHES-1:0] range_later;

  always_comb begin
    for (int t = 0; t < NUM_TILES; t++) begin
      logic [CountW-1:0] measures;
      range_later[t] = '0;
      measures = '0;
      for (int i = 0; i < QueueDepth; i++) begin
        if (CountW'(i) < count_q[t]) begin
          for (int p = 0; p < LATER_PATCHES; p++) begin
            if (measures == CountW'(p + 1)) begin
              if ((entry_q[t][i].op == OP_ALLOC) && !range_later[t][p].valid) begin
                range_later[t][p].valid = 1'b1;
                range_later[t][p].alloc_round = entry_q[t][i].round;
              end
              if ((entry_q[t][i].op == OP_MEASURE) && range_later[t][p].valid) begin
                range_later[t][p].measure_valid = 1'b1;
                range_later[t][p].measure_round = entry_q[t][i].round;
              end
            end
          end
          if (entry_q[t][i].op == OP_MEASURE) begin
            measures = measures + CountW'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_later_q <= '0;
    end else begin
      range_later_q <= range_later;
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
    end
  end

  assign cmd_build_shadow_o = shadow_q;
  assign cmd_build_active_o = active_q;
  assign cmd_build_promote_done_o = done_q;
  assign cmd_build_promoted_o = promoted_q;
  assign layout_link_live_o = range_live_q;
  assign layout_link_alloc_round_o = range_alloc_q;
  assign layout_link_measure_valid_o = range_measure_valid_q;
  assign layout_link_measure_round_o = range_measure_q;
  assign layout_link_later_o = range_later_q;

endmodule
