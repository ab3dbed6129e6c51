// =============================================================================
// tb_wait.sv : sdw_sched_wait testbench against per-book queues
// =============================================================================

module tb_wait;
  import sdw_pkg::*;

  localparam int unsigned Depth = 32;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned EventW = $bits(level_event_t);
  localparam int unsigned RawWords = (EventW + 31) / 32;
  localparam int unsigned RandomCycles = 6000;

  logic                        clk;
  logic                        rst_n;
  logic                        push_valid;
  level_event_t                push_event;
  logic                        push_front;
  logic         [NumBooks-1:0] book_ready;
  logic                        prefer_valid;
  book_t                       prefer_book;
  logic                        head_valid;
  book_t                       head_book;
  level_event_t                head_event;
  logic                        pop;
  logic         [NumBooks-1:0] book_waiting;
  logic         [    IndexW:0] free_count;

  sdw_sched_wait #(
      .Depth(Depth)
  ) u_wait (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_wait_push_valid  (push_valid),
      .sched_wait_push_event  (push_event),
      .sched_wait_push_front  (push_front),
      .sched_wait_book_ready  (book_ready),
      .sched_wait_prefer_valid(prefer_valid),
      .sched_wait_prefer_book (prefer_book),
      .wait_sched_head_valid  (head_valid),
      .wait_sched_head_book   (head_book),
      .wait_sched_head_event  (head_event),
      .sched_wait_pop         (pop),
      .wait_sched_book_waiting(book_waiting),
      .wait_sched_free        (free_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  typedef struct {
    level_event_t data;
    int unsigned  id;
  } waiting_t;

  waiting_t    book_queue        [NumBooks][$];
  int unsigned next_id;
  int unsigned stored;
  int          rotate;
  logic        expect_valid;
  book_t       expect_book;
  waiting_t    expect_head;
  int unsigned case_errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned full_cycles;
  int unsigned front_pushes;
  int unsigned same_book_cycles;
  waiting_t    last_popped;
  logic        last_popped_valid;

  function automatic level_event_t random_event(input book_t book);
    // The raw words are wider than an event
    /* verilator lint_off UNUSEDSIGNAL */
    logic         [RawWords*32-1:0] raw;
    /* verilator lint_on UNUSEDSIGNAL */
    level_event_t                   data;

    for (int w = 0; w < RawWords; w++) begin
      raw[w*32+:32] = $urandom;
    end
    data         = level_event_t'(raw[EventW-1:0]);
    data.ev.book = book;
    return data;
  endfunction

  function automatic void fail(input string text);
    if (case_errors < 10) begin
      $display("FAIL %0t: %s", $time, text);
    end
    case_errors++;
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < NumBooks; b++) begin
      book_queue[b].delete();
    end
    stored            = 0;
    rotate            = 0;
    expect_valid      = 1'b0;
    last_popped_valid = 1'b0;
  endfunction

  // Outputs after the previous cycle's inputs
  function automatic void check_outputs();
    if (head_valid !== expect_valid) begin
      fail($sformatf("head valid %b, expected %b", head_valid, expect_valid));
    end else if (expect_valid) begin
      if (head_book !== expect_book) begin
        fail($sformatf("head book %0d, expected %0d", head_book, expect_book));
      end
      if (head_event !== expect_head.data) begin
        fail($sformatf("head event is not entry %0d", expect_head.id));
      end
    end
    if (32'(free_count) != Depth - stored) begin
      fail($sformatf("free %0d, expected %0d", free_count, Depth - stored));
    end
    for (int b = 0; b < NumBooks; b++) begin
      if (book_waiting[b] !== (book_queue[b].size() != 0)) begin
        fail($sformatf("book %0d waiting flag %b", b, book_waiting[b]));
      end
    end
  endfunction

  // One cycle: check, drive, and advance the model
  task automatic step(input logic do_push, input logic do_front, input level_event_t data,
                      input logic [NumBooks-1:0] ready, input logic do_prefer, input book_t prefer,
                      input logic do_pop);
    int unsigned pushed_id;
    book_t       pushed_book;
    logic        found;

    check_outputs();
    if (stored == Depth) full_cycles++;
    if (do_push && do_front) front_pushes++;
    if (do_push && do_pop && (data.ev.book == expect_book)) same_book_cycles++;

    push_valid   = do_push;
    push_front   = do_front;
    push_event   = data;
    book_ready   = ready;
    prefer_valid = do_prefer;
    prefer_book  = prefer;
    pop          = do_pop;

    if (do_pop) begin
      if (!expect_valid || (book_queue[expect_book].size() == 0) ||
          (book_queue[expect_book][0].id != expect_head.id)) begin
        fail("testbench popped an entry that is not a book's oldest");
      end else begin
        last_popped       = book_queue[expect_book].pop_front();
        last_popped_valid = 1'b1;
        stored--;
        rotate = (int'(expect_book) + 1) % NumBooks;
      end
    end

    pushed_id   = next_id;
    pushed_book = data.ev.book;
    if (do_push) begin
      waiting_t entry;
      entry.data = data;
      entry.id   = next_id++;
      if (do_front) book_queue[pushed_book].push_front(entry);
      else book_queue[pushed_book].push_back(entry);
      stored++;
    end

    // Next head: the preferred book, else the first offered book from the
    // rotation point. A book whose oldest entry arrived this cycle waits.
    expect_valid = 1'b0;
    found        = 1'b0;
    if (do_prefer && ready[prefer] && (book_queue[prefer].size() != 0) &&
        !(do_push && (book_queue[prefer][0].id == pushed_id))) begin
      expect_valid = 1'b1;
      expect_book  = prefer;
      found        = 1'b1;
    end
    for (int step_index = 0; step_index < NumBooks; step_index++) begin
      book_t b;
      b = book_t'((rotate + step_index) % NumBooks);
      if (!found && ready[b] && (book_queue[b].size() != 0) &&
          !(do_push && (book_queue[b][0].id == pushed_id))) begin
        expect_valid = 1'b1;
        expect_book  = b;
        found        = 1'b1;
      end
    end
    if (expect_valid) begin
      expect_head = book_queue[expect_book][0];
    end

    @(negedge clk);
  endtask

  task automatic idle(input int cycles, input logic [NumBooks-1:0] ready);
    repeat (cycles) step(1'b0, 1'b0, '0, ready, 1'b0, '0, 1'b0);
  endtask

  task automatic push_one(input book_t book, input logic front, input logic [NumBooks-1:0] ready);
    step(1'b1, front, random_event(book), ready, 1'b0, '0, 1'b0);
  endtask

  task automatic reset_all();
    rst_n        = 1'b0;
    push_valid   = 1'b0;
    push_front   = 1'b0;
    push_event   = '0;
    book_ready   = '0;
    prefer_valid = 1'b0;
    prefer_book  = '0;
    pop          = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_case();
    case_errors      = 0;
    full_cycles      = 0;
    front_pushes     = 0;
    same_book_cycles = 0;
    reset_all();
  endtask

  function automatic void finish_case(input string name);
    check_outputs();
    $display("case %s: %0d full cycles, %0d front pushes, %0d push and pop of one book", name,
             full_cycles, front_pushes, same_book_cycles);
    if (case_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL case %s: %0d errors", name, case_errors);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic case_full();
    start_case();
    for (int e = 0; e < Depth; e++) begin
      push_one(book_t'(e % 3), 1'b0, '0);
    end
    check_outputs();
    if (free_count != '0) fail($sformatf("full buffer shows %0d free", free_count));
    idle(2, '1);
    while (stored != 0) begin
      step(1'b0, 1'b0, '0, '1, 1'b0, '0, expect_valid);
    end
    idle(2, '1);
    if (32'(free_count) != Depth) fail("drained buffer is not all free");
    finish_case("full");
  endtask

  // A pop and a tail push of one book in one cycle keep the book's order
  task automatic case_push_pop_one_book();
    start_case();
    push_one(4'd5, 1'b0, '0);
    push_one(4'd5, 1'b0, '0);
    idle(1, 16'h0020);
    for (int n = 0; n < 20; n++) begin
      step(1'b1, 1'b0, random_event(4'd5), 16'h0020, 1'b0, '0, expect_valid);
    end
    while (stored != 0) begin
      step(1'b0, 1'b0, '0, 16'h0020, 1'b0, '0, expect_valid);
    end
    finish_case("push_pop_one_book");
  endtask

  // The book's last entry leaves as a push of the book arrives. The book
  // stays waiting and its new entry is offered the cycle after next.
  task automatic case_last_popped_with_push();
    start_case();
    push_one(4'd9, 1'b0, '0);
    idle(1, 16'h0200);
    if (!expect_valid) fail("single entry not offered");
    step(1'b1, 1'b0, random_event(4'd9), 16'h0200, 1'b0, '0, 1'b1);
    check_outputs();
    if (!book_waiting[9]) fail("book lost its waiting flag");
    if (head_valid) fail("entry pushed in the pop cycle offered at once");
    idle(1, 16'h0200);
    if (!head_valid || (head_book != 4'd9)) fail("new entry not offered");
    step(1'b0, 1'b0, '0, 16'h0200, 1'b0, '0, 1'b1);
    idle(1, 16'h0200);
    if (book_waiting[9]) fail("emptied book still waiting");
    finish_case("last_popped_with_push");
  endtask

  // A replayed head that meets a new stop goes back in front of its book
  task automatic case_replay_front();
    start_case();
    for (int e = 0; e < 4; e++) push_one(4'd2, 1'b0, '0);
    idle(1, 16'h0004);
    for (int n = 0; n < 8; n++) begin
      step(1'b0, 1'b0, '0, 16'h0004, 1'b0, '0, 1'b1);
      step(1'b1, 1'b1, last_popped.data, 16'h0000, 1'b0, '0, 1'b0);
      idle(1, 16'h0004);
    end
    while (stored != 0) begin
      step(1'b0, 1'b0, '0, 16'h0004, 1'b0, '0, expect_valid);
    end
    finish_case("replay_front");
  endtask

  // The preferred book goes first, others take turns, and books that are
  // not ready are never offered
  task automatic case_prefer_and_ready();
    start_case();
    for (int e = 0; e < 3 * NumBooks; e++) begin
      if (stored < Depth) push_one(book_t'($urandom_range(NumBooks - 1)), 1'b0, '0);
    end
    for (int n = 0; n < 200; n++) begin
      logic [NumBooks-1:0] ready;
      ready = 16'($urandom);
      step(1'b0, 1'b0, '0, ready, $urandom_range(1) == 1, book_t'($urandom),
           expect_valid && ($urandom_range(2) != 0));
    end
    finish_case("prefer_and_ready");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic case_random(input string name, input int push_percent, input int pop_percent,
                             input int front_percent, input int ready_percent,
                             input int books_used);
    logic [NumBooks-1:0] ready;
    start_case();
    ready = '1;
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      logic         do_push;
      logic         do_front;
      logic         do_pop;
      book_t        book;
      book_t        prefer;
      level_event_t data;

      if ($urandom_range(7) == 0) begin
        for (int b = 0; b < NumBooks; b++) begin
          ready[b] = $urandom_range(99) < ready_percent;
        end
      end

      do_pop   = expect_valid && ($urandom_range(99) < pop_percent);
      do_push  = (stored < Depth) && ($urandom_range(99) < push_percent);
      do_front = do_push && ($urandom_range(99) < front_percent);
      book     = book_t'($urandom_range(books_used - 1));
      data     = random_event(book);

      // A replay stopped again: the event popped last cycle goes back in front
      if (do_front && last_popped_valid && ($urandom_range(1) == 0)) begin
        data = last_popped.data;
        book = data.ev.book;
      end
      if (do_pop && do_front && (book == expect_book)) begin
        do_front = 1'b0;
      end
      last_popped_valid = 1'b0;

      // Occasionally a reset in mid-traffic
      if ($urandom_range(1999) == 0) begin
        reset_all();
        continue;
      end

      prefer = book_t'($urandom_range(books_used - 1));
      step(do_push, do_front, data, ready, $urandom_range(3) != 0, prefer, do_pop);
    end
    finish_case(name);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n   = 1'b0;
    passed  = 0;
    failed  = 0;
    next_id = 0;
    @(negedge clk);

    case_full();
    case_push_pop_one_book();
    case_last_popped_with_push();
    case_replay_front();
    case_prefer_and_ready();
    case_random("random_balanced", 50, 50, 10, 70, NumBooks);
    case_random("random_filling", 70, 35, 10, 50, NumBooks);
    case_random("random_few_books", 60, 50, 20, 60, 3);
    case_random("random_all_ready", 55, 60, 5, 100, NumBooks);

    $display("wait: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
