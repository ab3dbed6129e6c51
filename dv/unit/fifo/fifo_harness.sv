// =============================================================================
// fifo_harness.sv : one FIFO size against a queue model
// =============================================================================

module fifo_harness #(
  parameter  int unsigned WIDTH  = 8,
  parameter  int unsigned DEPTH  = 4,
  parameter  int unsigned SALT   = 0,
  parameter  bit          GUARD  = 1'b0,
  localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
  input  logic        clk,
  input  int unsigned seed,
  output logic        done,
  output int          passed,
  output int          failed
);

  localparam int unsigned RandomCycles = 4000;
  localparam int unsigned MaxReports = 8;

  typedef logic [WIDTH-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic               rst_n;
  logic               push;
  word_t              push_data;
  logic               pop;
  word_t              pop_data;
  logic               empty;
  logic               full;
  logic  [LevelW-1:0] level;

  sdw_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .full     (full),
    .level    (level)
  );

  // ---------------------------------------------------------------------------
  // Model and random source
  // ---------------------------------------------------------------------------
  word_t        model           [$];
  logic  [63:0] rng_state;
  int           errors;
  int           checks;
  int           full_seen;
  int           empty_push_seen;
  int           both_seen;
  int           guard_seen;

  function automatic logic [63:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int chunk = 0; chunk < WIDTH; chunk += 64) begin
      logic [63:0] bits;
      bits = next_random();
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        if (chunk + bit_index < WIDTH) begin
          word[chunk+bit_index] = bits[bit_index];
        end
      end
    end
    return word;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (next_random() % 100) < 64'(percent);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic report(input string case_name, input string what, input logic [511:0] expected,
                        input logic [511:0] actual);
    errors++;
    if (errors <= MaxReports) begin
      $display("FAIL fifo W=%0d D=%0d %s: %s expected %0h got %0h at %0t", WIDTH, DEPTH, case_name,
               what, expected, actual, $time);
    end
  endtask

  task automatic check_outputs(input string case_name);
    checks++;
    if (empty !== (model.size() == 0)) begin
      report(case_name, "empty", 512'(model.size() == 0), 512'(empty));
    end
    if (full !== (model.size() == DEPTH)) begin
      report(case_name, "full", 512'(model.size() == DEPTH), 512'(full));
    end
    if (level !== LevelW'(model.size())) begin
      report(case_name, "level", 512'(model.size()), 512'(level));
    end
    if ((model.size() != 0) && (pop_data !== model[0])) begin
      report(case_name, "head", 512'(model[0]), 512'(pop_data));
    end
  endtask

  // One clock cycle from one falling edge to the next. Requests the model
  // cannot take are withheld, because the checker forbids them. With GUARD
  // set they are made anyway, and the model drops a push while full and a pop
  // while empty. That build leaves the checker out.
  task automatic cycle(input string case_name, input bit want_push, input bit want_pop);
    bit    do_push;
    bit    do_pop;
    word_t data;

    do_push   = want_push && (model.size() < DEPTH);
    do_pop    = want_pop && (model.size() != 0);
    data      = random_word();
    push      = GUARD ? want_push : do_push;
    pop       = GUARD ? want_pop : do_pop;
    push_data = data;

    if (model.size() == DEPTH) full_seen++;
    if (do_push && (model.size() == 0)) empty_push_seen++;
    if (do_push && do_pop) both_seen++;
    if ((push && !do_push) || (pop && !do_pop)) guard_seen++;

    @(negedge clk);
    if (do_pop) void'(model.pop_front());
    if (do_push) model.push_back(data);
    check_outputs(case_name);
  endtask

  task automatic begin_case();
    errors          = 0;
    checks          = 0;
    full_seen       = 0;
    empty_push_seen = 0;
    both_seen       = 0;
    guard_seen      = 0;
  endtask

  // A case also fails when the traffic it is meant to produce did not occur
  task automatic end_case(input string case_name, input bit exercised);
    if (!exercised) begin
      errors++;
      $display("FAIL fifo W=%0d D=%0d %s: intended traffic not produced", WIDTH, DEPTH, case_name);
    end
    if (errors == 0) begin
      passed++;
      $display("PASS fifo W=%0d D=%0d %s (%0d checks)", WIDTH, DEPTH, case_name, checks);
    end else begin
      failed++;
      $display("FAIL fifo W=%0d D=%0d %s (%0d errors in %0d checks)", WIDTH, DEPTH, case_name,
               errors, checks);
    end
  endtask

  task automatic apply_reset();
    // Reset is asserted between clock edges and released after a falling edge
    #0.3;
    rst_n = 1'b0;
    model.delete();
    #0.1;
    check_outputs("reset");
    repeat (2) @(negedge clk);
    check_outputs("reset");
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  initial begin
    done      = 1'b0;
    passed    = 0;
    failed    = 0;
    rst_n     = 1'b1;
    push      = 1'b0;
    pop       = 1'b0;
    push_data = '0;
    #0.1;
    rst_n     = 1'b0;
    rng_state = {32'h9e37_79b9, seed} ^ 64'(SALT) * 64'h0000_0100_0000_01b3;
    if (rng_state == '0) rng_state = 64'h1;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill to full, then drain to empty
    begin_case();
    check_outputs("fill_drain");
    for (int step = 0; step < DEPTH; step++) cycle("fill_drain", 1'b1, 1'b0);
    if (!full) report("fill_drain", "full after fill", 512'(1), 512'(full));
    for (int step = 0; step < DEPTH; step++) cycle("fill_drain", 1'b0, 1'b1);
    if (!empty) report("fill_drain", "empty after drain", 512'(1), 512'(empty));
    end_case("fill_drain", 1'b1);

    // Push and pop together at every level from 1 to full minus one
    if (DEPTH > 1) begin
      begin_case();
      for (int fill = 1; fill < DEPTH; fill++) begin
        while (model.size() < fill) cycle("same_cycle", 1'b1, 1'b0);
        repeat (DEPTH + 1) cycle("same_cycle", 1'b1, 1'b1);
      end
      while (model.size() != 0) cycle("same_cycle", 1'b0, 1'b1);
      end_case("same_cycle", both_seen > 0);
    end

    // Random mixes near full, balanced and near empty
    begin_case();
    repeat (RandomCycles) cycle("random_full", chance(80), chance(35));
    end_case("random_full", full_seen > 0);

    begin_case();
    repeat (RandomCycles) cycle("random_balanced", chance(50), chance(50));
    end_case("random_balanced", (DEPTH < 2) || (both_seen > 0));

    begin_case();
    repeat (RandomCycles) cycle("random_empty", chance(35), chance(80));
    end_case("random_empty", empty_push_seen > 0);

    // Push while full, alone and with a pop, then pop while empty, alone and
    // with a push
    if (GUARD) begin
      begin_case();
      while (model.size() < DEPTH) cycle("guard", 1'b1, 1'b0);
      repeat (2) cycle("guard", 1'b1, 1'b0);
      cycle("guard", 1'b1, 1'b1);
      while (model.size() < DEPTH) cycle("guard", 1'b1, 1'b0);
      while (model.size() != 0) cycle("guard", 1'b0, 1'b1);
      repeat (2) cycle("guard", 1'b0, 1'b1);
      cycle("guard", 1'b1, 1'b1);
      while (model.size() != 0) cycle("guard", 1'b0, 1'b1);
      end_case("guard", guard_seen >= 6);
    end

    // Reset with entries held, then push in the first cycle after it
    begin_case();
    while (model.size() < (DEPTH + 1) / 2) cycle("reset_mid", 1'b1, chance(20));
    apply_reset();
    cycle("reset_mid", 1'b1, 1'b0);
    repeat (RandomCycles / 4) cycle("reset_mid", chance(60), chance(50));
    end_case("reset_mid", 1'b1);

    push = 1'b0;
    pop  = 1'b0;
    done = 1'b1;
  end

endmodule
