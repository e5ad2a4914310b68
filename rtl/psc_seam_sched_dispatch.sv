// Seam job dispatch

module psc_seam_sched_dispatch
  import psc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned EntryW  = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries that wait for an engine, their age order and job
    input logic      [ENTRIES-1:0]              seam_dispatch_waiting_i,
    input logic      [ENTRIES-1:0][ENTRIES-1:0] seam_dispatch_older_i,
    input seam_job_t [ENTRIES-1:0]              seam_dispatch_job_i,

    // Entries whose window in flight must be aborted
    input logic [ENTRIES-1:0] seam_dispatch_abort_i,

    // Engines whose window end is granted now
    input logic [NUM_SEAM_ENGINES-1:0] seam_dispatch_end_i,

    // Seam decoders
    output logic        [NUM_SEAM_ENGINES-1:0] sched_seam_job_valid_o,
    input  logic        [NUM_SEAM_ENGINES-1:0] seam_sched_job_ready_i,
    output seam_job_t   [NUM_SEAM_ENGINES-1:0] sched_seam_job_o,
    output logic        [NUM_SEAM_ENGINES-1:0] sched_seam_abort_o,
    input  logic        [NUM_SEAM_ENGINES-1:0] seam_sched_commit_valid_i,
    output logic        [NUM_SEAM_ENGINES-1:0] sched_seam_commit_ready_o,
    input  commit_rec_t [NUM_SEAM_ENGINES-1:0] seam_sched_commit_i,

    // Entries dispatched now, and the entry of each engine's window in flight
    output logic [ENTRIES-1:0] dispatch_seam_taken_o,
    output logic [NUM_SEAM_ENGINES-1:0][EntryW-1:0] dispatch_seam_flight_o,

    // Parities of each engine's last commit record
    output logic [NUM_SEAM_ENGINES-1:0]      dispatch_seam_outcome_cut_o,
    output logic [NUM_SEAM_ENGINES-1:0]      dispatch_seam_byproduct_o,
    output logic [NUM_SEAM_ENGINES-1:0][1:0] dispatch_seam_closure_o
);

  typedef logic [EntryW-1:0] entry_t;

  logic [NUM_SEAM_ENGINES-1:0] busy_q;
  logic [NUM_SEAM_ENGINES-1:0] offer_q;
  logic [NUM_SEAM_ENGINES-1:0] dec_ready_q;
  entry_t [NUM_SEAM_ENGINES-1:0] flight_entry_q;
  seam_job_t [NUM_SEAM_ENGINES-1:0] job_q;
  logic [NUM_SEAM_ENGINES-1:0] pick_valid;
  logic [NUM_SEAM_ENGINES-1:0][ENTRIES-1:0] pick_grant;
  entry_t [NUM_SEAM_ENGINES-1:0] pick_entry;
  logic [NUM_SEAM_ENGINES-1:0] engine_free;
  logic [ENTRIES-1:0] dispatch;

  // Give each free engine the oldest waiting window that the engine before it did not take. The
  // job carries its merge's carry row, so any engine can run any merge's next window. The grants
  // stay one-hot, so that neither the second engine nor the job fields wait for an encoded entry
  // number.
  always_comb begin
    logic [ENTRIES-1:0] taken;
    taken = '0;
    for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
      logic [ENTRIES-1:0] allowed;
      engine_free[e] = !busy_q[e] && dec_ready_q[e];
      allowed = seam_dispatch_waiting_i & ~taken;
      for (int i = 0; i < ENTRIES; i++) begin
        pick_grant[e][i] = engine_free[e] && allowed[i] &&
            ((seam_dispatch_older_i[i] & allowed) == '0);
      end
      taken = taken | pick_grant[e];
    end
  end

  // Encode the grants
  always_comb begin
    dispatch = '0;
    for (int e = 0; e < NUM_SEAM_ENGINES; e++) begin
      pick_valid[e] = pick_grant[e] != '0;
      pick_entry[e] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (pick_grant[e][i]) begin
          pick_entry[e] = pick_entry[e] | entry_t'(i);
          dispatch[i]   = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_engine
    entry_t pick;
    entry_t flight;
    logic job_taken;
    seam_job_t job_next;

    assign pick = pick_entry[e];
    assign flight = flight_entry_q[e];
    assign job_taken = sched_seam_job_valid_o[e] && seam_sched_job_ready_i[e];

    // Offer a job only to a decoder that was ready in the cycle before; hold it until taken
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dec_ready_q[e] <= 1'b0;
        busy_q[e] <= 1'b0;
        offer_q[e] <= 1'b0;
        flight_entry_q[e] <= '0;
      end else begin
        dec_ready_q[e] <= seam_sched_job_ready_i[e];
        if (pick_valid[e]) begin
          busy_q[e] <= 1'b1;
          offer_q[e] <= 1'b1;
          flight_entry_q[e] <= pick;
        end else begin
          if (job_taken) begin
            offer_q[e] <= 1'b0;
          end
          if (seam_dispatch_end_i[e]) begin
            busy_q[e] <= 1'b0;
          end
        end
      end
    end

    // Select the granted entry's job
    always_comb begin
      job_next = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        job_next = job_next | ({$bits(seam_job_t) {pick_grant[e][i]}} & seam_dispatch_job_i[i]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (pick_valid[e]) begin
        job_q[e] <= job_next;
      end
    end

    assign sched_seam_job_valid_o[e] = offer_q[e];
    assign sched_seam_job_o[e] = job_q[e];
    assign sched_seam_abort_o[e] = busy_q[e] && !offer_q[e] && seam_dispatch_abort_i[flight];
  end

  // Keep the outcome cut, byproduct and closure flip parities of the window in flight until its
  // done; a seam record carries the closure flip parities in its high cut fields
  logic [NUM_SEAM_ENGINES-1:0] outcome_cut_q;
  logic [NUM_SEAM_ENGINES-1:0] byproduct_q;
  logic [NUM_SEAM_ENGINES-1:0][1:0] closure_q;

  for (genvar e = 0; e < NUM_SEAM_ENGINES; e++) begin : g_commit
    graph_e measured;

    assign measured = job_q[e].vertical ? GRAPH_X : GRAPH_Z;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outcome_cut_q[e] <= 1'b0;
        byproduct_q[e]   <= 1'b0;
        closure_q[e]     <= '0;
      end else if (seam_sched_commit_valid_i[e]) begin
        outcome_cut_q[e] <= seam_sched_commit_i[e].offset_parity[measured];
        byproduct_q[e]   <= seam_sched_commit_i[e].cut_parity[!measured];
        closure_q[e][0]  <= seam_sched_commit_i[e].cut_high[!measured];
        closure_q[e][1]  <= seam_sched_commit_i[e].cut_high_late[!measured];
      end
    end

    assign sched_seam_commit_ready_o[e] = 1'b1;
  end

  assign dispatch_seam_taken_o = dispatch;
  assign dispatch_seam_flight_o = flight_entry_q;
  assign dispatch_seam_outcome_cut_o = outcome_cut_q;
  assign dispatch_seam_byproduct_o = byproduct_q;
  assign dispatch_seam_closure_o = closure_q;

  logic unused_commit;
  assign unused_commit = ^seam_sched_commit_i;

endmodule
