// =============================================================================
// levelpipe_ovf_cases.svh : refills that continue into the overflow store
// =============================================================================

// ---------------------------------------------------------------------------
// Overflow search activity
// ---------------------------------------------------------------------------
longint ovf_finds;
longint ovf_find_levels;
longint ovf_direct_issues;

always @(posedge clk) begin
  if (rst_n && u_sched.refill_ovf_grant) ovf_finds++;
  if (rst_n && ovf_result.valid && (u_sched.owner_s2 == 3'd7)) begin
    ovf_find_levels += ovf_result.num_levels;
  end
  if (rst_n && u_sched.u_refill.issue && u_sched.u_refill.issue_ovf) ovf_direct_issues++;
  if (rst_n && $test$plusargs("trace")) begin
    if (u_sched.refill_ovf_grant) begin
      $display("T%0d ovf search side %0d key %0d", cycle, u_sched.refill_ovf_side,
               $signed(u_sched.refill_ovf_key));
    end
    if (u_sched.sched_regs_slide) begin
      $display("T%0d switch side %0d", cycle, u_sched.sched_regs_slide_side);
    end
  end
end

// ---------------------------------------------------------------------------
// Ladder against the model
// ---------------------------------------------------------------------------
// Waits for the input, the move engine and the refills to settle
task automatic wait_settled(int extra);
  wait_idle(extra);
  while ((u_sched.side_pending != '0) || (|u_sched.u_move.ctx_busy) || (expected.size() != 0))
    @(posedge clk);
  repeat (extra) @(posedge clk);
endtask

// The ladder of a settled side holds the best levels of both stores
task automatic check_ladder(int bs, string name);
  level_t wanted[$];
  int     count;
  bit     bad;
  if (model.stale[bs/2]) return;
  model.best_levels(bs, LadderDepth, wanted);
  count = int'(ladder_sched_status[bs].count);
  bad   = count != wanted.size();
  for (int i = 0; (i < count) && (i < wanted.size()); i++) begin
    if (u_ladder.ladder_entries_q[bs][i] != wanted[i]) bad = 1;
  end
  if (!bad) begin
    passed++;
    return;
  end
  failed++;
  if (errors_shown < 12) begin
    key_t first_key;
    errors_shown++;
    first_key = (wanted.size() != 0) ? wanted[0].key : '0;
    $display("ERROR cycle %0d %s: side %0d ladder holds %0d levels, model best %0d from %0d", cycle,
             name, bs, count, wanted.size(), $signed(first_key));
    for (int i = 0; (i < count) && (i < wanted.size()); i++) begin
      if (u_ladder.ladder_entries_q[bs][i] != wanted[i]) begin
        key_t got_key;
        key_t want_key;
        got_key  = u_ladder.ladder_entries_q[bs][i].key;
        want_key = wanted[i].key;
        $display("  entry %0d: ladder %0d %0d/%0d, model %0d %0d/%0d", i, $signed(got_key),
                 u_ladder.ladder_entries_q[bs][i].qty, u_ladder.ladder_entries_q[bs][i].count,
                 $signed(want_key), wanted[i].qty, wanted[i].count);
        break;
      end
    end
  end
endtask

task automatic check_not_stale(int book, string name);
  if (!u_sched.stale_q[book] && !model.stale[book]) begin
    passed++;
  end else begin
    failed++;
    $display("ERROR cycle %0d %s: book %0d went stale", cycle, name, book);
  end
endtask

// ---------------------------------------------------------------------------
// Drain into the overflow store
// ---------------------------------------------------------------------------
// A side holds a cluster of window levels inside the guard band and, past the
// window, levels in the overflow store. Deleting the best level at the full
// rate empties the window without a slide, so the ladder must be refilled
// from the overflow store. With churn, events of the side hit the levels
// around the ladder's last entry while their searches are in flight.
task automatic test_ovf_tail(int book, int side, int window_levels, int ovf_levels,
                             int ovf_spacing, int churn);
  longint base;
  longint far;
  int     bs;
  bs   = 2 * book + side;
  base = longint'($urandom_range(2000000)) - 1000000;
  far  = base + 6000;
  for (int i = 0; i < window_levels; i++) gen_add(book, side, base + longint'(i), 100 + i);
  for (int j = 0; j < ovf_levels; j++) begin
    gen_add(book, side, far + longint'(j * ovf_spacing), 500 + j);
  end
  wait_settled(40);
  check_ladder(bs, "ovf_tail fill");
  watch_start(bs);
  while (orders[bs].num() != 0) begin
    longint key;
    longint near;
    int     index;
    int     pick;
    void'(best_key(bs, key));
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_delete(book, side, key, 0);
    pick = $urandom_range(99);
    if (pick < churn && orders[bs].num() > 2) begin
      int depth;
      depth = $urandom_range(orders[bs].num() - 1, (orders[bs].num() > 40) ? 28 : 0);
      if (depth > 39) depth = 39;
      if (!nth_key(bs, depth, near)) void'(best_key(bs, near));
      wait_for_room();
      case ($urandom_range(5))
        0: gen_add(book, side, near, 1 + $urandom_range(90));
        1: gen_execute(book, side, near, 0, 1 + $urandom_range(20));
        2: gen_delete(book, side, near, $urandom_range(orders[bs][key_index(near)].size() - 1));
        3: begin
          key = near + 1 + $urandom_range(2);
          if (!orders[bs].exists(key_index(key))) gen_add(book, side, key, 1 + $urandom_range(90));
        end
        4: gen_modify(book, side, near, 0, near, 1 + $urandom_range(300));
        default: begin
          longint other;
          void'(nth_key(bs, $urandom_range(orders[bs].num() - 1), other));
          gen_modify(book, side, near, 0, other + 1, 1 + $urandom_range(90));
        end
      endcase
    end
    if ($urandom_range(7) == 0) repeat ($urandom_range(5)) @(posedge clk);
  end
  wait_settled(40);
  watch_report("ovf_tail");
  check_ladder(bs, "ovf_tail end");
  check_not_stale(book, "ovf_tail");
endtask

// ---------------------------------------------------------------------------
// Empty window below a short ladder
// ---------------------------------------------------------------------------
// A few levels near the touch and the rest beyond the window: the ladder takes
// the overflow levels until it is full, and every delete then needs a level
// from the overflow store. The touch levels go last, so the side slides to
// its first overflow level once the window is empty.
task automatic test_ovf_gap(int book, int side, int ovf_levels, int ovf_spacing);
  longint base;
  longint far;
  int     bs;
  bs   = 2 * book + side;
  base = longint'($urandom_range(2000000)) - 1000000;
  far  = base + 4500;
  for (int i = 0; i < 3; i++) gen_add(book, side, base + longint'(i * 5), 40 + i);
  for (int j = 0; j < ovf_levels; j++) begin
    gen_add(book, side, far + longint'(j * ovf_spacing), 300 + j);
  end
  wait_settled(40);
  check_ladder(bs, "ovf_gap fill");
  watch_start(bs);
  // Levels just past the ladder first, then the touch and the rest
  for (int n = 0; n < 8; n++) begin
    longint key;
    if (!nth_key(bs, 30, key)) break;
    wait_for_room();
    gen_delete(book, side, key, 0);
  end
  wait_settled(20);
  check_ladder(bs, "ovf_gap middle");
  while (orders[bs].num() != 0) begin
    longint key;
    void'(best_key(bs, key));
    wait_for_room();
    note_ladder_take_at_pass(bs);
    gen_delete(book, side, key, 0);
    if (orders[bs].num() != 0 && $urandom_range(3) == 0) begin
      longint other;
      void'(nth_key(bs, $urandom_range(orders[bs].num() - 1), other));
      wait_for_room();
      gen_add(book, side, other, 1 + $urandom_range(50));
    end
  end
  wait_settled(40);
  watch_report("ovf_gap");
  check_ladder(bs, "ovf_gap end");
  check_not_stale(book, "ovf_gap");
endtask

task automatic ovf_report();
  $display("refill: overflow searches %0d, levels found %0d, searches started past the window %0d",
           ovf_finds, ovf_find_levels, ovf_direct_issues);
endtask

task automatic ovf_cases();
  for (int b = 12; b < 16; b++) gen_clear(b);
  wait_idle(20);
  test_ovf_tail(14, 1, 35, 12, 7, 0);
  test_ovf_tail(15, 0, 36, 30, 4700, 0);
  test_ovf_tail(15, 1, 40, 40, 3, 35);
  test_ovf_tail(14, 0, 34, 60, 2, 60);
  test_ovf_gap(13, 1, 40, 3);
  test_ovf_gap(12, 0, 40, 700);
  for (int s = 24; s < 32; s++) check_ladder(s, "ovf_cases");
endtask
