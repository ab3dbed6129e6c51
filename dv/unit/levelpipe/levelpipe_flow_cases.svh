// =============================================================================
// levelpipe_flow_cases.svh : events of a book during its own slide
// =============================================================================

// ---------------------------------------------------------------------------
// Flow activity
// ---------------------------------------------------------------------------
longint flow_moving;
longint flow_held;
longint flow_deferred;
longint flow_parked;
longint flow_held_lost;
int     flow_held_peak;
int     flow_late [NumBooks];
int     flow_trigger_book = -1;
seq_t   flow_trigger_seq;
bit     flow_trigger_late;

always @(posedge clk) begin
  if (rst_n) begin
    int held_now;
    // Events of a sliding book are stopped and wait in the buffer
    if (u_sched.wait_push_valid && !u_sched.wait_push_front) begin
      flow_moving++;
      flow_deferred++;
      flow_parked++;
    end
    if (u_sched.wait_push_valid && (u_sched.wait_free == '0)) flow_held_lost++;
    held_now = int'(u_sched.WaitDepth) - int'(u_sched.wait_free);
    if (held_now > flow_held_peak) flow_held_peak = held_now;
  end
end

// Late records per book, counted by the record checker
function automatic void flow_note_late(int book, seq_t seq);
  flow_late[book]++;
  if (book == flow_trigger_book && seq == flow_trigger_seq) flow_trigger_late = 1;
endfunction

function automatic void flow_expect(bit good, string what);
  if (good) begin
    passed++;
  end else begin
    failed++;
    $display("ERROR cycle %0d flow: %s", cycle, what);
  end
endfunction

// Empties a side best level first, so that refills read every level back
// from both stores
task automatic flow_drain(int book, int side, int limit);
  longint key;
  int     bs;
  bs = 2 * book + side;
  for (int i = 0; i < limit; i++) begin
    if (!best_key(bs, key)) break;
    gen_delete(book, side, key, 0);
    wait_for_room();
  end
  wait_settled(40);
endtask

// ---------------------------------------------------------------------------
// Better slide, events on ladder levels during the move
// ---------------------------------------------------------------------------
// Sixty levels 100 keys apart, then an add 1,500 keys better spills the
// levels beyond the new window. The book's next events change ladder levels
// inside the new window and add levels near the new touch. They wait behind
// the slide and apply after it, while the trigger's record leaves on time.
task automatic flow_better_ladder(int book, int side);
  longint base;
  int     bs;
  longint moving_before;
  bs   = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  base = 400000 + 64 * longint'($urandom_range(200));
  for (int i = 0; i < 60; i++) gen_add(book, side, base + longint'(i * 100), 10 + i);
  wait_settled(20);
  moving_before     = flow_moving;
  flow_trigger_book = book;
  flow_trigger_seq  = seq_t'(gen_seq[book]);
  flow_trigger_late = 0;
  gen_add(book, side, base - 1500, 7);
  for (int i = 0; i < 6; i++) begin
    gen_modify(book, side, base + longint'(i * 100), 0, base + longint'(i * 100), 20 + i);
    gen_add(book, side, base - 1500 + 7 + longint'(i), 3 + i);
  end
  wait_settled(40);
  flow_trigger_book = -1;
  flow_expect(!flow_trigger_late, "trigger record late during a better slide");
  flow_expect(flow_moving > moving_before, "no event waited during a better slide");
  check_ladder(bs, "flow better ladder");
  flow_drain(book, side, 80);
  check_ladder(bs, "flow better ladder drained");
endtask

// ---------------------------------------------------------------------------
// Better slide, change below the ladder in a leaving word
// ---------------------------------------------------------------------------
task automatic flow_better_deferred(int book, int side);
  longint base;
  int     bs;
  longint parked_before;
  bs   = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  base = 900000 + 64 * longint'($urandom_range(200));
  for (int i = 0; i < 60; i++) gen_add(book, side, base + longint'(i * 100), 10 + i);
  wait_settled(20);
  parked_before = flow_parked;
  gen_add(book, side, base - 1500, 7);
  gen_modify(book, side, base, 0, base, 31);
  gen_delete(book, side, base + 3500, 0);
  gen_execute(book, side, base + 3600, 0, 5);
  gen_modify(book, side, base + 3400, 0, base + 3400, 77);
  gen_add(book, side, base + 3450, 9);
  gen_modify(book, side, base + 100, 0, base + 100, 41);
  wait_settled(40);
  flow_expect(flow_parked > parked_before, "no change deferred below the ladder (better slide)");
  check_ladder(bs, "flow better deferred");
  flow_drain(book, side, 80);
  check_ladder(bs, "flow better deferred drained");
endtask

// ---------------------------------------------------------------------------
// Worse slide, change below the ladder in a reused word
// ---------------------------------------------------------------------------
// A hundred levels 5 keys apart from the anchor's touch and six overflow
// levels. Deleting the best 39 levels moves the touch past the guard band,
// and the worse slide restores the overflow levels. Changes of those levels
// follow at once, below the ladder.
task automatic flow_worse_deferred(int book, int side);
  longint base;
  int     bs;
  longint parked_before;
  longint key;
  bs   = 2 * book + side;
  gen_clear(book);
  wait_settled(20);
  base = -600000 + 64 * longint'($urandom_range(200));
  for (int i = 0; i < 100; i++) gen_add(book, side, base + longint'(i * 5), 4 + i);
  for (int j = 0; j < 6; j++) gen_add(book, side, base + 3800 + longint'(j * 20), 50 + j);
  wait_settled(20);
  parked_before = flow_parked;
  for (int i = 0; i < 39; i++) begin
    void'(best_key(bs, key));
    gen_delete(book, side, key, 0);
  end
  gen_modify(book, side, base + 300, 0, base + 300, 17);
  gen_delete(book, side, base + 3840, 0);
  gen_add(book, side, base + 3850, 12);
  gen_execute(book, side, base + 3880, 0, 3);
  gen_add(book, side, base + 3820, 6);
  gen_modify(book, side, base + 305, 0, base + 305, 23);
  wait_settled(40);
  flow_expect(flow_parked > parked_before, "no change deferred below the ladder (worse slide)");
  check_ladder(bs, "flow worse deferred");
  flow_drain(book, side, 120);
  check_ladder(bs, "flow worse deferred drained");
endtask

// ---------------------------------------------------------------------------
// New best levels of many books during a long spill
// ---------------------------------------------------------------------------
// One side spills about 150 levels. Meanwhile twelve other books each add a
// level better than their window twice, which takes a held write each.
task automatic flow_held_many();
  longint base;
  longint far;
  longint lost_before;
  base = 1300000;
  for (int b = 0; b < 13; b++) gen_clear(b);
  wait_settled(20);
  for (int i = 0; i < 200; i++) gen_add(0, 0, base + longint'(i * 20), 5 + i % 7);
  for (int b = 1; b < 13; b++) gen_add(b, 1, 70000 + longint'(b * 5000), 3);
  wait_settled(20);
  lost_before    = flow_held_lost;
  flow_held_peak = 0;
  gen_add(0, 0, base - 3000, 9);
  for (int round = 0; round < 2; round++) begin
    for (int b = 1; b < 13; b++) begin
      far = 70000 + longint'(b * 5000) - 600 * longint'(round + 1);
      gen_add(b, 1, far, 4 + round);
    end
  end
  wait_settled(60);
  flow_expect(flow_held_lost == lost_before,
              $sformatf("%0d held writes lost during a long spill", flow_held_lost - lost_before));
  $display("flow: wait buffer peak %0d entries during the long spill", flow_held_peak);
  for (int b = 1; b < 13; b++) check_ladder(2 * b + 1, "flow held many");
  check_ladder(0, "flow held many spill");
  for (int b = 1; b < 13; b++) flow_drain(b, 1, 10);
  flow_drain(0, 0, 220);
  check_ladder(0, "flow held many drained");
endtask

// ---------------------------------------------------------------------------
// Review finding DR-1
// ---------------------------------------------------------------------------
// Ask side with A = 0, touch 300 and next level 700, and an overflow level
// so that the slide needs the engine. Deleting the touch starts a worse
// slide to 320, and an add at 300 follows two cycles later. Against the old
// anchor that add lies in the guard band, so placed there it would write
// slot 300, which after the slide means key 4,396.
task automatic flow_dr1(int book);
  int bs;
  bs = 2 * book + 1;
  gen_clear(book);
  wait_settled(20);
  gen_add(book, 1, 330, 5);
  gen_add(book, 1, 700, 6);
  gen_add(book, 1, 5000, 7);
  gen_add(book, 1, 300, 8);
  gen_delete(book, 1, 330, 0);
  wait_settled(20);
  flow_expect(model.anchor[bs] == 0, "DR-1 case does not start from anchor 0");
  gen_delete(book, 1, 300, 0);
  gen_add(book, 1, 300, 9);
  gen_add(book, 1, 4396, 2);
  wait_settled(40);
  check_ladder(bs, "flow DR-1");
  for (int i = 0; i < 40; i++) gen_add(book, 1, 710 + longint'(i * 10), 1 + i);
  wait_settled(20);
  flow_drain(book, 1, 60);
  check_ladder(bs, "flow DR-1 drained");
endtask

task automatic flow_cases();
  flow_better_ladder(12, 1);
  flow_better_deferred(13, 0);
  flow_worse_deferred(14, 1);
  flow_held_many();
  flow_dr1(15);
  $display("flow: moving changes %0d, held %0d, deferred %0d, parked %0d, held writes lost %0d",
           flow_moving, flow_held, flow_deferred, flow_parked, flow_held_lost);
endtask
