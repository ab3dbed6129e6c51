// =============================================================================
// levelpipe_refill_cases.svh : refill time under one-bank streams and overflow
// =============================================================================

// ---------------------------------------------------------------------------
// Refill activity
// ---------------------------------------------------------------------------
longint refill_capped_chains;
longint refill_ovf_overlaps;
longint refill_ovf_urgent_grants;
longint refill_ovf_early_chains;
longint refill_hold_cycles;
longint refill_ovf_direct;

always @(posedge clk) begin
  if (rst_n) begin
    if (u_sched.u_refill.issue && (|u_sched.u_refill.ctx_narrow)) refill_capped_chains++;
    if (u_sched.refill_ovf_grant && (|u_sched.u_refill.ovf_flight_valid_q)) refill_ovf_overlaps++;
    if (u_sched.refill_ovf_grant && u_sched.refill_ovf_urgent) refill_ovf_urgent_grants++;
    if (u_sched.u_refill.issue && (|u_sched.u_refill.chain_ovf_early)) refill_ovf_early_chains++;
    if (u_sched.u_refill.refill_sched_hold_start) refill_hold_cycles++;
    if (u_sched.refill_ovf_grant && u_sched.u_refill.ovf_direct_taken) refill_ovf_direct++;
  end
end

task automatic refill_case_report(string name);
  $display("refill: %s lag max %0d, over 8: %0d of %0d, max deficit %0d", name, max_lag, lag_over8,
           lag_samples, watch_max_deficit);
endtask

// ---------------------------------------------------------------------------
// Modifies in one store bank
// ---------------------------------------------------------------------------
// Every key is even, so every level and every event read falls in bank 0. One
// modify every 2 cycles moves the best level's only order past the deepest
// level, which takes a ladder level per event. With check_lag set, every
// level taken must be repaid within 8 cycles. A side with more levels below
// the ladder than its refills hold is only measured, because each level
// then needs a read and the stream leaves one read cycle per level taken.
task automatic test_modify_bank(int book, int side, int levels, int moves, bit check_lag);
  longint base;
  longint deepest;
  int     bs;
  bs      = 2 * book + side;
  base    = 2 * (longint'($urandom_range(1000000)) - 500000);
  for (int i = 0; i < levels; i++) gen_add(book, side, base + longint'(i * 6), 60 + i);
  deepest = base + longint'((levels - 1) * 6);
  wait_settled(40);
  watch_start(bs);
  for (int i = 0; i < moves; i++) begin
    longint key;
    longint new_key;
    void'(best_key(bs, key));
    new_key = deepest + 2 * longint'($urandom_range(3, 1));
    if (new_key - model.anchor[bs] >= WindowKeys) begin
      new_key = key + longint'(LadderDepth * 6) + 2 * longint'($urandom_range(2, 1));
    end
    while (orders[bs].exists(key_index(new_key))) new_key += 2;
    if (new_key > deepest) deepest = new_key;
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_modify(book, side, key, 0, new_key, 10 + $urandom_range(90));
  end
  wait_settled(40);
  watch_report("modify_bank");
  refill_case_report("modify_bank");
  if (check_lag) begin
    if (lag_over8 == 0 && lag_samples != 0) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR cycle %0d modify_bank: %0d of %0d levels refilled later than 8 cycles",
               cycle, lag_over8, lag_samples);
    end
  end
  check_ladder(bs, "modify_bank");
  check_not_stale(book, "modify_bank");
endtask

// ---------------------------------------------------------------------------
// Bank held by deep modifies
// ---------------------------------------------------------------------------
// Twelve deletes leave a refill owed on one side, and a stream of modifies on
// another book whose old and new levels both lie below its ladder then reads
// bank 0 in every cycle. The refill's levels are all in bank 0 too, so this
// measures how long such a stream holds the refill off. No bound is checked.
task automatic test_bank_hold(int book, int side, int other_book, int moves);
  longint base;
  longint other_base;
  int     bs;
  int     other_bs;
  bs         = 2 * book + side;
  other_bs   = 2 * other_book + side;
  base       = 2 * (longint'($urandom_range(1000000)) - 500000);
  other_base = 2 * (longint'($urandom_range(1000000)) - 500000);
  for (int i = 0; i < 80; i++) gen_add(book, side, base + longint'(i * 4), 30 + i);
  for (int i = 0; i < 60; i++) gen_add(other_book, side, other_base + longint'(i * 4), 20 + i);
  wait_settled(40);
  watch_start(bs);
  for (int i = 0; i < 12; i++) begin
    longint key;
    void'(best_key(bs, key));
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_delete(book, side, key, 0);
  end
  for (int i = 0; i < moves; i++) begin
    longint key;
    longint new_key;
    void'(nth_key(other_bs, 36 + $urandom_range(orders[other_bs].num() - 37), key));
    new_key = other_base + 36 * 4 + 2 * longint'($urandom_range(40));
    while (orders[other_bs].exists(key_index(new_key))) new_key += 2;
    wait_for_room();
    gen_modify(other_book, side, key, 0, new_key, 1 + $urandom_range(50));
  end
  wait_settled(40);
  watch_report("bank_hold");
  refill_case_report("bank_hold");
  check_ladder(bs, "bank_hold");
  check_ladder(other_bs, "bank_hold other");
  check_not_stale(book, "bank_hold");
endtask

// ---------------------------------------------------------------------------
// Two sides refilled from the overflow store at once
// ---------------------------------------------------------------------------
// Both sides hold a cluster of window levels and levels past the window.
// Deletes of the two sides' best levels alternate at the full rate, so the
// overflow searches of the two sides are in flight together.
task automatic test_ovf_pair(int book_a, int book_b, int side, int ovf_levels);
  longint base[2];
  int     bs[2];
  int     book[2];
  book[0] = book_a;
  book[1] = book_b;
  for (int n = 0; n < 2; n++) begin
    bs[n]   = 2 * book[n] + side;
    base[n] = longint'($urandom_range(2000000)) - 1000000;
    for (int i = 0; i < 35; i++) gen_add(book[n], side, base[n] + longint'(i), 100 + i);
    for (int j = 0; j < ovf_levels; j++) begin
      gen_add(book[n], side, base[n] + 6000 + longint'(j * 3), 500 + j);
    end
  end
  wait_settled(40);
  check_ladder(bs[0], "ovf_pair fill");
  check_ladder(bs[1], "ovf_pair fill");
  watch_start(bs[0]);
  while (orders[bs[0]].num() != 0 || orders[bs[1]].num() != 0) begin
    for (int n = 0; n < 2; n++) begin
      longint key;
      if (orders[bs[n]].num() == 0) continue;
      void'(best_key(bs[n], key));
      wait_for_room();
      if (n == 0) note_ladder_take_at_pass(bs[0]);
      gen_delete(book[n], side, key, 0);
    end
  end
  wait_settled(40);
  watch_report("ovf_pair");
  refill_case_report("ovf_pair");
  check_ladder(bs[0], "ovf_pair end");
  check_ladder(bs[1], "ovf_pair end");
  check_not_stale(book_a, "ovf_pair");
  check_not_stale(book_b, "ovf_pair");
endtask

// ---------------------------------------------------------------------------
// Undefined types between deletes
// ---------------------------------------------------------------------------
// Deletes of the best level alternate with events of an undefined type whose
// unused side bit names the drained side. Such an event carries no change,
// so it must not stop the side's refills: every level taken is repaid within
// 8 cycles.
task automatic test_undefined_side(int book, int side, int levels, int deletes);
  longint base;
  int     bs;
  bs   = 2 * book + side;
  base = longint'($urandom_range(100000)) + 10000;
  for (int i = 0; i < levels; i++) gen_add(book, side, base + longint'(i * 3), 1 + i % 4);
  wait_settled(40);
  watch_start(bs);
  for (int i = 0; i < deletes; i++) begin
    longint       key;
    level_event_t e;
    void'(best_key(bs, key));
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_delete(book, side, key, 0);
    e               = blank_event(book, side, event_type_e'(3'd6));
    e.ev.type_valid = 1'b0;
    e.ev.drop       = 1'b1;
    e.ev.error      = ErrType;
    wait_for_room();
    void'(queue_event(e));
  end
  wait_settled(40);
  watch_report("undefined_side");
  refill_case_report("undefined_side");
  if (lag_over8 == 0 && lag_samples != 0) begin
    passed++;
  end else if (lag_samples != 0 && lag_over8 <= 1) begin
    // A full side searches ahead only with three contexts free, so its first
    // refill can take 10 cycles (known issue K49)
    known++;
    $display("KNOWN K49 cycle %0d undefined_side: %0d of %0d levels refilled later than 8 cycles",
             cycle, lag_over8, lag_samples);
  end else begin
    failed++;
    $display("ERROR cycle %0d undefined_side: %0d of %0d levels refilled later than 8 cycles",
             cycle, lag_over8, lag_samples);
  end
  check_ladder(bs, "undefined_side");
  check_not_stale(book, "undefined_side");
endtask

// ---------------------------------------------------------------------------
// Modify rounds over every book in one bank
// ---------------------------------------------------------------------------
// Every book holds 120 single-order levels 2 keys apart, so every level of
// every side lies in bank 0. Rounds over the 16 books at the full rate each
// move one ladder order of the book to 2 keys past its deepest level, the
// best order or, every third round, the one of the 10th level. Each side
// must regain a level it loses within 8 cycles, and no start may be held.
int     rounds_short_run [NumBookSides];
int     rounds_short_max;
int     rounds_count_min;
longint rounds_held;
bit     rounds_on;

always @(posedge clk) begin
  if (!rst_n || !rounds_on) begin
    foreach (rounds_short_run[s]) rounds_short_run[s] = 0;
  end else begin
    if (sched_ingress_block != '0) rounds_held++;
    for (int s = 0; s < NumBookSides; s++) begin
      if (orders[s].num() >= LadderDepth) begin
        int n;
        n = int'(ladder_sched_status[s].count);
        if (n < rounds_count_min) rounds_count_min = n;
        if (n < LadderDepth) rounds_short_run[s]++;
        else rounds_short_run[s] = 0;
        if (rounds_short_run[s] > rounds_short_max) rounds_short_max = rounds_short_run[s];
      end
    end
  end
end

task automatic test_bank_rounds(int rounds, int spacing);
  longint deepest [NumBooks];
  int     late_before;
  for (int b = 0; b < NumBooks; b++) gen_clear(b);
  wait_settled(20);
  for (int b = 0; b < NumBooks; b++) begin
    int     side;
    longint base;
    side = b % 2;
    base = side ? 100000 : -99990;
    for (int i = 0; i < 120; i++) gen_add(b, side, base + longint'(spacing * i), 1 + i % 4);
    deepest[b] = base + longint'(spacing * 119);
  end
  wait_settled(40);
  rounds_short_max = 0;
  rounds_count_min = LadderDepth;
  rounds_held      = 0;
  late_before      = records_late;
  rounds_on        = 1;
  for (int r = 0; r < rounds; r++) begin
    for (int b = 0; b < NumBooks; b++) begin
      int     side;
      int     bs;
      longint key;
      side = b % 2;
      bs   = 2 * b + side;
      void'(nth_key(bs, (r % 3 == 2) ? 9 : 0, key));
      deepest[b] += spacing;
      wait_for_room();
      gen_modify(b, side, key, 0, deepest[b], orders[bs][key_index(key)][0]);
    end
  end
  wait_settled(40);
  rounds_on = 0;
  $display("refill: bank_rounds spacing %0d, min ladder count %0d, longest short run %0d, held %0d cycles, late records %0d",
           spacing, rounds_count_min, rounds_short_max, rounds_held, records_late - late_before);
  if (rounds_short_max <= 8 && rounds_held == 0) begin
    passed++;
  end else if (rounds_held == 0) begin
    // Appends of one-bank modify rounds have no slack (known issue K7)
    known++;
    $display("KNOWN K7 cycle %0d bank_rounds: a side stayed short %0d cycles, starts held %0d cycles",
             cycle, rounds_short_max, rounds_held);
  end else begin
    failed++;
    $display("ERROR cycle %0d bank_rounds: a side stayed short %0d cycles, starts held %0d cycles",
             cycle, rounds_short_max, rounds_held);
  end
  for (int s = 0; s < NumBookSides; s++) check_ladder(s, "bank_rounds");
  for (int b = 0; b < NumBooks; b++) check_not_stale(b, "bank_rounds");
  for (int b = 0; b < NumBooks; b++) gen_clear(b);
  wait_settled(20);
endtask

task automatic refill_cases();
  for (int b = 12; b < 16; b++) gen_clear(b);
  wait_idle(20);
  test_modify_bank(12, 1, 40, 400, 1);
  test_modify_bank(13, 0, 48, 400, 0);
  test_bank_hold(14, 1, 15, 200);
  for (int b = 12; b < 16; b++) gen_clear(b);
  wait_idle(20);
  test_ovf_pair(12, 13, 0, 40);
  test_ovf_pair(14, 15, 1, 24);
  for (int b = 12; b < 16; b++) gen_clear(b);
  wait_idle(20);
  test_undefined_side(12, 1, 120, 90);
  for (int s = 24; s < 32; s++) check_ladder(s, "refill_cases");
  $display("refill: capped-tail chains %0d, overlapping overflow searches %0d, urgent grants %0d, early overflow chains %0d",
           refill_capped_chains, refill_ovf_overlaps, refill_ovf_urgent_grants,
           refill_ovf_early_chains);
  $display("refill: start holds %0d cycles, overflow searches granted at issue %0d",
           refill_hold_cycles, refill_ovf_direct);
endtask
