// Frame unit park queue test

module tb_frame_park;
  import psc_pkg::*;
  import psc_frame_pkg::*;

  localparam int unsigned CountW = $clog2(FRAME_PARK_DEPTH + 1);
  localparam int unsigned Cycles = 40000;

  // Rounds span at most this many behind the newest, as the ring allows
  localparam int unsigned SpanRounds = 63;

  logic clk;
  logic rst_n;
  logic push;
  frame_park_t push_data;
  logic pop;
  frame_park_t head;
  round_t head_before;
  logic empty;
  logic [CountW-1:0] count;
  logic replace_valid;
  frame_park_t replace_data;
  logic replace_hit;

  int unsigned checks;
  int unsigned errors;
  int unsigned replaces;
  int unsigned replace_hits;
  int unsigned max_count;
  int unsigned seed;

  psc_frame_park u_park (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_i(push),
      .data_i(push_data),
      .pop_i(pop),
      .data_o(head),
      .round_before_o(head_before),
      .empty_o(empty),
      .count_o(count),
      .replace_valid_i(replace_valid),
      .replace_i(replace_data),
      .replace_hit_o(replace_hit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference queue of whole events
  frame_park_t model[$];
  round_t newest_round;

  function automatic void expect_equal(input string what, input logic [63:0] seen,
                                       input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: saw %h, expected %h", what, seen, expected);
    end
  endfunction

  // Compare the queue's outputs with the reference between edges
  task automatic check_outputs(input string when);
    round_t round_before;
    expect_equal({when, " empty"}, 64'(empty), 64'(model.size() == 0));
    expect_equal({when, " count"}, 64'(count), 64'(model.size()));
    if (model.size() != 0) begin
      round_before = model[0].round - round_t'(1);
      expect_equal({when, " head"}, 64'(head), 64'(model[0]));
      expect_equal({when, " round before the head"}, 64'(head_before), 64'(round_before));
    end
  endtask

  // Draw the next event, one to three rounds after the newest
  function automatic frame_park_t next_event();
    frame_park_t word;
    newest_round = newest_round + round_t'($urandom_range(1, 3));
    word.alloc   = 1'($urandom_range(0, 1));
    word.round   = newest_round;
    word.basis   = ($urandom_range(0, 1) != 0) ? BASIS_X : BASIS_Z;
    word.erased  = ($urandom_range(0, 7) == 0);
    word.parity  = 2'($urandom_range(0, 3));
    return word;
  endfunction

  // Drive one cycle: a push, a pop, both, or a repeated event alone, as the intake stage does
  task automatic step();
    int unsigned choice;
    int unsigned target;
    logic behind;
    frame_park_t word;

    push = 1'b0;
    pop = 1'b0;
    replace_valid = 1'b0;
    push_data = '0;
    replace_data = '0;

    // Release the head once the next round would leave the ring's span
    behind = (model.size() != 0) &&
        ((newest_round + round_t'(3) - model[0].round) > round_t'(SpanRounds));
    choice = $urandom_range(0, 99);

    if (model.size() != 0 && choice < 15) begin
      // Repeat a held event, or an event that is not held
      replaces++;
      target = $urandom_range(0, model.size() - 1);
      word   = model[target];
      if ($urandom_range(0, 3) == 0) begin
        word.round = word.round + round_t'(1);
      end
      word.erased = ($urandom_range(0, 3) == 0);
      word.parity = 2'($urandom_range(0, 3));
      word.basis = ($urandom_range(0, 1) != 0) ? BASIS_X : BASIS_Z;
      replace_valid = 1'b1;
      replace_data = word;
    end else begin
      pop = (model.size() != 0) &&
          (behind || (model.size() == FRAME_PARK_DEPTH) || ($urandom_range(0, 99) < 40));
      push = !behind && ((model.size() < FRAME_PARK_DEPTH) || pop) && ($urandom_range(0, 99) < 55);
      if (push) begin
        push_data = next_event();
      end
    end

    #1;

    // A repeated event hits the held entry of the same kind and round
    if (replace_valid) begin
      logic expected_hit;
      expected_hit = 1'b0;
      foreach (model[i]) begin
        if ((model[i].alloc == replace_data.alloc) && (model[i].round == replace_data.round)) begin
          expected_hit = 1'b1;
        end
      end
      expect_equal("replace hit", 64'(replace_hit), 64'(expected_hit));
    end

    @(posedge clk);
    #1;

    // Update the reference
    if (replace_valid) begin
      foreach (model[i]) begin
        if ((model[i].alloc == replace_data.alloc) && (model[i].round == replace_data.round)) begin
          model[i].erased = model[i].erased || replace_data.erased;
          model[i].parity = replace_data.parity;
          replace_hits++;
        end
      end
    end
    if (pop) begin
      void'(model.pop_front());
    end
    if (push) begin
      model.push_back(push_data);
    end
    if (model.size() > max_count) begin
      max_count = model.size();
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    replaces = 0;
    replace_hits = 0;
    max_count = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // Start below the wrap of the round counter, so that the run crosses it
    newest_round = round_t'(-2 * int'(Cycles) / 3) + round_t'($urandom_range(0, 255));
    push = 1'b0;
    pop = 1'b0;
    replace_valid = 1'b0;
    push_data = '0;
    replace_data = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    check_outputs("after reset");

    $display("tb_frame_park: %0d cycles of pushes, pops and repeated events, seed %0d", Cycles,
             seed);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      step();
      check_outputs($sformatf("cycle %0d", cycle));
      if (cycle % 10000 == 9999) begin
        $display("tb_frame_park: %0d cycles, %0d checks, %0d held at most", cycle + 1, checks,
                 max_count);
      end
    end

    // Fill the queue to its depth within the span
    $display("tb_frame_park: filling the queue");
    while (model.size() < FRAME_PARK_DEPTH) begin
      push = 1'b1;
      pop = 1'b0;
      replace_valid = 1'b0;
      push_data = next_event();
      @(posedge clk);
      #1;
      model.push_back(push_data);
      check_outputs("fill");
    end
    push = 1'b0;
    max_count = model.size();

    $display("tb_frame_park: %0d repeated events, %0d hits, %0d held at most", replaces,
             replace_hits, max_count);
    if (replace_hits == 0 || max_count != FRAME_PARK_DEPTH) begin
      errors++;
      $error("the run did not reach a hit and a full queue");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks", errors, checks);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
