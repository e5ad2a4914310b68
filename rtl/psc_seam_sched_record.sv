// Seam window records

module psc_seam_sched_record
  import psc_pkg::*;
#(
    parameter int unsigned RESULT_DEPTH = 4,
    parameter int unsigned FAULT_DEPTH  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Window end granted now and its outcome
    input logic seam_record_valid_i,
    input logic seam_record_ok_i,
    input logic seam_record_restart_i,
    input logic seam_record_rebuild_i,
    input logic seam_record_owner_error_i,

    // Merge and window of the ended entry
    input tile_t  seam_record_owner_i,
    input tile_t  seam_record_partner_i,
    input logic   seam_record_vertical_i,
    input round_t seam_record_merge_start_i,
    input round_t seam_record_first_round_i,
    input logic   seam_record_final_i,

    // Parities of the ending engine's commit record
    input logic       seam_record_outcome_cut_i,
    input logic       seam_record_byproduct_i,
    input logic [1:0] seam_record_closure_i,

    // Room for the records of one more end
    output logic record_seam_room_o,

    // Seam results to the frame unit
    output logic         sched_frame_seam_valid_o,
    input  logic         frame_sched_seam_ready_i,
    output seam_result_t sched_frame_seam_o,

    // Fault records
    output logic          seam_health_fault_valid_o,
    input  logic          health_seam_fault_ready_i,
    output fault_record_t seam_health_fault_o,

    // Window events
    output logic record_seam_done_o,
    output logic record_seam_abort_o,
    output logic record_seam_restart_o
);

  localparam int unsigned ResultW = $bits(seam_result_t);
  localparam int unsigned FaultW = $bits(fault_record_t);
  localparam int unsigned ResultCountW = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned FaultCountW = $clog2(FAULT_DEPTH + 1);

  logic [ResultCountW-1:0] result_count;
  logic [FaultCountW-1:0] fault_count;
  logic result_push_q;
  logic fault_push_q;

  // Leave room for the records that are pushed now
  assign record_seam_room_o =
      (result_count + ResultCountW'(result_push_q) < ResultCountW'(RESULT_DEPTH)) &&
      (fault_count + FaultCountW'(fault_push_q) < FaultCountW'(FAULT_DEPTH));

  // Record stage
  seam_result_t result_q;
  fault_record_t fault_q;
  logic done_q;
  logic abort_q;
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_push_q <= 1'b0;
      fault_push_q <= 1'b0;
      done_q <= 1'b0;
      abort_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      result_push_q <= seam_record_valid_i && !seam_record_restart_i;
      fault_push_q <= seam_record_valid_i && !seam_record_ok_i;
      done_q <= seam_record_ok_i;
      abort_q <= seam_record_valid_i && !seam_record_ok_i && !seam_record_restart_i;
      restart_q <= seam_record_restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seam_record_valid_i) begin
      result_q <= '{
          owner: seam_record_owner_i,
          partner: seam_record_partner_i,
          vertical: seam_record_vertical_i,
          merge_start: seam_record_merge_start_i,
          final_window: seam_record_final_i,
          aborted: !seam_record_ok_i,
          outcome_cut: seam_record_ok_i && seam_record_outcome_cut_i,
          byproduct: seam_record_ok_i && seam_record_byproduct_i,
          closure: seam_record_ok_i ? seam_record_closure_i : '0
      };
      fault_q.tile <= TILE_FIELD_W'((seam_record_rebuild_i && !seam_record_owner_error_i) ?
          seam_record_partner_i : seam_record_owner_i);
      if (seam_record_rebuild_i) begin
        fault_q.kind <= FAULT_RING_UNCORRECTABLE;
      end else begin
        fault_q.kind <= seam_record_restart_i ? FAULT_ENGINE_UNCORRECTABLE : FAULT_SEAM_ABORT;
      end
      fault_q.round <= seam_record_restart_i ? seam_record_first_round_i :
          seam_record_merge_start_i;
    end
  end

  // Queues
  logic [ResultW-1:0] result_word;
  logic [FaultW-1:0] fault_word;
  logic result_empty;
  logic fault_empty;

  psc_reg_fifo #(
      .DATA_W(ResultW),
      .DEPTH (RESULT_DEPTH)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (result_push_q),
      .data_i (result_q),
      .pop_i  (sched_frame_seam_valid_o && frame_sched_seam_ready_i),
      .data_o (result_word),
      .empty_o(result_empty),
      .count_o(result_count)
  );

  psc_reg_fifo #(
      .DATA_W(FaultW),
      .DEPTH (FAULT_DEPTH)
  ) u_fault_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fault_push_q),
      .data_i (fault_q),
      .pop_i  (seam_health_fault_valid_o && health_seam_fault_ready_i),
      .data_o (fault_word),
      .empty_o(fault_empty),
      .count_o(fault_count)
  );

  assign sched_frame_seam_valid_o = !result_empty;
  assign sched_frame_seam_o = seam_result_t'(result_word);
  assign seam_health_fault_valid_o = !fault_empty;
  assign seam_health_fault_o = fault_record_t'(fault_word);

  assign record_seam_done_o = done_q;
  assign record_seam_abort_o = abort_q;
  assign record_seam_restart_o = restart_q;

endmodule
