// =============================================================================
// tests_window.svh : empty ladders, empty windows and deep refills
// =============================================================================

import "DPI-C" function int sdw_model_ovf_levels(input int book, input int side);

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// Anchor of a case side, a multiple of 64. The first level of a side is added
// at anchor + 340, so the block sets exactly this anchor. Bid keys are
// negative, which keeps every bid price positive.
function automatic longint case_anchor(int book, int side);
  return side != 0 ? 64 * (4_000 + 400 * longint'(book)) : -64 * (30_000 + 400 * longint'(book));
endfunction

function automatic int case_serial(int side, int index);
  return 10_000 * side + index;
endfunction

function automatic void key_add(int book, int side, int index, longint key, int unsigned qty = 10);
  sc_add(book, side, case_serial(side, index), price_of(side, key), qty);
endfunction

function automatic void key_delete(int book, int side, int index);
  sc_delete(book, case_serial(side, index));
endfunction

function automatic void key_modify(int book, int side, int index, longint key, int unsigned qty = 10);
  sc_modify(book, case_serial(side, index), price_of(side, key), qty);
endfunction

// A partial execute leaves the rest, quantity 0 executes all that is left
function automatic void key_execute(int book, int side, int index, int unsigned qty);
  bit [OrderIdW-1:0] id = order_id(book, case_serial(side, index));
  if (qty == 0 || qty >= tracked[id].qty) begin
    directed.execute(book, id, tracked[id].qty);
    tracked.delete(id);
  end else begin
    directed.execute(book, id, qty);
    tracked[id].qty -= qty;
  end
endfunction

// Sequence numbers again in stream order, after beats of one book were
// reordered among themselves
function automatic void renumber_sequences();
  int            counts[NumBooks] = '{default: 0};
  bit [SeqW-1:0] next[NumBooks];
  int            book;
  foreach (directed.beats[i]) counts[int'(directed.beats[i][11:8])]++;
  for (int b = 0; b < NumBooks; b++) next[b] = directed.next_seq[b] - SeqW'(counts[b]);
  foreach (directed.beats[i]) begin
    book = int'(directed.beats[i][11:8]);
    directed.beats[i][191:160] = next[book];
    next[book]++;
  end
endfunction

// Round robin over books, each book's own order kept
function automatic void interleave_books();
  bit [BeatW-1:0] queues[NumBooks][$];
  int             left = 0;
  foreach (directed.beats[i]) begin
    queues[int'(directed.beats[i][11:8])].push_back(directed.beats[i]);
    left++;
  end
  directed.beats.delete();
  while (left > 0) begin
    for (int b = 0; b < NumBooks; b++) begin
      if (queues[b].size() == 0) continue;
      directed.beats.push_back(queues[b].pop_front());
      left--;
    end
  end
endfunction

// The beats queued so far, then every register the model predicts
task automatic window_phase(string test, string phase);
  logic [ApbDataW-1:0] level;
  logic [ApbDataW-1:0] slides;
  bit                  error;
  logic [ApbDataW-1:0] expected_level;

  last_progress_cycle = cycle;
  wait_drained();
  apb_read(12'h028, level, error);
  apb_read(12'h090, slides, error);
  expected_level = expected_ovf_level();
  $display("INFO %s: %s, OVF_LEVEL %0d/%0d (expected %0d/%0d), CNT_SLIDE %0d (model %0d), STALE 0x%04h",
           test, phase, level[8:0], level[24:16], expected_level[8:0], expected_level[24:16], slides,
           sdw_model_counter('h090), model_stale_bits());
  check_registers_against_model();
endtask

task automatic window_summary(string test);
  $display("INFO %s: %0d records, %0d differ from the model, %0d late, %0d side-cycles with an empty ladder above levels",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.late_count, fill_empty_below);
  if (model_stale_bits() != 0 || sdw_model_err_status() != 0)
    fail($sformatf("model shows stale books 0x%04h and ERR_STATUS 0x%03h, none intended", model_stale_bits(),
                   sdw_model_err_status()));
endtask

// -----------------------------------------------------------------------------
// Empty ladder above remaining levels
// -----------------------------------------------------------------------------
// A side holds 36 lone-order levels at its touch and a few levels below the
// ladder. Mode 0 keeps them in the window inside the guard band, mode 1 in the
// window beyond the band, mode 2 in the overflow store and mode 3 in both. The
// 36 levels are deleted best first at the full rate of one book, then after
// 0 to 2 events of the other side one event of the side arrives, while the
// ladder may still be empty.
function automatic void empty_ladder_remaining(int book, int side, int mode, ref longint keys[$]);
  longint a = case_anchor(book, side);
  longint offsets[3];
  case (mode)
    0:       offsets = '{480, 481, 500};
    1:       offsets = '{2000, 2001, 2500};
    2:       offsets = '{4600, 4601, 5200};
    default: offsets = '{2000, 4600, 5200};
  endcase
  keys.delete();
  foreach (offsets[i]) keys.push_back(a + offsets[i]);
endfunction

function automatic void empty_ladder_build(int book, int side, int mode);
  longint a = case_anchor(book, side);
  longint o = case_anchor(book, 1 - side);
  longint keys[$];
  for (int i = 0; i < 36; i++) key_add(book, side, i, a + 340 + i, 10 + i);
  empty_ladder_remaining(book, side, mode, keys);
  foreach (keys[i]) key_add(book, side, 100 + i, keys[i], 5 + i);
  key_add(book, 1 - side, 0, o + 340, 7);
  key_add(book, 1 - side, 1, o + 345, 8);
endfunction

function automatic void empty_ladder_drain(int book, int side, int mode, int kind, int gap);
  longint a = case_anchor(book, side);
  longint o = case_anchor(book, 1 - side);
  longint keys[$];
  empty_ladder_remaining(book, side, mode, keys);
  for (int i = 0; i < 36; i++) key_delete(book, side, i);
  for (int i = 0; i < gap; i++) key_modify(book, 1 - side, i % 2, o + 340 + 5 * (i % 2), 20 + i);
  case (kind)
    0: key_add(book, side, 200, a + 341, 3);
    1: key_add(book, side, 200, keys[2] + 700, 3);
    2: key_delete(book, side, 100);
    3: key_execute(book, side, 100, 2);
    default: key_modify(book, side, 100, keys[0] + 40, 6);
  endcase
  key_add(book, side, 201, a + 340, 4);
  key_add(book, side, 202, keys[1] + 1, 5);
endfunction

task automatic test_empty_ladder();
  string test = "empty_ladder";
  slide_test_begin();
  for (int book = 0; book < NumBooks; book++) empty_ladder_build(book, book % 2, (book >> 1) % 4);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  for (int book = 0; book < NumBooks; book++)
    empty_ladder_drain(book, book % 2, (book >> 1) % 4, book % 5, (book >> 2) % 3);
  window_phase(test, "ladders drained, one event in each gap");

  for (int book = 0; book < NumBooks; book++) sc_drain(book);
  interleave_books();
  window_phase(test, "every order deleted");
  slide_test_end();
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Window empty while the overflow store holds levels
// -----------------------------------------------------------------------------
// Six levels at the touch, the rest more than a window deeper. The variant
// picks the deep keys and how the last window level goes:
//   0  deep levels right past the window end, last level deleted
//   1  deep levels spread over several windows, last level deleted
//   2  last level moved by a modify to a key past the window end
//   3  last level fully executed
//   4  as 0, then an add at the old touch right behind the emptying event
//   5  both sides of the book empty their windows in neighbouring events
function automatic void window_deep_keys(longint a, int variant, ref longint keys[$]);
  keys.delete();
  case (variant)
    1: begin
      keys.push_back(a + 4100);
      keys.push_back(a + 9000);
      keys.push_back(a + 9001);
      keys.push_back(a + 20_000);
      keys.push_back(a + 20_070);
    end
    2: begin
      keys.push_back(a + 8000);
      keys.push_back(a + 8001);
      keys.push_back(a + 12_000);
    end
    default: for (int i = 0; i < 12; i++) keys.push_back(a + WindowKeys + 7 * i);
  endcase
endfunction

function automatic void window_build_side(int book, int side, int variant);
  longint a = case_anchor(book, side);
  longint keys[$];
  for (int i = 0; i < 6; i++) key_add(book, side, i, a + 340 + i, 5 + i);
  window_deep_keys(a, variant, keys);
  foreach (keys[i]) key_add(book, side, 100 + i, keys[i], 2 + i);
endfunction

function automatic void window_build(int book, int side, int variant);
  window_build_side(book, side, variant);
  if (variant == 5) window_build_side(book, 1 - side, variant);
  else key_add(book, 1 - side, 0, case_anchor(book, 1 - side) + 340, 9);
endfunction

function automatic void window_empty_side(int book, int side, int variant);
  longint a = case_anchor(book, side);
  for (int i = 0; i < 5; i++) key_delete(book, side, i);
  case (variant)
    2:       key_modify(book, side, 5, a + 4300, 4);
    3:       key_execute(book, side, 5, 0);
    default: key_delete(book, side, 5);
  endcase
endfunction

function automatic void window_empty(int book, int side, int variant);
  longint a = case_anchor(book, side);
  if (variant == 5) begin
    for (int i = 0; i < 5; i++) begin
      key_delete(book, side, i);
      key_delete(book, 1 - side, i);
    end
    key_delete(book, side, 5);
    key_delete(book, 1 - side, 5);
    return;
  end
  window_empty_side(book, side, variant);
  if (variant == 4) key_add(book, side, 300, a + 340, 3);
endfunction

// The window empties once more where deep levels are left
function automatic void window_follow(int book, int side, int variant);
  longint a = case_anchor(book, side);
  case (variant)
    1: begin
      key_delete(book, side, 100);
      key_add(book, side, 301, a + 9500, 2);
      key_delete(book, side, 101);
      key_delete(book, side, 102);
      key_delete(book, side, 301);
    end
    2: begin
      key_delete(book, side, 5);
      key_modify(book, side, 100, a + 30_000, 3);
    end
    4: begin
      key_delete(book, side, 300);
      key_execute(book, side, 100, 0);
    end
    default: for (int i = 0; i < 3; i++) key_delete(book, side, 100 + i);
  endcase
endfunction

// Books 0 to 5 and 6 to 11 run the six variants on opposite sides
function automatic int window_side(int book);
  return (book + book / 6) % 2;
endfunction

task automatic test_window_empty();
  string test = "window_empty";
  slide_test_begin();
  for (int book = 0; book < 12; book++) window_build(book, window_side(book), book % 6);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "levels built past the window");
  for (int book = 0; book < 12; book++)
    if (sdw_model_ovf_levels(book, window_side(book)) == 0)
      fail($sformatf("book %0d side %0d holds no overflow level after the build", book, window_side(book)));

  for (int book = 0; book < 12; book++) window_empty(book, window_side(book), book % 6);
  window_phase(test, "windows emptied, one book at a time");

  for (int book = 0; book < 12; book++) window_follow(book, window_side(book), book % 6);
  interleave_books();
  window_phase(test, "emptied again");

  for (int book = 0; book < 12; book++) sc_drain(book);
  interleave_books();
  window_phase(test, "every order deleted");
  slide_test_end();
  if (scoreboard.model_slides < 24) fail($sformatf("only %0d model slides", scoreboard.model_slides));
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Modify from the ladder to beyond the window and back
// -----------------------------------------------------------------------------
function automatic void modify_build_side(int book, int side);
  longint a = case_anchor(book, side);
  for (int i = 0; i < 40; i++) key_add(book, side, i, a + 340 + i, 10 + i);
  key_add(book, side, 40, a + 1500, 3);
  key_add(book, side, 41, a + 1501, 4);
  key_add(book, side, 42, a + 7000, 5);
endfunction

function automatic void modify_moves_side(int book, int side);
  longint a = case_anchor(book, side);

  // Touch out and back
  key_modify(book, side, 0, a + 5000, 11);
  key_modify(book, side, 0, a + 340, 12);

  // Level 10 out and back onto its old key
  key_modify(book, side, 10, a + 6000, 21);
  key_modify(book, side, 10, a + 350, 22);

  // Last ladder level to the first key past the window, the last key inside
  // it, and back
  key_modify(book, side, 33, a + WindowKeys, 31);
  key_modify(book, side, 33, a + WindowKeys - 1, 32);
  key_modify(book, side, 33, a + 373, 33);

  // Touch several windows deep, to another overflow key, then one tick better
  key_modify(book, side, 0, a + 20_000, 13);
  key_modify(book, side, 0, a + 5001, 14);
  key_modify(book, side, 0, a + 339, 15);

  // Past the guard band, which slides, and back beyond the window
  key_modify(book, side, 1, a + 200, 16);
  key_modify(book, side, 1, a + 4500, 17);

  // Overflow to overflow, size only, and two window levels below the ladder
  key_modify(book, side, 42, a + 7000, 18);
  key_modify(book, side, 42, a + 8000, 19);
  key_modify(book, side, 40, a + 1501, 20);
  key_modify(book, side, 41, a + 1600, 23);

  // Back into the ladder from past the window
  key_modify(book, side, 42, a + 345, 24);
  key_modify(book, side, 1, a + 341, 25);
endfunction

task automatic test_modify_window();
  string          test = "modify_window";
  bit [BeatW-1:0] merged[$];
  slide_test_begin();
  for (int book = 0; book < NumBooks; book++) begin
    modify_build_side(book, 0);
    modify_build_side(book, 1);
  end
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  // Bid and ask moves alternate within each book
  for (int book = 0; book < NumBooks; book++) begin
    bit [BeatW-1:0] bids[$];
    bit [BeatW-1:0] asks[$];
    modify_moves_side(book, 0);
    bids = directed.beats;
    directed.beats.delete();
    modify_moves_side(book, 1);
    asks = directed.beats;
    directed.beats.delete();
    while (bids.size() != 0 || asks.size() != 0) begin
      if (bids.size() != 0) merged.push_back(bids.pop_front());
      if (asks.size() != 0) merged.push_back(asks.pop_front());
    end
  end
  directed.beats = merged;
  renumber_sequences();
  interleave_books();
  window_phase(test, "orders moved past the window and back, books interleaved");

  for (int book = 0; book < NumBooks; book++) sc_drain(book);
  interleave_books();
  window_phase(test, "every order deleted");
  slide_test_end();
  if (sdw_model_ovf_high_water() < 2 * NumBooks || scoreboard.model_slides < NumBooks)
    fail("the moves did not reach the overflow store or slide");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Refills that continue into the overflow store
// -----------------------------------------------------------------------------
// A side whose shallower levels lie in the window and whose deeper ones lie
// past it, drained best first by deletes and executes at the full rate. Six
// cases hold 200 overflow levels, so the shared store never fills.
//   0  30 window levels, 30 levels right past the window end
//   1  20 window levels, 40 overflow levels 500 keys apart
//   2  30 window levels, 30 overflow levels, partial executes first
function automatic void deep_build(int book, int side, int variant);
  longint a = case_anchor(book, side);
  int     near = variant == 1 ? 20 : 30;
  for (int i = 0; i < near; i++) key_add(book, side, i, a + 340 + 3 * i, 10 + i);
  for (int i = 0; i < 60 - near; i++)
    key_add(book, side, near + i, variant == 1 ? a + 4200 + 500 * i : a + 4100 + 3 * i, 50 + i);
  key_add(book, 1 - side, 0, case_anchor(book, 1 - side) + 340, 9);
endfunction

function automatic void deep_drain(int book, int side, int variant);
  for (int i = 0; i < 60; i++) begin
    if (variant == 2 && i % 3 == 0) key_execute(book, side, i, 1);
    if (i % 2 != 0) key_execute(book, side, i, 0);
    else key_delete(book, side, i);
  end
endfunction

task automatic test_deep_refill();
  string test = "deep_refill";
  slide_test_begin();
  for (int book = 0; book < 6; book++) deep_build(book, book % 2, book % 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");
  for (int book = 0; book < 6; book++)
    if (sdw_model_ovf_levels(book, book % 2) < 30)
      fail($sformatf("book %0d side %0d holds %0d overflow levels after the build", book, book % 2,
                     sdw_model_ovf_levels(book, book % 2)));

  // One book at a time, then two books interleaved
  for (int book = 0; book < 4; book++) deep_drain(book, book % 2, book % 3);
  window_phase(test, "books 0 to 3 drained one at a time");
  for (int book = 4; book < 6; book++) deep_drain(book, book % 2, book % 3);
  interleave_books();
  window_phase(test, "books 4 and 5 drained together");

  for (int book = 0; book < 6; book++) sc_drain(book);
  interleave_books();
  window_phase(test, "every order deleted");
  slide_test_end();
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Drain after an anchor switch
// -----------------------------------------------------------------------------
// A side holds its touch at 340, 31 levels from 600 spaced 40 apart, 2 to 6
// window levels from 3,000 spaced 4 apart and 1 to 5 levels spaced 100 apart
// past the window. Up to three levels from 1,000 go first, one at a time on a
// quiet block. The touch then goes, which switches the anchor to 256 with
// nothing to move, and the side is drained best first at one book's full rate
// with 0 to 3 extra idle cycles between deletes. The anchor follows the touch,
// and the jump to 3,000 moves it to 2,624. Deep levels from 6,000 are restored
// by that slide, while deep levels from 7,000 stay past the window until the
// last window level goes and the side slides to its first overflow level.
// Half of the cases add 8 levels from 12,000, which keep the book's deletes
// coming while the events stopped by those slides apply, and which the side
// slides to once the levels before them are gone.
import "DPI-C" function void sdw_model_level(input int book, input int side, input int index,
                                             output int price, output int unsigned qty,
                                             output int unsigned count);

localparam int SwitchCases = 3200;

typedef struct {
  int book;
  int side;
  int window_levels;
  int deep_levels;
  int tail_levels;
  int gap;
  int early;
  bit far;
} switch_case_t;

int     switch_side[NumBooks];
bit     switch_watch = 1'b0;
longint switch_emptied;
longint switch_restored;

function automatic switch_case_t switch_drain_case(int index);
  switch_case_t item;
  int           round = index / NumBooks;
  item.book          = (index + round) % NumBooks;
  item.side          = index % 2;
  item.gap           = (index / 2) % 4;
  item.window_levels = 2 + (index / 8) % 5;
  item.deep_levels   = 1 + (index / 40) % 5;
  item.early         = (index / 200) % 4;
  item.far           = (index / 800) % 2 != 0;
  item.tail_levels   = (index / 1600) % 2 != 0 ? 8 : 0;
  return item;
endfunction

function automatic void switch_build(switch_case_t item);
  longint a    = case_anchor(item.book, item.side);
  longint deep = item.far ? 7000 : 6000;
  key_add(item.book, item.side, 0, a + 340, 7);
  for (int i = 0; i < 31; i++) key_add(item.book, item.side, 1 + i, a + 600 + 40 * i, 10 + i);
  for (int i = 0; i < item.window_levels; i++) key_add(item.book, item.side, 100 + i, a + 3000 + 4 * i, 50 + i);
  for (int i = 0; i < item.deep_levels; i++) key_add(item.book, item.side, 200 + i, a + deep + 100 * i, 70 + i);
  for (int i = 0; i < item.tail_levels; i++) key_add(item.book, item.side, 300 + i, a + 12_000 + 100 * i, 80 + i);
  key_add(item.book, 1 - item.side, 0, case_anchor(item.book, 1 - item.side) + 340, 9);
endfunction

// Best first, without the touch and the levels deleted early
function automatic void switch_drain_side(switch_case_t item);
  for (int i = 0; i < 31; i++) if (i < 10 || i >= 10 + item.early) key_delete(item.book, item.side, 1 + i);
  for (int i = 0; i < item.window_levels; i++) key_delete(item.book, item.side, 100 + i);
  for (int i = 0; i < item.deep_levels; i++) key_delete(item.book, item.side, 200 + i);
  for (int i = 0; i < item.tail_levels; i++) key_delete(item.book, item.side, 300 + i);
endfunction

// Side left with levels, every one past the window as it stood before the
// event the model applied last
function automatic bit switch_past_window(int book, int side);
  int          price;
  int unsigned qty;
  int unsigned count;
  int          levels;
  longint      from_anchor;
  longint      to_anchor;
  longint      anchor;
  if (sdw_model_level_count(book, side) == 0) return 1'b0;
  sdw_model_level(book, side, 0, price, qty, count);
  if (sdw_model_last_slide(side, levels, from_anchor, to_anchor) != 0) anchor = from_anchor;
  else void'(sdw_model_anchor(book, side, anchor));
  return key_of(side, price) > anchor + WindowKeys - 1;
endfunction

// The model applies each event in the cycle its beat is accepted, so the
// falling edge after it sees that event's result
task automatic switch_watch_deletes();
  longint seen = events_accepted;
  int     levels;
  longint from_anchor;
  longint to_anchor;
  while (switch_watch) begin
    @(negedge clk);
    if (events_accepted == seen) continue;
    seen = events_accepted;
    for (int book = 0; book < NumBooks; book++) begin
      int side = switch_side[book];
      if (side < 0 || scoreboard.pending[book].size() == 0) continue;
      if (scoreboard.pending[book][$].index != seen - 1) continue;
      if (scoreboard.pending[book][$].event_beat[2:0] != EvDelete) continue;
      if (switch_past_window(book, side)) switch_emptied++;
      if (sdw_model_last_slide(side, levels, from_anchor, to_anchor) != 0 && levels > 0) switch_restored++;
    end
  end
endtask

task automatic test_switch_drain();
  string        test = "switch_drain";
  switch_case_t cases[$];
  switch_case_t item;
  longint       anchor;
  int           emptied_intended = 0;
  bit           early_left;

  slide_test_begin();
  switch_emptied  = 0;
  switch_restored = 0;
  for (int book = 0; book < NumBooks; book++) switch_side[book] = -1;
  switch_watch = 1'b1;
  fork
    switch_watch_deletes();
  join_none

  for (int round = 0; round * NumBooks < SwitchCases; round++) begin
    cases.delete();
    for (int book = 0; book < NumBooks; book++) switch_side[book] = -1;
    for (int index = round * NumBooks; index < (round + 1) * NumBooks && index < SwitchCases; index++) begin
      item = switch_drain_case(index);
      cases.push_back(item);
      switch_side[item.book] = item.side;
      emptied_intended += int'(item.far) + int'(item.tail_levels != 0);
    end

    // Build
    foreach (cases[i]) switch_build(cases[i]);
    interleave_books();
    if (round == 0) restart(SourceDirected, 0, 0, 0);
    window_phase(test, $sformatf("round %0d: sides built", round));
    foreach (cases[i])
      if (sdw_model_ovf_levels(cases[i].book, cases[i].side) != cases[i].deep_levels + cases[i].tail_levels)
        fail($sformatf("book %0d side %0d holds %0d overflow levels after the build, %0d intended", cases[i].book,
                       cases[i].side, sdw_model_ovf_levels(cases[i].book, cases[i].side),
                       cases[i].deep_levels + cases[i].tail_levels));

    // Early deletes
    for (int step = 0; step < 3; step++) begin
      early_left = 1'b0;
      foreach (cases[i]) begin
        if (cases[i].early <= step) continue;
        key_delete(cases[i].book, cases[i].side, 11 + step);
        early_left = 1'b1;
      end
      if (!early_left) break;
      interleave_books();
      window_phase(test, $sformatf("round %0d: early delete %0d", round, step + 1));
    end

    // Anchor switch
    foreach (cases[i]) key_delete(cases[i].book, cases[i].side, 0);
    interleave_books();
    window_phase(test, $sformatf("round %0d: touches deleted", round));
    foreach (cases[i]) begin
      if (sdw_model_anchor(cases[i].book, cases[i].side, anchor) == 0 ||
          anchor != case_anchor(cases[i].book, cases[i].side) + 256)
        fail($sformatf("book %0d side %0d has model anchor %0d after its touch went, A + 256 intended",
                       cases[i].book, cases[i].side, anchor));
    end

    // Drain one book at a time
    foreach (cases[i]) begin
      switch_drain_side(cases[i]);
      spaced_take(1 + cases[i].gap);
    end
    spaced_play();
    foreach (cases[i]) sc_drain(cases[i].book);
    interleave_books();
    window_phase(test, $sformatf("round %0d: drained best first, then the other sides", round));
  end

  switch_watch = 1'b0;
  slide_test_end();
  $display("INFO %s: %0d cases, %0d deletes left levels only past the window (%0d intended), %0d deletes slid levels in, %0d stopped records",
           test, SwitchCases, switch_emptied, emptied_intended, switch_restored, scoreboard.count_stopped());
  if (switch_emptied != emptied_intended)
    fail($sformatf("%0d deletes left a side with levels only past its window, %0d intended", switch_emptied,
                   emptied_intended));
  window_summary(test);
endtask
