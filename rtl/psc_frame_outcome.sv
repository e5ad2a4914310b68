// Frame unit outcomes and results

module psc_frame_outcome
  import psc_pkg::*;
  import psc_frame_pkg::*;
#(
    parameter bit SURGERY_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic intake_outcome_run_i,

    // Result slots and checked commands of the command controller
    output logic                           frame_cmd_slot_free_o,
    output logic      [RESULT_INDEX_W-1:0] frame_cmd_slot_o,
    input  logic                           cmd_frame_slot_take_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_take_index_i,
    input  logic                           cmd_frame_valid_i,
    input  cmd_word_t                      cmd_frame_cmd_i,
    input  logic                           cmd_frame_accept_i,
    input  error_e                         cmd_frame_error_i,
    input  logic      [RESULT_INDEX_W-1:0] cmd_frame_slot_i,

    // Patch state of the intake stage
    input  logic           [NUM_TILES-1:0] intake_outcome_live_i,
    input  logic           [NUM_TILES-1:0] intake_outcome_final_done_i,
    input  round_t         [NUM_TILES-1:0] intake_outcome_committed_i,
    input  frame_readout_t [NUM_TILES-1:0] intake_outcome_readout_i,
    output logic           [NUM_TILES-1:0] outcome_intake_form_o,

    // Erased split rounds and allocations
    input  logic   [NUM_TILES-1:0] intake_outcome_split_fault_request_i,
    input  round_t [NUM_TILES-1:0] intake_outcome_split_fault_round_i,
    output logic   [NUM_TILES-1:0] outcome_intake_split_fault_grant_o,
    input  logic   [NUM_TILES-1:0] intake_outcome_alloc_fault_request_i,
    input  round_t [NUM_TILES-1:0] intake_outcome_alloc_fault_round_i,
    output logic   [NUM_TILES-1:0] outcome_intake_alloc_fault_grant_o,

    // Frames
    input logic [NUM_TILES-1:0] state_outcome_frame_x_i,
    input logic [NUM_TILES-1:0] state_outcome_frame_z_i,
    input logic [NUM_TILES-1:0] state_outcome_untrusted_i,

    // Checked merges and splits, and the merge unit's outcomes
    output logic                    outcome_merge_check_merge_o,
    output logic                    outcome_merge_check_split_o,
    output logic                    outcome_merge_check_close_o,
    output logic [   NUM_TILES-1:0] outcome_merge_check_tiles_o,
    input  logic                    merge_outcome_check_wait_i,
    input  logic [RESULT_SLOTS-1:0] merge_outcome_split_clear_i,
    input  logic [RESULT_SLOTS-1:0] merge_outcome_hold_i,
    input  logic [RESULT_SLOTS-1:0] merge_outcome_form_i,
    input  logic [RESULT_SLOTS-1:0] merge_outcome_form_value_i,
    input  logic [RESULT_SLOTS-1:0] merge_outcome_form_untrusted_i,

    // Result stream
    output logic                res_tvalid_o,
    input  logic                res_tready_i,
    output logic [RESULT_W-1:0] res_tdata_o,

    // Fault record
    output logic          frame_health_fault_valid_o,
    input  logic          health_frame_fault_ready_i,
    output fault_record_t frame_health_fault_o
);

  // Readout outcomes
  logic [NUM_TILES-1:0] head_valid;
  basis_e [NUM_TILES-1:0] head_basis;
  logic [NUM_TILES-1:0] form_ready;
  logic [NUM_TILES-1:0] form_erased;
  logic [NUM_TILES-1:0] erased_grant;
  logic [NUM_TILES-1:0] form;
  logic [NUM_TILES-1:0] form_value;
  logic [NUM_TILES-1:0] form_untrusted;
  logic [NUM_TILES-1:0] readout_valid;
  logic [NUM_TILES-1:0] readout_erased;
  logic fault_valid_q;
  fault_record_t fault_q;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_readout
    assign readout_valid[t]  = intake_outcome_readout_i[t].valid;
    assign readout_erased[t] = intake_outcome_readout_i[t].erased;
  end

  assign form_ready  = intake_outcome_final_done_i & readout_valid & head_valid;
  assign form_erased = form_ready & readout_erased;

  // Grant the fault record to the lowest erased split round, else to the lowest erased
  // allocation, else to the lowest erased readout, while the record register is empty
  logic [NUM_TILES-1:0] split_request;
  logic [NUM_TILES-1:0] split_grant;
  logic [NUM_TILES-1:0] alloc_request;
  logic [NUM_TILES-1:0] alloc_grant;

  assign split_request = intake_outcome_split_fault_request_i;
  assign alloc_request = intake_outcome_alloc_fault_request_i;
  assign split_grant = fault_valid_q ? '0 : (split_request & ~(split_request - NUM_TILES'(1)));
  assign alloc_grant = (fault_valid_q || (split_request != '0)) ? '0 :
      (alloc_request & ~(alloc_request - NUM_TILES'(1)));
  assign erased_grant = (fault_valid_q || (split_request != '0) || (alloc_request != '0)) ?
      '0 : (form_erased & ~(form_erased - NUM_TILES'(1)));
  assign outcome_intake_split_fault_grant_o = split_grant;
  assign outcome_intake_alloc_fault_grant_o = alloc_grant;

  assign form = (form_ready & ~form_erased) | erased_grant;
  assign outcome_intake_form_o = form;

  for (genvar t = 0; t < NUM_TILES; t++) begin : g_form
    logic frame_bit;

    // Read Z_L through the X frame bit, X_L through the Z frame bit
    assign frame_bit = (head_basis[t] == BASIS_X) ? state_outcome_frame_z_i[t] :
        state_outcome_frame_x_i[t];
    assign form_value[t] = !readout_erased[t] && (intake_outcome_readout_i[t].parity ^ frame_bit);
    assign form_untrusted[t] = state_outcome_untrusted_i[t] || readout_erased[t];
  end

  // Log an erased split round of the seam owner, an erased allocation or an erased readout
  tile_t grant_tile;
  tile_t split_tile;
  tile_t alloc_tile;

  always_comb begin
    grant_tile = '0;
    split_tile = '0;
    alloc_tile = '0;
    for (int t = 0; t < NUM_TILES; t++) begin
      if (erased_grant[t]) begin
        grant_tile = tile_t'(t);
      end
      if (split_grant[t]) begin
        split_tile = tile_t'(t);
      end
      if (alloc_grant[t]) begin
        alloc_tile = tile_t'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q <= '0;
    end else begin
      if (split_grant != '0) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_SPLIT_ERASED;
        fault_q.tile  <= TILE_FIELD_W'(split_tile);
        fault_q.round <= intake_outcome_split_fault_round_i[split_tile];
      end else if (alloc_grant != '0) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_ALLOC_ERASED;
        fault_q.tile  <= TILE_FIELD_W'(alloc_tile);
        fault_q.round <= intake_outcome_alloc_fault_round_i[alloc_tile];
      end else if (erased_grant != '0) begin
        fault_valid_q <= 1'b1;
        fault_q.kind  <= FAULT_READOUT_ERASED;
        fault_q.tile  <= TILE_FIELD_W'(grant_tile);
        fault_q.round <= intake_outcome_readout_i[grant_tile].round;
      end else if (health_frame_fault_ready_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  assign frame_health_fault_valid_o = fault_valid_q;
  assign frame_health_fault_o = fault_q;

  // Checked commands
  tile_t check_tile_a;
  tile_t check_tile_b;
  logic check_measure;
  logic check_merge;
  logic check_split;
  logic check_frame;
  logic check_fence;
  logic check_release;
  logic [NUM_TILES-1:0] check_tiles;
  tile_t check_low_tile;
  result_word_t check_word;
  outcome_info_t check_outcome_info;
  frame_info_t check_frame_info;
  error_info_t check_error_info;

  assign check_tile_a = cmd_frame_cmd_i.tile_a[TILE_W-1:0];
  assign check_tile_b = cmd_frame_cmd_i.tile_b[TILE_W-1:0];

  // Accepted commands by opcode; merges exist in variant A only
  assign check_measure = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_MEASURE);
  assign check_merge = SURGERY_EN && cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_MERGE);
  assign check_split = SURGERY_EN && cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_SPLIT);
  assign check_frame = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_FRAME);
  assign check_fence = cmd_frame_accept_i && (cmd_frame_cmd_i.opcode == OP_FENCE);
  assign check_release = cmd_frame_valid_i && cmd_frame_accept_i &&
      ((cmd_frame_cmd_i.opcode == OP_ALLOC) || (cmd_frame_cmd_i.opcode == OP_SPLIT));

  // Name the tiles of an outcome or FENCE; a merge outcome counts as its lower tile
  always_comb begin
    check_tiles = '0;
    check_tiles[check_tile_a] = 1'b1;
    if (check_merge || check_fence) begin
      check_tiles[check_tile_b] = 1'b1;
    end
    check_low_tile = (check_merge && (check_tile_b < check_tile_a)) ? check_tile_b : check_tile_a;
  end

  assign outcome_merge_check_merge_o = check_merge;
  assign outcome_merge_check_split_o = check_split;
  assign outcome_merge_check_close_o = check_merge || check_measure;
  assign outcome_merge_check_tiles_o = check_tiles;

  // Form the word of the command; a readout outcome gets its value later
  always_comb begin
    check_outcome_info = '0;
    check_outcome_info.readout = check_measure;
    check_outcome_info.basis = cmd_frame_cmd_i.basis;

    check_frame_info = '0;
    check_frame_info.frame_x = state_outcome_frame_x_i[check_tile_a];
    check_frame_info.frame_z = state_outcome_frame_z_i[check_tile_a];
    check_frame_info.untrusted = state_outcome_untrusted_i[check_tile_a];
    check_frame_info.live = intake_outcome_live_i[check_tile_a];

    check_error_info = '0;
    check_error_info.code = cmd_frame_error_i;

    check_word = '0;
    check_word.id = cmd_frame_cmd_i.id;
    check_word.tile_a = cmd_frame_cmd_i.tile_a;
    check_word.tile_b = cmd_frame_cmd_i.tile_b;
    check_word.round = cmd_frame_cmd_i.round;
    if (!cmd_frame_accept_i) begin
      check_word.kind = RES_ERROR;
      check_word.info = check_error_info;
    end else if (check_frame) begin
      check_word.kind  = RES_FRAME;
      check_word.info  = check_frame_info;
      check_word.round = intake_outcome_committed_i[check_tile_a];
    end else if (check_fence) begin
      check_word.kind = RES_FENCE;
    end else begin
      check_word.kind = RES_OUTCOME;
      check_word.info = check_outcome_info;
    end
  end

  psc_result_queue u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .frame_queue_run_i(intake_outcome_run_i),
      .frame_cmd_slot_free_o(frame_cmd_slot_free_o),
      .frame_cmd_slot_o(frame_cmd_slot_o),
      .cmd_frame_slot_take_i(cmd_frame_slot_take_i),
      .cmd_frame_slot_take_index_i(cmd_frame_slot_take_index_i),
      .frame_queue_check_valid_i(cmd_frame_valid_i),
      .frame_queue_check_slot_i(cmd_frame_slot_i),
      .frame_queue_check_word_i(check_word),
      .frame_queue_check_release_i(check_release),
      .frame_queue_check_reply_i(!cmd_frame_accept_i || check_frame),
      .frame_queue_check_fence_i(check_fence),
      .frame_queue_check_outcome_i(check_measure || check_merge),
      .frame_queue_check_measure_i(check_measure),
      .frame_queue_check_tiles_i(check_tiles),
      .frame_queue_check_low_tile_i(check_low_tile),
      .frame_queue_check_split_wait_i(merge_outcome_check_wait_i),
      .frame_queue_split_clear_i(merge_outcome_split_clear_i),
      .frame_queue_hold_i(merge_outcome_hold_i),
      .queue_frame_head_valid_o(head_valid),
      .queue_frame_head_basis_o(head_basis),
      .frame_queue_form_i(form),
      .frame_queue_form_value_i(form_value),
      .frame_queue_form_untrusted_i(form_untrusted),
      .frame_queue_merge_form_i(merge_outcome_form_i),
      .frame_queue_merge_value_i(merge_outcome_form_value_i),
      .frame_queue_merge_untrusted_i(merge_outcome_form_untrusted_i),
      .res_tvalid_o(res_tvalid_o),
      .res_tready_i(res_tready_i),
      .res_tdata_o(res_tdata_o)
  );

  // The controller has already checked the fields that no reply carries, and the merge unit
  // reads the length
  logic unused_inputs;

  assign unused_inputs = ^{
    cmd_frame_cmd_i.distance,
    cmd_frame_cmd_i.reserved,
    cmd_frame_cmd_i.length
  };

endmodule
