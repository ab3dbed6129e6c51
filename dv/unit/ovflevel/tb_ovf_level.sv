// =============================================================================
// tb_ovf_level.sv : sdw_sched_ovf_level testbench against a count model
// =============================================================================

module tb_ovf_level;
  import sdw_pkg::*;

  localparam int unsigned LevelW = OvfIdxW + 1;
  localparam int unsigned Latency = 1;
  localparam int unsigned FieldMax = (1 << LevelW) - 1;
  localparam int unsigned RandomCycles = 20000;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 record_valid;
  book_t                                record_book;
  logic                                 record_clear;
  logic  [NumBookSides-1:0][LevelW-1:0] side_levels;
  logic  [      LevelW-1:0]             high_water;

  sdw_sched_ovf_level u_ovf_level (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_ovf_level_record_valid(record_valid),
      .sched_ovf_level_record_book (record_book),
      .sched_ovf_level_record_clear(record_clear),
      .sched_ovf_level_side_levels (side_levels),
      .ovf_level_regs_high_water   (high_water)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  int unsigned side_count  [NumBookSides];
  int unsigned book_count  [    NumBooks];
  int unsigned model_high;
  int unsigned history     [           $];
  int unsigned case_errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned records;

  function automatic int unsigned stored_levels();
    int unsigned total = 0;
    foreach (side_count[s]) total += side_count[s];
    return total;
  endfunction

  // One cycle: check the output, drive a record, advance the model
  task automatic step(input logic valid, input book_t book, input logic clear);
    int unsigned total;

    if (32'(high_water) != history[0]) begin
      if (case_errors < 10) begin
        $display("FAIL %0t: high water %0d, expected %0d", $time, high_water, history[0]);
      end
      case_errors++;
    end
    void'(history.pop_front());

    record_valid = valid;
    record_book  = book;
    record_clear = clear;
    for (int s = 0; s < NumBookSides; s++) begin
      side_levels[s] = LevelW'(side_count[s]);
    end

    if (valid) begin
      records++;
      book_count[book] = clear ? 0 : side_count[2*book] + side_count[2*book+1];
      total = 0;
      foreach (book_count[b]) total += book_count[b];
      if (total > FieldMax) total = FieldMax;
      if (total > model_high) model_high = total;
    end
    history.push_back(model_high);

    @(negedge clk);
  endtask

  task automatic reset_all();
    rst_n        = 1'b0;
    record_valid = 1'b0;
    record_book  = '0;
    record_clear = 1'b0;
    side_levels  = '0;
    foreach (side_count[s]) side_count[s] = 0;
    foreach (book_count[b]) book_count[b] = 0;
    model_high = 0;
    history.delete();
    repeat (Latency) history.push_back(0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_case();
    case_errors = 0;
    records     = 0;
    reset_all();
  endtask

  task automatic finish_case(input string name);
    repeat (Latency) step(1'b0, '0, 1'b0);
    $display("case %s: %0d records, high water %0d", name, records, model_high);
    if (case_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL case %s: %0d errors", name, case_errors);
    end
  endtask

  // Move one level into or out of a random side, keeping the store's size
  function automatic void wander(input int books_used);
    book_side_t side;
    side = book_side_t'($urandom_range(2 * books_used - 1));
    if (($urandom_range(1) == 0) && (stored_levels() < OvfEntries)) begin
      side_count[side]++;
    end else if (side_count[side] != 0) begin
      side_count[side]--;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_random(input string name, input int books_used, input int clear_percent);
    start_case();
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      repeat ($urandom_range(3)) wander(books_used);
      step($urandom_range(2) == 0, book_t'($urandom_range(books_used - 1)), $urandom_range(99
           ) < clear_percent);
      if ($urandom_range(4999) == 0) begin
        reset_all();
      end
    end
    finish_case(name);
  endtask

  // The whole store moves from book to book, each taking a record while it
  // holds it, so the logical sum passes the register field
  task automatic case_saturate();
    start_case();
    for (int b = 0; b < 3; b++) begin
      foreach (side_count[s]) side_count[s] = 0;
      side_count[2*b+1] = OvfEntries;
      step(1'b1, book_t'(b), 1'b0);
      step(1'b0, '0, 1'b0);
    end
    if (model_high != FieldMax) begin
      $display("FAIL saturate: model high water %0d", model_high);
      case_errors++;
    end
    finish_case("saturate");
  endtask

  // A clear's record drops its book's count, and the high water stays
  task automatic case_clear();
    start_case();
    side_count[6] = 40;
    side_count[7] = 30;
    step(1'b1, 4'd3, 1'b0);
    step(1'b1, 4'd3, 1'b1);
    side_count[6] = 0;
    side_count[7] = 0;
    side_count[8] = 50;
    step(1'b1, 4'd4, 1'b0);
    step(1'b0, '0, 1'b0);
    finish_case("clear");
  endtask

  initial begin
    rst_n  = 1'b0;
    passed = 0;
    failed = 0;
    @(negedge clk);

    case_clear();
    case_saturate();
    case_random("random_all_books", NumBooks, 5);
    case_random("random_two_books", 2, 20);

    $display("ovflevel: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
