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
  for (int s = 24; s < 32; s++) check_ladder(s, "refill_cases");
  $display("refill: capped-tail chains %0d, overlapping overflow searches %0d, urgent grants %0d, early overflow chains %0d",
           refill_capped_chains, refill_ovf_overlaps, refill_ovf_urgent_grants,
           refill_ovf_early_chains);
  $display("refill: start holds %0d cycles, overflow searches granted at issue %0d",
           refill_hold_cycles, refill_ovf_direct);
endtask
