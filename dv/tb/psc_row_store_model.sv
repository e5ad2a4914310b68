// Detector ring read model

module psc_row_store_model
  import psc_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 8
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     dec_store_req_valid_i,
    output logic     store_dec_req_ready_o,
    input  row_req_t dec_store_req_i,
    output logic     store_dec_rsp_valid_o,
    output row_rsp_t store_dec_rsp_o
);

  typedef struct {
    longint unsigned due;
    row_rsp_t rsp;
  } pending_t;

  logic [WORD_W-1:0] rows[RING_SLOTS][ROW_WORDS];
  bit slot_open[RING_SLOTS];
  pending_t pending[$];
  longint unsigned cycle;
  longint unsigned last_due;
  int unsigned outstanding;

  // Settings
  int unsigned latency_max;
  int unsigned stall_percent;

  // Counts read by the testbench
  int unsigned errors;
  int unsigned reads;
  int unsigned empty_reads;
  int unsigned max_outstanding_seen;

  // Uncorrectable response plan: the Nth read from now, 0 for none
  int unsigned corrupt_countdown;
  bit corrupt_done;

  initial begin
    latency_max = 4;
    stall_percent = 25;
    errors = 0;
    reads = 0;
    empty_reads = 0;
    max_outstanding_seen = 0;
    corrupt_countdown = 0;
    corrupt_done = 1'b0;
    cycle = 0;
    last_due = 0;
    outstanding = 0;
    foreach (slot_open[s]) begin
      slot_open[s] = 1'b0;
    end
  end

  function automatic void write_row(input logic [SLOT_W-1:0] slot,
                                    input logic [WORD_W-1:0] words[ROW_WORDS]);
    foreach (words[k]) begin
      rows[slot][k] = words[k];
    end
  endfunction

  // Open exactly the slots of one window for reading
  function automatic void open_window(input round_t first_round, input int unsigned num_layers);
    foreach (slot_open[s]) begin
      slot_open[s] = 1'b0;
    end
    for (int unsigned l = 0; l < num_layers; l++) begin
      slot_open[SLOT_W'(first_round+round_t'(l))] = 1'b1;
    end
  endfunction

  function automatic void corrupt_read(input int unsigned countdown);
    corrupt_countdown = countdown;
    corrupt_done = 1'b0;
  endfunction

  // Accept requests, answer in order after 1 to latency_max cycles
  always @(posedge clk_i or negedge rst_ni) begin
    row_header_t header;
    pending_t entry;
    int unsigned latency;
    if (!rst_ni) begin
      pending.delete();
      outstanding = 0;
      store_dec_req_ready_o <= 1'b0;
      store_dec_rsp_valid_o <= 1'b0;
      store_dec_rsp_o <= '0;
      cycle = cycle + 1;
      last_due = cycle;
    end else begin
      cycle = cycle + 1;

      // Take the request of the cycle that ended
      if (dec_store_req_valid_i !== 1'b0 && dec_store_req_valid_i !== 1'b1) begin
        $display("ERROR: %0t: store request valid is %b", $time, dec_store_req_valid_i);
        errors++;
      end
      if (store_dec_rsp_valid_o) begin
        outstanding--;
      end
      if (dec_store_req_valid_i === 1'b1 && store_dec_req_ready_o) begin
        reads++;
        outstanding++;
        if (outstanding > max_outstanding_seen) begin
          max_outstanding_seen = outstanding;
        end
        if (outstanding > MAX_OUTSTANDING) begin
          $display("ERROR: %0t: %0d row reads outstanding, limit %0d", $time, outstanding,
                   MAX_OUTSTANDING);
          errors++;
        end
        if ($isunknown(dec_store_req_i)) begin
          $display("ERROR: %0t: store request has unknown bits %h", $time, dec_store_req_i);
          errors++;
        end else if (!slot_open[dec_store_req_i.slot]) begin
          $display("ERROR: %0t: read of slot %0d outside the window", $time, dec_store_req_i.slot);
          errors++;
        end
        entry.rsp.data = rows[dec_store_req_i.slot][dec_store_req_i.word];
        entry.rsp.uncorrectable = 1'b0;
        header = row_header_t'(rows[dec_store_req_i.slot][ROW_WORD_HEADER]);
        if (dec_store_req_i.word != ROW_WORD_W'(ROW_WORD_HEADER) && !header.summary[dec_store_req_i.word]) begin
          empty_reads++;
        end
        if (corrupt_countdown != 0) begin
          corrupt_countdown--;
          if (corrupt_countdown == 0) begin
            entry.rsp.uncorrectable = 1'b1;
            entry.rsp.data = entry.rsp.data ^ WORD_W'($urandom | 1);
            corrupt_done = 1'b1;
          end
        end
        latency = $urandom_range(latency_max, 1);
        entry.due = cycle - 1 + longint'(latency);
        if (entry.due <= last_due) begin
          entry.due = last_due + 1;
        end
        last_due = entry.due;
        pending.push_back(entry);
      end

      // Drive the response and the ready of the next cycle
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        entry = pending.pop_front();
        store_dec_rsp_valid_o <= 1'b1;
        store_dec_rsp_o <= entry.rsp;
      end else begin
        store_dec_rsp_valid_o <= 1'b0;
        store_dec_rsp_o <= row_rsp_t'({1'b0, WORD_W'($urandom)});
      end
      store_dec_req_ready_o <= ($urandom_range(99) >= stall_percent);
    end
  end

endmodule
