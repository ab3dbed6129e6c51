// =============================================================================
// tests_flow.svh : events of a sliding book at the full input rate
// =============================================================================

import "DPI-C" function int sdw_model_anchor(input int book, input int side, output longint anchor);

localparam int     GenFlowBook   = 23;
localparam longint FlowWindowEnd = 4095;
localparam int     FlowSerial    = 50_000;

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// Anchors are multiples of 64 with every ask above every bid, so no book is
// crossed. The first level of a side goes at anchor + 340.
function automatic longint flow_anchor(int book, int side);
  return side != 0 ? 64 * (20_000 + 200 * longint'(book)) : -64 * (19_000 + 200 * longint'(book));
endfunction

int flow_next_serial[NumBooks];

function automatic int flow_serial(int book);
  flow_next_serial[book]++;
  return FlowSerial + flow_next_serial[book];
endfunction

function automatic longint flow_touch(int book, int side, output bit found);
  longint best = 0;
  longint key;
  found = 1'b0;
  foreach (tracked[id]) begin
    if (tracked[id].book != book || tracked[id].side != side) continue;
    key = key_of(side, tracked[id].price);
    if (!found || key < best) best = key;
    found = 1'b1;
  end
  return best;
endfunction

function automatic int flow_level_orders(int book, int side, longint key);
  int orders = 0;
  foreach (tracked[id])
    if (tracked[id].book == book && tracked[id].side == side && key_of(side, tracked[id].price) == key) orders++;
  return orders;
endfunction

// Ordinary events that never move a touch. An add goes to an existing level
// when spread is 0, otherwise up to spread - 1 keys behind the touch. A
// delete never takes the last order of the touch.
function automatic void flow_ordinary(int books[$], int events, int spread);
  bit [OrderIdW-1:0] ids[$];
  bit [OrderIdW-1:0] id;
  int                book;
  int                side;
  int                choice;
  bit                found;
  longint            touch;
  longint            key;

  for (int n = 0; n < events; n++) begin
    book = books[draw(books.size())];
    side = int'(draw(2));
    ids.delete();
    foreach (tracked[entry]) if (tracked[entry].book == book && tracked[entry].side == side) ids.push_back(entry);
    if (ids.size() == 0) begin
      side = 1 - side;
      foreach (tracked[entry]) if (tracked[entry].book == book && tracked[entry].side == side) ids.push_back(entry);
    end
    if (ids.size() == 0) continue;
    touch  = flow_touch(book, side, found);
    id     = ids[draw(ids.size())];
    key    = key_of(side, tracked[id].price);
    choice = int'(draw(100));

    if (choice < 30) begin
      if (spread > 0) key = touch + longint'(draw(spread));
      sc_add(book, side, flow_serial(book), price_of(side, key), 1 + draw(50));
    end else if (choice < 55) begin
      directed.modify(book, id, tracked[id].price, 1 + draw(60));
      tracked[id].qty = directed.beats[$][159:128];
    end else if (choice < 75 && tracked[id].qty > 1) begin
      directed.execute(book, id, 1);
      tracked[id].qty -= 1;
    end else if (key != touch || flow_level_orders(book, side, key) > 1) begin
      directed.delete_order(book, id);
      tracked.delete(id);
    end else begin
      sc_add(book, side, flow_serial(book), tracked[id].price, 1 + draw(50));
    end
  end
endfunction

// A side built around anchor + 340 with ladder levels behind the touch and
// extra levels at the given offsets from the anchor
function automatic void flow_build_side(int book, int side, int ladder, longint offsets[$]);
  longint a = flow_anchor(book, side);
  key_add(book, side, 0, a + 340, 100);
  for (int i = 1; i <= ladder; i++) key_add(book, side, i, a + 340 + i, 10 + i);
  foreach (offsets[i]) key_add(book, side, 100 + i, a + offsets[i], 20 + i);
endfunction

task automatic flow_begin();
  slide_test_begin();
  consumer_on = 1'b1;
  for (int b = 0; b < NumBooks; b++) flow_next_serial[b] = 0;
endtask

// The failure report is cut short after a few cases, so the books that
// differ are counted here as well
task automatic flow_snapshots(int books[$], string phase);
  int first_end = snap_total_ends;
  int differ = 0;
  int ends;
  $display("INFO snapshot: %s, walks start at cycle %0d", phase, cycle);
  foreach (books[i]) begin
    ends = snap_ends[books[i]];
    snapshot_book(books[i], 1'b1);
    if (snap_ends[books[i]] == ends) $display("INFO snapshot: walk of book %0d did not end", books[i]);
    if (sdw_consumer_equals_model(books[i]) == 0) begin
      differ++;
      $display("INFO snapshot: book %0d differs from the model, %0d bid and %0d ask levels sent, model %0d/%0d",
               books[i], snap_levels[books[i]][0], snap_levels[books[i]][1],
               sdw_model_level_count(books[i], 0), sdw_model_level_count(books[i], 1));
    end
  end
  $display("INFO snapshot: %s, %0d walks ended, %0d of %0d books differ from the model, %0d consumer faults",
           phase, snap_total_ends - first_end, differ, books.size(), snap_consumer_faults);
endtask

task automatic flow_summary(string test);
  $display("INFO %s: %0d records, %0d differ from the model, max latency %0d cycles over events of books not stopped, %0d over %0d cycles, %0d cycles with s_axis_tready low and a beat offered, %0d slides over %0d cycles",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.max_latency, scoreboard.late_count,
           LatencyLimit, input_stalls, scoreboard.slide_over, SlideLimit);
  if (scoreboard.outstanding() != 0) fail($sformatf("%0d records never came", scoreboard.outstanding()));
  if (scoreboard.late_count != 0)
    fail_figure($sformatf("%0d records of events of books not stopped came later than %0d cycles",
                          scoreboard.late_count, LatencyLimit));
endtask

function automatic void flow_list(ref int books[$], input int first, input int count);
  books.delete();
  for (int b = first; b < first + count; b++) books.push_back(b);
endfunction

// -----------------------------------------------------------------------------
// Review cases DR-1 and DR-2 on both sides
// -----------------------------------------------------------------------------
// Keys are relative to the anchor a that the first add sets. The worse slide
// from a to a + 320 frees the words of [a, a + 319], which then hold
// [a + 4096, a + 4415].
function automatic void dr1_worse_then_add(int book, int side, bit restore_level);
  longint a = flow_anchor(book, side);
  key_add(book, side, 0, a + 340);
  key_add(book, side, 1, a + 300);
  key_add(book, side, 2, a + 700);
  if (restore_level) key_add(book, side, 3, a + 4200, 7);
  key_delete(book, side, 0);

  // Deleting the touch slides to a + 320. The add right behind it lies before
  // the new window and must not land in slot a + 300, which then means a + 4396.
  key_delete(book, side, 1);
  key_add(book, side, 10, a + 300, 3);

  // Two adds at one new best price while a better slide spills a + 4000 and
  // a + 4010. The window is [a - 64, a + 4031] before it.
  key_add(book, side, 11, a + 4000, 5);
  key_add(book, side, 12, a + 4010, 6);
  key_add(book, side, 13, a - 400, 8);
  key_add(book, side, 14, a - 400, 9);
  key_add(book, side, 15, a - 399, 4);

  // Inside the old window but past the new one, so it belongs to overflow
  key_add(book, side, 16, a + 3500, 2);
  key_delete(book, side, 13);
  key_execute(book, side, 14, 2);
endfunction

// The side loses its last level while its worse slide restores a + 4150, then
// gets a new anchor whose window holds that key again
function automatic void release_during_slide(int book, int side);
  longint a = flow_anchor(book, side);
  key_add(book, side, 0, a + 340);
  key_add(book, side, 1, a + 300);
  key_delete(book, side, 0);
  key_add(book, side, 2, a + 4150, 10);
  key_delete(book, side, 1);
  key_delete(book, side, 2);
  key_add(book, side, 3, a + 4000, 3);
  key_add(book, side, 4, a + 4200, 4);
endfunction

// The worse slide restores a + 4148 into a word it also frees
function automatic void dr2_restore(int book, int side);
  longint a = flow_anchor(book, side);
  key_add(book, side, 0, a + 340);
  key_add(book, side, 1, a + 300);
  key_add(book, side, 2, a + 700);
  key_add(book, side, 3, a + 4148, 7);
  key_delete(book, side, 0);
  key_delete(book, side, 1);
endfunction

task automatic test_slide_dr1();
  string test = "slide_dr1";
  int    books[$];

  flow_begin();
  dr1_worse_then_add(0, 1, 1'b0);
  dr1_worse_then_add(0, 0, 1'b0);
  dr2_restore(1, 1);
  dr2_restore(1, 0);
  dr1_worse_then_add(2, 1, 1'b1);
  dr1_worse_then_add(2, 0, 1'b1);
  release_during_slide(5, 1);
  release_during_slide(5, 0);
  scoreboard.print_latency = 1'b1;
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "DR-1 and DR-2 on asks then bids, one book at a time");
  flow_list(books, 0, 3);
  books.push_back(5);
  flow_snapshots(books, "after the review cases");

  // The restored level must still be found when it becomes the touch
  key_delete(1, 1, 2);
  key_delete(1, 0, 2);
  window_phase(test, "restored levels made the touch");
  flow_snapshots(books, "after the restored levels became the touch");
  slide_test_end();
  flow_summary(test);
  if (scoreboard.model_slides < 18) fail($sformatf("only %0d model slides", scoreboard.model_slides));
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Review case DR-5
// -----------------------------------------------------------------------------
// The E1 side holds its touch at a + 340, 12 ladder levels and 4 levels in
// (a + 3455, a + 4095], which the better slide to a - 640 spills. The other
// side holds a touch and 12 ladder levels.
function automatic void dr5_build(int book, int slide_side);
  longint deep[$] = '{3500, 3600, 3800, 4000};
  longint none[$];
  flow_build_side(book, slide_side, 12, deep);
  flow_build_side(book, 1 - slide_side, 12, none);
endfunction

// E1 adds 600 ticks better than the touch, E2 deletes an ask ladder level two
// cycles later, and 20 ladder events of the book follow at the full rate
function automatic void dr5_events(int book, int slide_side);
  int books[$] = '{book};
  key_add(book, slide_side, 200, flow_anchor(book, slide_side) + 340 - 600, 40);
  key_delete(book, 1, 5);
  flow_ordinary(books, 20, 0);
endfunction

task automatic test_slide_dr5();
  string test = "slide_dr5";
  int    books[$] = '{3, 4};

  flow_begin();
  dr5_build(3, 1);
  dr5_build(4, 0);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  scoreboard.print_latency = 1'b1;
  dr5_events(3, 1);
  window_phase(test, "E1 on the ask side, E2 and 20 events behind it");
  dr5_events(4, 0);
  window_phase(test, "E1 on the bid side, E2 and 20 events behind it");
  scoreboard.print_latency = 1'b0;

  flow_snapshots(books, "after both slides");
  slide_test_end();
  flow_summary(test);
  if (scoreboard.model_large_moves + scoreboard.model_small_moves < 2)
    fail("E1 did not start a slide that moves levels");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Many books stopped during a long spill
// -----------------------------------------------------------------------------
// Book 15 spills 120 levels from the far end of its ask window. Right behind
// its trigger, books 0 to 11 each add a best level 450 ticks better than their
// touch, before their window, and each spills 2 far levels of its own, which
// stops that book too while the other books pass.
localparam int HeldBooks = 12;
localparam int LongBook  = 15;

task automatic test_held_many();
  string  test = "held_many";
  int     books[$];
  int     all_books[$];
  longint far[$] = '{4000, 4050};
  longint spill[$];
  longint none[$];

  flow_begin();
  for (int i = 0; i < 120; i++) spill.push_back(3616 + 4 * i);
  flow_build_side(LongBook, 1, 10, spill);
  flow_build_side(LongBook, 0, 4, none);
  for (int b = 0; b < HeldBooks; b++) begin
    flow_build_side(b, b % 2, 5, far);
    flow_build_side(b, 1 - b % 2, 3, none);
  end
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  key_add(LongBook, 1, 300, flow_anchor(LongBook, 1) + 340 - 540, 30);
  for (int b = 0; b < HeldBooks; b++) key_add(b, b % 2, 300, flow_anchor(b, b % 2) + 340 - 450, 30 + b);
  flow_list(books, 0, HeldBooks);
  books.push_back(LongBook);
  flow_ordinary(books, 400, 8);
  window_phase(test, "long spill, 12 more books sliding, then ordinary traffic");

  flow_list(all_books, 0, NumBooks);
  flow_snapshots(all_books, "every book");
  slide_test_end();
  flow_summary(test);
  if (scoreboard.model_large_moves == 0 || scoreboard.model_slides < HeldBooks + 1)
    fail("the triggers did not make the intended slides");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// More sliding sides than engine contexts
// -----------------------------------------------------------------------------
// In each of books 0 to 7 the bid side slides better by an add 500 ticks above
// its touch, spilling 2 far levels, and the ask side slides worse by deleting
// its touch, restoring a level at a + 4300. Then the bids of books 0 and 1
// slide better again and the asks of books 2 and 3 reverse. Books 8 to 15
// repeat this with each second move two books behind the first, so it is
// decided while its side's first slide runs.
localparam int ManyBooks = 8;

function automatic void many_first(int book);
  key_add(book, 0, 300, flow_anchor(book, 0) + 340 - 500, 30);
  key_delete(book, 1, 0);
endfunction

function automatic void many_second(int book, int side);
  if (side == 0) key_add(book, 0, 301, flow_anchor(book, 0) + 340 - 1000, 31);
  else key_add(book, 1, 301, flow_anchor(book, 1) + 200, 32);
endfunction

function automatic void many_build(int book);
  longint bid_levels[$] = '{3300, 4000, 4050};
  longint ask_levels[$] = '{1000, 1001, 1002, 1003, 4300};
  flow_build_side(book, 0, 5, bid_levels);
  flow_build_side(book, 1, 0, ask_levels);
endfunction

// Levels just inside and just past the window the model holds for each side
function automatic void many_probe(int book, int serial);
  longint anchor;
  for (int side = 0; side < 2; side++) begin
    if (sdw_model_anchor(book, side, anchor) == 0) continue;
    key_add(book, side, serial, anchor + FlowWindowEnd - 2, 3);
    key_add(book, side, serial + 1, anchor + FlowWindowEnd + 3, 4);
    key_add(book, side, serial + 2, anchor + 300, 5);
  end
endfunction

// Both sides of books 0 to 7 slide better by 500 ticks, and each bid again by
// 500 more, 1 to 4 events after its first, so second decisions of different
// sides meet the engine at different points of their first slides
function automatic void many_staggered();
  longint bid_touch[ManyBooks];
  longint ask_touch[ManyBooks];
  int     due[ManyBooks];
  bit     moved[ManyBooks];
  int     position = 0;
  bit     found;

  for (int b = 0; b < ManyBooks; b++) begin
    bid_touch[b] = flow_touch(b, 0, found);
    ask_touch[b] = flow_touch(b, 1, found);
    moved[b]     = 1'b0;
  end
  for (int step = 0; step < 2 * ManyBooks; step++) begin
    if (step < ManyBooks) begin
      key_add(step, 0, 500, bid_touch[step] - 500, 40);
      key_add(step, 1, 500, ask_touch[step] - 500, 41);
      position += 2;
      due[step] = position + step % 4;
    end
    for (int b = 0; b < ManyBooks && b <= step; b++) begin
      if (moved[b] || (due[b] > position && step < ManyBooks)) continue;
      key_add(b, 0, 501, bid_touch[b] - 1000, 42);
      moved[b] = 1'b1;
      position++;
    end
  end
endfunction

task automatic test_slide_many_sides();
  string test = "slide_many_sides";
  int    books[$];

  flow_begin();
  for (int b = 0; b < 2 * ManyBooks; b++) many_build(b);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  for (int b = 0; b < ManyBooks; b++) many_first(b);
  for (int b = 0; b < 4; b++) many_second(b, b / 2);
  window_phase(test, "books 0 to 7, 16 sides slid, 4 of them again while moving");

  for (int b = ManyBooks; b < 2 * ManyBooks; b++) begin
    many_first(b);
    if (b >= ManyBooks + 2 && b < ManyBooks + 6) many_second(b - 2, (b - ManyBooks - 2) / 2);
  end
  window_phase(test, "books 8 to 15, each second move two books behind its first");
  flow_list(books, 0, 2 * ManyBooks);
  flow_snapshots(books, "after the slides");

  // Placement against the anchors the model holds now
  for (int b = 0; b < 2 * ManyBooks; b++) many_probe(b, 400);
  window_phase(test, "levels placed at each window end and near each guard band");
  flow_snapshots(books, "after the placement probes");

  many_staggered();
  window_phase(test, "books 0 to 7, both sides better, bids again 1 to 4 events later");
  flow_snapshots(books, "after the staggered second slides");
  slide_test_end();
  flow_summary(test);
  if (scoreboard.model_slides < 8 * ManyBooks)
    fail($sformatf("only %0d model slides", scoreboard.model_slides));
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Guard-band walk with most of the flow on the walking book
// -----------------------------------------------------------------------------
task automatic test_slide_flow_rate(longint events);
  string test = "slide_flow_rate";
  int    focus = int'(seed & 15);
  int    books[$] = '{focus};

  flow_begin();
  restart(SourceGenerator, GenFlowBook, seed, events);
  wait_drained();
  check_registers_against_model();
  flow_snapshots(books, "focus book after the walk");
  slide_test_end();
  flow_summary(test);
  $display("INFO %s: focus book %0d slid %0d times", test, focus,
           scoreboard.model_slide_count[2*focus] + scoreboard.model_slide_count[2*focus+1]);
  if (scoreboard.model_slide_count[2*focus] + scoreboard.model_slide_count[2*focus+1] < 1000)
    fail("the focus book crossed its guard band fewer than 1,000 times");
endtask
