// =============================================================================
// tb_ingress.sv : ingress hold, clear wait and check testbench
// =============================================================================

module tb_ingress;
  import sdw_pkg::*;

  localparam int unsigned HoldEntries = 8;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic       [   BeatW-1:0] s_axis_tdata;
  logic                      init_done;
  logic                      room;
  logic                      start;
  logic                      valid_s0;
  event_t                    event_s0;
  epoch_t     [NumBooks-1:0] epochs;
  stale_req_t                ordtab_stale;
  stale_req_t                sched_stale;
  logic       [NumBooks-1:0] clear_block;
  logic       [NumBooks-1:0] sched_block;
  logic       [NumBooks-1:0] regs_stale;
  logic                      regs_accept;
  logic                      regs_clear_wait;

  sdw_ingress u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .ordtab_ingress_init_done  (init_done),
      .egress_ingress_room       (room),
      .ingress_egress_start      (start),
      .ingress_ordtab_valid_s0   (valid_s0),
      .ingress_ordtab_event_s0   (event_s0),
      .ingress_epochs            (epochs),
      .ordtab_ingress_stale      (ordtab_stale),
      .sched_ingress_stale       (sched_stale),
      .ordtab_ingress_clear_block(clear_block),
      .sched_ingress_block       (sched_block),
      .ingress_regs_stale        (regs_stale),
      .ingress_regs_accept       (regs_accept),
      .ingress_regs_clear_wait   (regs_clear_wait)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Accepted beats wait in arrival order until they start. A start must take
  // the oldest waiting beat of its book, its book must not be blocked, and
  // every older waiting beat of another book must have been blocked in the
  // choosing or the starting cycle, or be held. A beat is held once its own
  // book has been blocked while it waited, or when an older beat of its book
  // is held. The book checks of the specification run here in start order.
  typedef struct {
    in_beat_t beat;
    longint   accepted;
    logic     held;
  } waiting_t;

  waiting_t                waiting       [       $];
  logic     [NumBooks-1:0] block_before;
  logic     [NumBooks-1:0] model_stale;
  logic     [NumBooks-1:0] model_armed;
  seq_t                    model_expected[NumBooks];
  epoch_t                  model_epoch   [NumBooks];
  int                      clears_started[NumBooks];
  int                      starts;
  logic                    accepted;
  logic                    wait_exact;
  logic                    deadline_on;
  logic    [NumBooks-1:0]  deadline_books;
  longint                  slot_blocks   [$];
  int                      late_starts;
  int                      passed;
  int                      failed;
  longint                  cycle;
  longint                  start_parity;

  task automatic fail(input string what);
    failed++;
    if (failed <= 20) $display("ingress: FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      fail(what);
    end
  endtask

  function automatic book_t beat_book(input in_beat_t beat);
    return beat.book[BookW-1:0];
  endfunction

  function automatic logic request_hits(input stale_req_t request, input int book);
    return request.valid && (request.book == book_t'(book)) && (request.epoch == model_epoch[book]);
  endfunction

  task automatic model_reset();
    waiting.delete();
    model_stale  = '0;
    model_armed  = '0;
    block_before = '0;
    for (int b = 0; b < NumBooks; b++) begin
      model_expected[b] = '0;
      model_epoch[b]    = '0;
      clears_started[b] = 0;
    end
  endtask

  // Expected fields of a started beat, then the book state after it
  task automatic model_start(input in_beat_t beat);
    book_t  book;
    logic   is_clear;
    logic   known;
    logic   stale_now;
    logic   exp_drop;
    logic   exp_stale;
    error_e exp_error;
    epoch_t exp_epoch;

    book = beat_book(beat);
    is_clear = beat.event_type[2:0] == 3'(EvClear);
    known = beat.event_type[2:0] inside {3'd1, 3'd2, 3'd3, 3'd4, 3'd5};
    stale_now = model_stale[book] || request_hits(ordtab_stale, book) ||
        request_hits(sched_stale, book);
    exp_drop = 1'b0;
    exp_stale = 1'b0;
    exp_error = ErrNone;
    exp_epoch = model_epoch[book];

    if (is_clear) begin
      exp_epoch         = model_epoch[book] + epoch_t'(1);
      model_epoch[book] = exp_epoch;
      model_stale[book] = 1'b0;
      model_armed[book] = 1'b0;
      clears_started[book]++;
    end else if (stale_now) begin
      exp_drop  = 1'b1;
      exp_stale = 1'b1;
    end else if (model_armed[book] && (beat.seq_num != model_expected[book])) begin
      exp_drop          = 1'b1;
      exp_stale         = 1'b1;
      exp_error         = ErrSeqGap;
      model_stale[book] = 1'b1;
    end else begin
      model_armed[book]    = 1'b1;
      model_expected[book] = beat.seq_num + seq_t'(1);
      if (!known) begin
        exp_drop  = 1'b1;
        exp_error = ErrType;
      end
    end

    check(
        (event_s0.drop == exp_drop) && (event_s0.stale == exp_stale) &&
          (event_s0.error == exp_error) && (event_s0.epoch == exp_epoch),
        $sformatf(
        "book %0d seq %0d: drop %0b stale %0b error %0d epoch %0d, expected %0b %0b %0d %0d",
        book,
        beat.seq_num,
        event_s0.drop,
        event_s0.stale,
        event_s0.error,
        event_s0.epoch,
        exp_drop,
        exp_stale,
        exp_error,
        exp_epoch
        ));
    check(
        (event_s0.book == book) && (event_s0.order_id == beat.order_id) &&
          (event_s0.seq_num == beat.seq_num) && (event_s0.price == beat.price) &&
          (event_s0.qty == beat.quantity) && (event_s0.timestamp == beat.timestamp) &&
          (event_s0.event_type == event_type_e'(beat.event_type[2:0])),
        "started event fields");
  endtask

  // Requests that did not meet a clear of their book in this cycle
  task automatic model_requests(input logic [NumBooks-1:0] cleared);
    for (int b = 0; b < NumBooks; b++) begin
      if (!cleared[b] && (request_hits(ordtab_stale, b) || request_hits(sched_stale, b))) begin
        model_stale[b] = 1'b1;
      end
    end
  endtask

  function automatic logic head_waits();
    in_beat_t head;
    if (waiting.size() == 0) return 1'b0;
    head = waiting[0].beat;
    return (head.event_type[2:0] == 3'(EvClear)) && clear_block[beat_book(head)];
  endfunction

  // Sampled just before the rising edge, with inputs settled
  task automatic sample ();
    int                      found;
    in_beat_t                beat;
    logic     [NumBooks-1:0] cleared;
    logic     [NumBooks-1:0] seen;

    cleared = '0;

    // With nothing held and no block the wait flag follows the clear at the
    // head, from the cycle it reaches the start register
    if (wait_exact && (sched_block == '0) && (block_before == '0)) begin
      if (regs_clear_wait) check(head_waits(), "clear wait flag without a waiting clear");
      if (head_waits() && (cycle % 2 == start_parity) && (waiting[0].accepted < cycle - 1)) begin
        check(regs_clear_wait, "clear wait flag low with a clear waiting");
      end
    end

    if (start) begin
      if (starts == 0) start_parity = cycle % 2;
      starts++;
      check(cycle % 2 == start_parity, "start in an odd cycle");
      found = -1;
      for (int i = 0; i < waiting.size(); i++) begin
        if (beat_book(waiting[i].beat) == event_s0.book) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("start of book %0d with no beat waiting", event_s0.book));
      end else begin
        beat = waiting[found].beat;
        check(!sched_block[event_s0.book], "start of a blocked book");
        check(event_s0.order_id == beat.order_id, $sformatf(
              "book %0d out of order: started tag %0d, oldest waiting tag %0d",
              event_s0.book,
              event_s0.order_id,
              beat.order_id
              ));

        // Older beats of other books must have been blocked
        seen = '0;
        for (int i = 0; i < found; i++) begin
          book_t other;
          other = beat_book(waiting[i].beat);
          if (!seen[other]) begin
            seen[other] = 1'b1;
            check(sched_block[other] || block_before[other] || waiting[i].held, $sformatf(
                  "book %0d started ahead of an older startable beat of book %0d",
                  event_s0.book,
                  other
                  ));
          end
        end

        if (beat.event_type[2:0] == 3'(EvClear)) begin
          check(!clear_block[beat_book(beat)], "blocked clear started");
          cleared[beat_book(beat)] = 1'b1;
        end
        if (deadline_on && deadline_books[beat_book(beat)]) begin
          logic excused = 1'b0;
          foreach (slot_blocks[i]) begin
            if ((waiting[found].accepted <= slot_blocks[i]) && (slot_blocks[i] < cycle)) begin
              excused = 1'b1;
            end
          end
          if (!excused && (cycle - waiting[found].accepted > 2)) begin
            late_starts++;
            fail($sformatf("book %0d seq %0d accepted in cycle %0d started %0d cycles later",
                           beat_book(beat), beat.seq_num, waiting[found].accepted,
                           cycle - waiting[found].accepted));
          end
        end
        model_start(beat);
        waiting.delete(found);
      end
    end
    model_requests(cleared);

    check(regs_stale == stale_shadow, "stale flags");

    // Held marks
    seen = '0;
    foreach (waiting[i]) begin
      book_t book = beat_book(waiting[i].beat);
      if ((sched_block[book] && (sched_block != '1)) || seen[book]) waiting[i].held = 1'b1;
      if (waiting[i].held) seen[book] = 1'b1;
    end
    if ((sched_block == '1) && (block_before != '1)) slot_blocks.push_back(cycle);

    accepted = s_axis_tvalid && s_axis_tready;
    if (accepted) begin
      waiting.push_back('{beat: in_beat_t'(s_axis_tdata), accepted: cycle,
                          held: seen[beat_book(in_beat_t'(s_axis_tdata))]});
    end
    block_before = sched_block;
  endtask

  // Stale flags as they stand at the start of the cycle
  logic [NumBooks-1:0] stale_shadow;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  in_beat_t                pending      [       $];
  int                      offer_gap;
  int                      gap_left;
  longint                  tag;
  int                      toggle_rate;
  int                      block_rate;
  int                      block_books;
  int                      stale_rate;
  int                      focus_book;
  logic     [NumBooks-1:0] release_mask;
  logic     [NumBooks-1:0] block_mask;
  logic     [NumBooks-1:0] clear_mask;
  logic                    room_next;
  seq_t                    next_seq     [NumBooks];

  function automatic in_beat_t make_beat(input int event_type, input int book);
    in_beat_t beat;
    beat            = '0;
    beat.event_type = 8'(event_type);
    beat.book       = 8'(book);
    beat.side       = 8'($urandom_range(0, 1));
    beat.order_id   = 64'(tag);
    beat.price      = $urandom();
    beat.quantity   = $urandom_range(1, 1000);
    beat.timestamp  = {$urandom(), $urandom()};
    beat.seq_num    = next_seq[book];
    next_seq[book]++;
    tag++;
    return beat;
  endfunction

  // Drive at the falling edge, sample just before the rising edge
  task automatic step();
    @(negedge clk);
    // Scenario changes take effect here, never between a sample and its edge
    clear_block  = (clear_block | clear_mask) & ~release_mask;
    sched_block  = (sched_block | block_mask) & ~release_mask;
    room         = room_next;
    release_mask = '0;
    block_mask   = '0;
    clear_mask   = '0;
    if ((toggle_rate != 0) && ($urandom_range(0, toggle_rate - 1) == 0)) begin
      clear_block[$urandom_range(0, 3)] ^= 1'b1;
    end
    if ((block_rate != 0) && ($urandom_range(0, block_rate - 1) == 0)) begin
      sched_block[$urandom_range(0, block_books-1)] ^= 1'b1;
    end
    ordtab_stale = '0;
    sched_stale  = '0;
    if ((stale_rate != 0) && ($urandom_range(0, stale_rate - 1) == 0)) begin
      int book = $urandom_range(0, block_books - 1);
      ordtab_stale = '{
          valid: 1'b1,
          book: book_t'(book),
          epoch: epochs[book] - epoch_t'($urandom_range(0, 1))
      };
    end
    if ((stale_rate != 0) && ($urandom_range(0, stale_rate - 1) == 0)) begin
      int book = $urandom_range(0, block_books - 1);
      sched_stale = '{valid: 1'b1, book: book_t'(book), epoch: epochs[book]};
    end
    if (focus_book >= 0 && ($urandom_range(0, 2) == 0)) begin
      if ($urandom_range(0, 1) == 0) begin
        ordtab_stale = '{valid: 1'b1, book: book_t'(focus_book), epoch: epochs[focus_book]};
      end else begin
        sched_stale = '{valid: 1'b1, book: book_t'(focus_book), epoch: epochs[focus_book]};
      end
    end
    if (accepted) begin
      void'(pending.pop_front());
      gap_left = offer_gap;
    end else if (!s_axis_tvalid && gap_left > 0) begin
      gap_left--;
    end
    s_axis_tvalid = (pending.size() != 0) && (gap_left == 0);
    if (s_axis_tvalid) s_axis_tdata = BeatW'(pending[0]);
    stale_shadow = model_stale;
    #0.9;
    sample ();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(input int limit);
    int n = 0;
    while (((pending.size() != 0) || (waiting.size() != 0)) && (n < limit)) begin
      step();
      n++;
    end
    check((pending.size() == 0) && (waiting.size() == 0), "beats left after drain");
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n         = 1'b0;
    init_done     = 1'b0;
    s_axis_tvalid = 1'b0;
    pending.delete();
    model_reset();
    accepted = 1'b0;
    gap_left = 0;
    starts   = 0;
    for (int b = 0; b < NumBooks; b++) next_seq[b] = 32'(1000 * b);
    repeat (3) begin
      @(negedge clk);
      #0.9;
      check(!s_axis_tready && !start, "ready or start during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (6) begin
      @(negedge clk);
      #0.9;
      check(!s_axis_tready && !start, "ready or start before initialization");
    end
    @(negedge clk);
    init_done = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  int     low_cycles;
  int     wait_cycles;
  int     release_delay;
  int     other_starts;
  longint start_cycle_of_clear;

  initial begin
    rst_n         = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    init_done     = 1'b0;
    room          = 1'b1;
    ordtab_stale  = '0;
    sched_stale   = '0;
    clear_block   = '0;
    sched_block   = '0;
    offer_gap     = 0;
    gap_left      = 0;
    toggle_rate   = 0;
    block_rate    = 0;
    block_books   = 4;
    stale_rate    = 0;
    focus_book    = -1;
    release_mask  = '0;
    block_mask    = '0;
    clear_mask    = '0;
    room_next     = 1'b1;
    tag           = 1;
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    starts        = 0;
    start_parity  = 0;
    accepted      = 1'b0;
    wait_exact    = 1'b1;
    deadline_on   = 1'b0;
    deadline_books = '0;
    late_starts   = 0;
    stale_shadow  = '0;
    model_reset();
    for (int b = 0; b < NumBooks; b++) next_seq[b] = 32'(1000 * b);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    init_done = 1'b1;
    repeat (2) @(negedge clk);

    // One beat every two cycles never sees tready low
    offer_gap = 1;
    for (int i = 0; i < 40; i++) pending.push_back(make_beat(1 + (i % 5), i % NumBooks));
    low_cycles = 0;
    for (int i = 0; i < 90; i++) begin
      step();
      if (s_axis_tvalid && !s_axis_tready) low_cycles++;
    end
    check(low_cycles == 0, "tready low at half rate with no block");
    drain(100);

    // A clear held by the epoch wait stops every start until it is released
    offer_gap = 0;
    clear_mask[3] = 1'b1;
    pending.push_back(make_beat(1, 3));
    pending.push_back(make_beat(1, 4));
    pending.push_back(make_beat(5, 3));
    for (int i = 0; i < 6; i++) pending.push_back(make_beat(1 + (i % 4), 5 + i));
    pending.push_back(make_beat(5, 4));
    wait_cycles = 0;
    low_cycles  = 0;
    for (int i = 0; i < 60; i++) begin
      step();
      if (regs_clear_wait) begin
        wait_cycles++;
        if (!s_axis_tready) low_cycles++;
        check(!start, "start during a clear wait");
      end
    end
    check(wait_cycles >= 54, $sformatf("blocked clear waited only %0d cycles", wait_cycles));
    check(low_cycles >= wait_cycles - 1, "tready high during a clear wait");
    check(pending.size() >= 5, "beats behind the waiting clear were taken");
    check(waiting.size() <= 2, "more than two beats taken behind a waiting clear");

    release_mask[3] = 1'b1;
    step();
    release_delay = 0;
    while ((clears_started[3] == 0) && (release_delay < 10)) begin
      step();
      release_delay++;
    end
    check(release_delay <= 2, $sformatf("clear started %0d cycles after release", release_delay));
    drain(100);
    run(2);
    check(epochs[3] == model_epoch[3], "epoch of book 3 after its clear");
    check(epochs[4] == model_epoch[4], "epoch of book 4 after its clear");

    // A blocked book is held while other books keep starting at half rate.
    // At most eight of its beats fit, so tready stays high throughout.
    block_mask[3] = 1'b1;
    offer_gap = 1;
    for (int i = 0; i < 32; i++) begin
      pending.push_back(make_beat(1 + (i % 4), ((i % 4) == 0) ? 3 : 5 + (i % 7)));
    end
    low_cycles   = 0;
    other_starts = 0;
    for (int i = 0; i < 80; i++) begin
      step();
      if (s_axis_tvalid && !s_axis_tready) low_cycles++;
      if (start && (event_s0.book != 4'd3)) other_starts++;
    end
    check(low_cycles == 0, $sformatf("tready low %0d cycles with room in the hold", low_cycles));
    check(other_starts == 24, $sformatf("%0d of 24 beats of other books started", other_starts));
    check(waiting.size() == 8, $sformatf("%0d beats held, expected 8", waiting.size()));
    release_mask[3] = 1'b1;
    drain(100);

    // A full hold stops the input at the first beat that cannot be held. A
    // second beat behind it could not start within two cycles.
    block_mask[6] = 1'b1;
    offer_gap = 0;
    for (int i = 0; i < 12; i++) pending.push_back(make_beat(1, 6));
    for (int i = 0; i < 4; i++) pending.push_back(make_beat(1, 7));
    low_cycles   = 0;
    other_starts = 0;
    for (int i = 0; i < 60; i++) begin
      step();
      if (s_axis_tvalid && !s_axis_tready) low_cycles++;
      if (start) other_starts++;
    end
    check(low_cycles >= 40, "tready high with the hold full");
    check(other_starts == 0, "start while every waiting beat is blocked or stuck behind one");
    check(waiting.size() == HoldEntries + 1, $sformatf(
          "%0d beats taken with the hold full, expected %0d", waiting.size(), HoldEntries + 1));
    release_mask[6] = 1'b1;
    drain(200);

    // Held beats of an unblocked book take slots that no accepted beat needs,
    // while beats of another book still start within two cycles
    block_mask[8] = 1'b1;
    offer_gap = 0;
    for (int i = 0; i < 4; i++) pending.push_back(make_beat(1, 8));
    run(12);
    check(waiting.size() == 4, "blocked beats not held");
    for (int i = 0; i < 6; i++) pending.push_back(make_beat(1, 9));
    deadline_books = 16'h0200;
    deadline_on = 1'b1;
    release_mask[8] = 1'b1;
    drain(100);
    deadline_on = 1'b0;

    // Back to back pairs of a delete and an undefined type of book 0, and
    // after the tenth pair three adds of book 0 and one add of book 2. Book 0
    // is held back and released in turns. When it may start again, every
    // beat of book 2 still starts within two cycles of its acceptance.
    offer_gap = 0;
    late_starts = 0;
    low_cycles = 0;
    other_starts = 0;
    deadline_books = 16'h0004;
    deadline_on = 1'b1;
    pending.push_back(make_beat(1, 2));
    drain(20);
    for (int pair = 0; pair < 40; pair++) begin
      pending.push_back(make_beat(3, 0));
      pending.push_back(make_beat(6, 0));
      if (pair >= 10) begin
        for (int i = 0; i < 3; i++) pending.push_back(make_beat(1, 0));
        pending.push_back(make_beat(1, 2));
      end
    end
    for (int i = 0; i < 30; i++) begin
      if (i == 4) block_mask[0] = 1'b1;
      step();
    end
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < 14; i++) begin
        if (i == 0) release_mask[0] = 1'b1;
        if (i == 9) block_mask[0] = 1'b1;
        step();
        if (s_axis_tvalid && !s_axis_tready) low_cycles++;
        if (start && (event_s0.book == 4'd2)) other_starts++;
      end
    end
    release_mask[0] = 1'b1;
    drain(600);
    deadline_on = 1'b0;
    check(other_starts > 0, "no beat of book 2 started while book 0 was released");
    check(late_starts == 0, $sformatf("%0d beats of book 2 started late", late_starts));
    $display("ingress: release case, %0d starts of book 2, %0d cycles with tready low",
             other_starts, low_cycles);

    // Every book blocked for two cycles, which holds one start slot, at both
    // phases. A beat accepted after the block begins must start within two
    // cycles, and only beats accepted before it can be late.
    offer_gap = 0;
    late_starts = 0;
    deadline_books = '1;
    deadline_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < 4; i++) pending.push_back(make_beat(1, 4 + (i % 3)));
      repeat (2 + (round % 2)) step();
      block_mask = '1;
      step();
      step();
      release_mask = '1;
      repeat (6) step();
    end
    drain(100);
    deadline_on = 1'b0;
    check(late_starts == 0, $sformatf("%0d beats late around a held slot", late_starts));
    check(slot_blocks.size() >= 40, "held slots not seen");

    // A clear of a blocked book waits in the hold and applies in order
    offer_gap = 1;
    pending.push_back(make_beat(1, 10));
    pending.push_back(make_beat(2, 10));
    drain(40);
    block_mask[10] = 1'b1;
    pending.push_back(make_beat(3, 10));
    pending.push_back(make_beat(5, 10));
    next_seq[10] = 32'd77;
    pending.push_back(make_beat(1, 10));
    pending.push_back(make_beat(1, 11));
    pending.push_back(make_beat(4, 10));
    pending.push_back(make_beat(1, 12));
    run(30);
    check(clears_started[10] == 0, "clear of a blocked book started");
    check(epochs[10] == model_epoch[10], "epoch moved while the clear was held");
    release_mask[10] = 1'b1;
    drain(60);
    run(2);
    check(clears_started[10] == 1, "held clear did not start after release");
    check(epochs[10] == model_epoch[10], "epoch of book 10 after its held clear");

    // Reset with beats held and a block standing
    block_mask = 16'h0005;
    offer_gap  = 0;
    for (int i = 0; i < 12; i++) pending.push_back(make_beat(1, (i % 3 == 2) ? 1 : 2 * (i % 2)));
    run(14);
    check(waiting.size() > 2, "no beats held before reset");
    reset_dut();
    sched_block = '0;
    run(2);
    for (int b = 0; b < NumBooks; b++) begin
      check(epochs[b] == '0, "epoch not reset");
    end
    check(regs_stale == '0, "stale flags not reset");
    offer_gap = 1;
    for (int i = 0; i < 10; i++) pending.push_back(make_beat(1, i));
    drain(60);

    // Stale requests close to the start of a fresh book's first event, some
    // in its start cycle
    focus_book = 14;
    offer_gap  = 1;
    for (int i = 0; i < 80; i++) begin
      pending.push_back(make_beat(5, 14));
      pending.push_back(make_beat(1, 14));
      pending.push_back(make_beat(1, 15));
      drain(40);
    end
    focus_book  = -1;

    // Random blocks, clears, stale requests and offered gaps
    wait_exact  = 1'b0;
    block_books = 6;
    for (int round = 0; round < 300; round++) begin
      offer_gap = $urandom_range(0, 2);
      for (int i = 0; i < 8; i++) begin
        int book = $urandom_range(0, block_books - 1);
        int kind = $urandom_range(0, 9);
        if (kind == 0) begin
          pending.push_back(make_beat(5, book));
        end else if (kind == 1) begin
          pending.push_back(make_beat(6, book));
        end else begin
          pending.push_back(make_beat(1 + $urandom_range(0, 3), book));
        end
        if ($urandom_range(0, 19) == 0) next_seq[book] += 3;
      end
      toggle_rate = (round % 10 == 0) ? 40 : 0;
      block_rate  = 6;
      stale_rate  = 30;
      room_next   = ($urandom_range(0, 7) != 0);
      run(20);
      release_mask = (toggle_rate != 0) ? 16'h000f : '0;
      room_next    = 1'b1;
    end
    toggle_rate  = 0;
    block_rate   = 0;
    stale_rate   = 0;
    release_mask = '1;
    drain(8000);
    run(2);
    for (int b = 0; b < NumBooks; b++) begin
      check(epochs[b] == model_epoch[b], $sformatf("epoch of book %0d", b));
    end

    $display("ingress: %0d beats, %0d passed, %0d failed", tag - 1, passed, failed);
    $finish;
  end

endmodule
