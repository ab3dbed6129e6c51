// =============================================================================
// tests_slide.svh : anchor sliding and overflow store tests
// =============================================================================

// -----------------------------------------------------------------------------
// Slide pulses of the design
// -----------------------------------------------------------------------------
// run.sh defines SDW_SLIDE_PROBE only when sdw_top has the slide counter nets,
// so the other tests still build against a design without them.
`ifdef SDW_SLIDE_PROBE
localparam bit SlideProbe = 1'b1;

always @(posedge clk) begin
  if (rst_n && scoreboard != null && dut.sched_regs_slide)
    scoreboard.slide_pulse(int'(dut.sched_regs_slide_side), cycle);
end
`else
localparam bit SlideProbe = 1'b0;
`endif

// -----------------------------------------------------------------------------
// Overflow full in the errors test
// -----------------------------------------------------------------------------
// The store is empty here, so 256 asks beyond the window fill it and the next
// one is lost. The book is cleared afterwards to free the store again.
function automatic void overflow_full_row(int book);
  int p = base_price(book) + 7;
  for (int i = 0; i <= OvfEntries; i++) directed.add(book, 1, order_id(book, 2000 + i), p + 4500 + 3 * i, 5);
  directed.add(book, 1, order_id(book, 1999), p + 1, 5);
  directed.clear(book);
  directed.add(book, 0, order_id(book, 1998), p - 10, 5);
endfunction

// -----------------------------------------------------------------------------
// Common start and end of a slide test
// -----------------------------------------------------------------------------
task automatic slide_test_begin();
  scoreboard.check_slides = 1'b1;
  if (!SlideProbe) fail("sdw_top has no sched_regs_slide net, so slide latency cannot be measured");
endtask

task automatic slide_test_end();
  logic [ApbDataW-1:0] level;
  logic [ApbDataW-1:0] slides;
  bit                  error;
  logic [ApbDataW-1:0] expected_level;

  apb_read(12'h028, level, error);
  apb_read(12'h090, slides, error);
  expected_level = expected_ovf_level();
  $display("INFO registers: OVF_LEVEL occupancy %0d high water %0d (expected %0d, %0d, model in acceptance order %0d), CNT_SLIDE %0d (model %0d)",
           level[8:0], level[24:16], expected_level[8:0], expected_level[24:16],
           sdw_model_ovf_high_water(), slides, sdw_model_counter('h090));
  if (level !== expected_level || slides !== sdw_model_counter('h090))
    fail("OVF_LEVEL or CNT_SLIDE differs from the expected value");
  $display("INFO moves: %0d model slides, %0d moved 1 to %0d levels, %0d moved more, %0d touch jumps of %0d ticks worse, %0d better",
           scoreboard.model_slides, scoreboard.model_small_moves, SlideSmallMoves,
           scoreboard.model_large_moves, scoreboard.jumps_worse, JumpTicks,
           scoreboard.jumps_better);
endtask

// -----------------------------------------------------------------------------
// Limit move and guard-band walk
// -----------------------------------------------------------------------------
task automatic test_uc3_limit_move(longint events);
  slide_test_begin();
  run_generated(GenJump, events);
  slide_test_end();
  if (scoreboard.jumps_worse < 100 || scoreboard.jumps_better < 100 ||
      scoreboard.model_small_moves < 100 || scoreboard.model_large_moves == 0)
    fail("the flow did not make the intended jumps and slides");
endtask

task automatic test_uc3_walk(longint events);
  slide_test_begin();
  run_generated(GenBandWalk, events);
  slide_test_end();
  if (scoreboard.model_slides < 2000 || scoreboard.model_small_moves < 500)
    fail("the walk crossed the guard band too seldom");
endtask

// -----------------------------------------------------------------------------
// Overflow fill
// -----------------------------------------------------------------------------
bit     ovf_watch = 1'b0;
bit     ovf_paused = 1'b0;
longint ovf_seen = 0;

// Input stops at once when the model loses a level, so the registers can be
// read with nothing in flight
always @(posedge clk) begin
  if (ovf_watch && !ovf_paused && scoreboard.ovf_full_events > ovf_seen) begin
    ovf_paused   = 1'b1;
    ovf_seen     = scoreboard.ovf_full_events;
    event_budget = events_fetched;
  end
end

task automatic check_ovf_round();
  logic [ApbDataW-1:0] stale;
  logic [ApbDataW-1:0] status;
  logic [ApbDataW-1:0] level;
  bit                  error;
  int                  book = scoreboard.ovf_full_book;
  bit                  spill = scoreboard.ovf_full_slid;
  string               cause = spill ? "a slide spill" : "a new level";

  apb_read(RegStale, stale, error);
  apb_read(RegErrStatus, status, error);
  apb_read(12'h028, level, error);

  $display("INFO ovf_fill: level lost by book %0d at event %0d, by %s, STALE 0x%04h, ERR_STATUS 0x%03h, OVF_LEVEL %0d/%0d, expected %0d/%0d",
           book, scoreboard.ovf_full_index, cause, stale[15:0],
           status[11:0], level[8:0], level[24:16], sdw_model_ovf_occupancy(), scoreboard.ovf_high);
  if (model_stale_bits() != ApbDataW'(1) << book)
    fail($sformatf("model shows stale books 0x%04h, only book %0d expected", model_stale_bits(), book));

  // A new level that finds no entry raises the error on its own record, when
  // the records already count every entry. A spill loss raises it by the end
  // of its slide, before this check.
  if (!status[ErrOvfFull]) fail("ERR_OVF_FULL not set after the store filled");
  if (!spill && scoreboard.ovf_high != OvfEntries) fail("high water is not the store size");
  check_registers_against_model();
endtask

task automatic test_ovf_fill(longint events);
  int rounds = 0;
  int spills = 0;

  slide_test_begin();
  restart(SourceGenerator, GenOvfBook, seed, events);
  ovf_watch = 1'b1;
  forever begin
    while (!ovf_paused && !(source_empty() && !offer_active)) @(posedge clk);
    if (!ovf_paused) break;
    wait_drained();
    check_ovf_round();
    rounds++;
    spills += scoreboard.ovf_full_slid;
    ovf_paused   = 1'b0;
    event_budget = events;
  end
  ovf_watch = 1'b0;
  wait_drained();
  check_registers_against_model();
  slide_test_end();
  $display("INFO ovf_fill: %0d rounds filled the store, %0d of them by a slide", rounds, spills);
  if (rounds < 4 || spills == 0 || spills == rounds)
    fail("the flow did not fill the store by both new levels and slides");
endtask

// -----------------------------------------------------------------------------
// Directed slide cases
// -----------------------------------------------------------------------------
typedef struct {
  int          book;
  int          side;
  int          price;
  int unsigned qty;
} tracked_order_t;

tracked_order_t tracked[bit [OrderIdW-1:0]];

localparam int PriceMax = 32'sh7FFF_FFFF;
localparam int PriceMin = 32'sh8000_0000;

function automatic longint floor_step(longint key);
  longint remainder = key % AnchorStep;
  if (remainder < 0) remainder += AnchorStep;
  return key - remainder;
endfunction

function automatic longint key_of(int side, int price);
  return side != 0 ? longint'(price) : -longint'(price);
endfunction

function automatic int price_of(int side, longint key);
  return int'(side != 0 ? key : -key);
endfunction

// Window end of a side whose touch is at the given key right after a slide
function automatic longint end_after(longint touch);
  return floor_step(touch) - AnchorOffset + WindowKeys - 1;
endfunction

function automatic void sc_add(int book, int side, int serial, int price, int unsigned qty = 10);
  bit [OrderIdW-1:0] id = order_id(book, serial);
  directed.add(book, side, id, price, qty);
  tracked[id] = '{book: book, side: side, price: price, qty: qty};
endfunction

function automatic void sc_delete(int book, int serial);
  bit [OrderIdW-1:0] id = order_id(book, serial);
  directed.delete_order(book, id);
  tracked.delete(id);
endfunction

function automatic void sc_modify(int book, int serial, int price, int unsigned qty = 10);
  bit [OrderIdW-1:0] id = order_id(book, serial);
  directed.modify(book, id, price, qty);
  tracked[id].price = price;
  tracked[id].qty   = qty;
endfunction

function automatic void sc_clear(int book);
  bit [OrderIdW-1:0] ids[$];
  directed.clear(book);
  foreach (tracked[id]) if (tracked[id].book == book) ids.push_back(id);
  foreach (ids[i]) tracked.delete(ids[i]);
endfunction

// Deletes every order of a book, best price first on each side, so every
// level becomes the touch once and shows in a record
function automatic void sc_drain(int book);
  bit [OrderIdW-1:0] ids[$];
  longint            keys[$];
  bit [OrderIdW-1:0] id;
  longint            key;
  int                at;
  for (int side = 0; side < 2; side++) begin
    ids.delete();
    keys.delete();
    foreach (tracked[entry]) begin
      if (tracked[entry].book != book || tracked[entry].side != side) continue;
      key = key_of(side, tracked[entry].price);
      at  = keys.size();
      while (at > 0 && keys[at-1] > key) at--;
      keys.insert(at, key);
      ids.insert(at, entry);
    end
    foreach (ids[i]) begin
      id = ids[i];
      directed.delete_order(book, id);
      tracked.delete(id);
    end
  end
endfunction

// Orders moved between the ladder and the keys beyond the window
function automatic void case_modify_beyond(int book);
  int p = 100_000;
  for (int i = 0; i <= 40; i++) sc_add(book, 1, i, p + i, 10 + i);
  for (int i = 0; i < 40; i++) sc_add(book, 0, 100 + i, p - 50 - i, 20 + i);
  sc_modify(book, 3, p + 5000, 7);
  sc_modify(book, 0, p + 6000, 9);
  sc_modify(book, 3, p + 2, 4);
  sc_modify(book, 20, p + 200_000, 5);
  sc_modify(book, 100, p - 50 - 4500, 6);
  sc_modify(book, 110, p - 10_000, 8);
  sc_modify(book, 0, p + 6001, 3);
  sc_modify(book, 110, p - 49, 8);
endfunction

// A lone touch, a body exactly ticks deeper and levels in the restore range
function automatic void build_jump_side(int book, int side, int touch_price, int ticks, int deep,
                                        int serial);
  longint touch = key_of(side, touch_price);
  longint first_end = end_after(touch);
  longint second_end = end_after(touch + ticks);
  sc_add(book, side, serial, touch_price, 1000);
  sc_add(book, side, serial + 1, price_of(side, touch + ticks), 11);
  sc_add(book, side, serial + 2, price_of(side, touch + ticks), 12);
  sc_add(book, side, serial + 3, price_of(side, touch + ticks + 7), 13);
  for (int i = 0; i < deep; i++)
    sc_add(book, side, serial + 10 + i,
           price_of(side, first_end + 1 + (second_end - first_end - 1) * (i + 1) / (deep + 1)), 20 + i);
endfunction

// A clear right behind a slide that moves levels, and one a few events later
function automatic void case_clear_during_slide(int book, int variant);
  int p = 200_000 + 20_000 * variant;
  build_jump_side(book, 1, p, 1500, 3, 0);
  sc_add(book, 0, 50, p - 100, 5);
  case (variant)
    0: begin
      sc_delete(book, 0);
      sc_clear(book);
    end
    1: begin
      // Better slide that spills the three restored levels, then an event on one
      sc_delete(book, 0);
      sc_add(book, 1, 60, p, 1000);
      sc_delete(book, 10);
      sc_clear(book);
    end
    default: begin
      sc_delete(book, 0);
      sc_add(book, 1, 61, p + 1500, 3);
      directed.execute(book, order_id(book, 1), 2);
      tracked[order_id(book, 1)].qty -= 2;
      sc_clear(book);
    end
  endcase
  build_jump_side(book, 1, p + 64, 1500, 2, 200);
  sc_delete(book, 200);
endfunction

// Both sides of one book slide in neighbouring events, each moving two levels
function automatic void case_both_sides(int book);
  int     m = 400_000;
  longint ask_touch = key_of(1, m + 10);
  longint bid_touch = key_of(0, m - 10);
  longint bid_end = end_after(bid_touch);
  longint bid_new_end = end_after(key_of(0, m + 200));

  build_jump_side(book, 1, m + 10, 240, 2, 0);
  sc_add(book, 0, 100, m - 10, 1000);
  sc_add(book, 0, 101, m - 30, 5);
  sc_add(book, 0, 102, price_of(0, bid_new_end + 10), 6);
  sc_add(book, 0, 103, price_of(0, bid_end - 5), 7);

  // Mid moves up: ask touch worse, bid touch better
  sc_delete(book, 0);
  sc_add(book, 0, 110, m + 200, 8);

  // And back down
  sc_delete(book, 110);
  sc_add(book, 1, 20, m + 10, 9);

  // Up again
  sc_delete(book, 20);
  sc_add(book, 0, 111, m + 200, 4);
endfunction

// Review case R1: live ops on words that a slide hands over
function automatic void case_review_r1(int book);
  longint anchor = 64 * 9_375 - AnchorOffset;
  sc_add(book, 1, 0, int'(anchor + 340));
  sc_add(book, 1, 1, int'(anchor + 300));
  sc_add(book, 1, 2, int'(anchor + 700));
  sc_delete(book, 0);
  sc_add(book, 1, 3, int'(anchor + 4200));
  sc_add(book, 1, 4, int'(anchor + 4300));

  // Worse slide to anchor + 320, then adds at the old touch at once
  sc_delete(book, 1);
  sc_add(book, 1, 5, int'(anchor + 300), 3);
  sc_add(book, 1, 6, int'(anchor + 300), 4);

  // Two adds at the same new best price while a better slide spills
  sc_add(book, 1, 9, int'(anchor + 3800), 2);
  sc_add(book, 1, 10, int'(anchor + 3900), 2);
  sc_add(book, 1, 7, int'(anchor - 300), 5);
  sc_add(book, 1, 8, int'(anchor - 300), 6);
  sc_delete(book, 7);
  sc_delete(book, 8);
  sc_delete(book, 5);
  sc_delete(book, 6);
endfunction

// Review case R2: a worse slide restores into a word it also reuses, and
// review case S2: a level created and removed during that slide
function automatic void case_review_r2(int book, bit short_lived);
  longint anchor = 64 * (11_000 + 500 * longint'(short_lived)) - AnchorOffset;
  sc_add(book, 1, 0, int'(anchor + 340));
  if (short_lived) begin
    sc_add(book, 1, 1, int'(anchor + 400));
    sc_add(book, 1, 2, int'(anchor + 1500));
    sc_add(book, 1, 3, int'(anchor + 4496));
    sc_delete(book, 0);
    sc_delete(book, 1);
    sc_add(book, 1, 4, int'(anchor + 400), 2);
    sc_delete(book, 4);
  end else begin
    sc_add(book, 1, 1, int'(anchor + 300));
    sc_add(book, 1, 2, int'(anchor + 700));
    sc_add(book, 1, 3, int'(anchor + 4148));
    sc_add(book, 1, 4, int'(anchor + 4396));
    sc_delete(book, 0);
    sc_delete(book, 1);
  end
endfunction

// Jumps of one side next to a 32-bit price limit
function automatic void case_price_limit(int book, int side, int touch_price, int ticks, int deep);
  build_jump_side(book, side, touch_price, ticks, deep, 0);
  for (int round = 0; round < 3; round++) begin
    sc_delete(book, 0);
    sc_add(book, side, 0, touch_price, 1000);
  end
  sc_delete(book, 0);
endfunction

// The directed slide tests drive one book at a time, so the events behind a
// slide that stops that book can fill the wait buffer and hold off the input,
// as the specification allows. Held-off cycles are counted, not failed.
task automatic test_slide_corners();
  slide_test_begin();
  check_stalls = 1'b0;
  case_modify_beyond(0);
  case_clear_during_slide(1, 0);
  case_clear_during_slide(2, 1);
  case_clear_during_slide(3, 2);
  case_both_sides(4);
  case_review_r1(5);
  case_review_r2(6, 1'b0);
  case_review_r2(7, 1'b1);
  case_price_limit(8, 0, PriceMax - 10, 1500, 3);
  case_price_limit(9, 1, PriceMax - 1600, 1500, 0);
  case_price_limit(10, 0, PriceMin + 1600, 1500, 0);
  case_price_limit(11, 1, PriceMin + 10, 1500, 3);
  sc_add(9, 1, 40, PriceMax, 3);
  sc_add(10, 0, 40, PriceMin, 3);
  for (int book = 0; book < 12; book++) sc_drain(book);
  restart(SourceDirected, 0, 0, 0);
  wait_drained();
  check_registers_against_model();
  slide_test_end();
  for (int book = 1; book < 12; book++)
    if (scoreboard.model_slide_count[2*book] + scoreboard.model_slide_count[2*book+1] < 2)
      fail($sformatf("book %0d slid fewer than twice", book));
  if (sdw_model_err_status() != 0 || model_stale_bits() != 0 || sdw_model_ovf_high_water() < 4)
    fail("directed slide cases did not reach their intended state");
endtask

// -----------------------------------------------------------------------------
// Ladder drain during a long slide
// -----------------------------------------------------------------------------
// Review case S1: an add 65 ticks better than the guard band spills the 128
// levels at the far end of the window, and the best 34 levels are deleted one
// per event while the spill runs.
task automatic test_slide_drain();
  longint anchor = 64 * 12_000 - AnchorOffset;
  int     serial = 1000;

  slide_test_begin();
  check_stalls = 1'b0;
  sc_add(0, 1, 340, int'(anchor + 340));
  for (int offset = 320; offset <= 400; offset++)
    if (offset != 340) sc_add(0, 1, offset, int'(anchor + offset));
  for (longint key = anchor + WindowKeys - 128; key < anchor + WindowKeys; key++)
    sc_add(0, 1, serial++, int'(key));
  sc_add(0, 0, serial++, int'(anchor - 1000));
  sc_add(0, 1, 255, int'(anchor + 255));
  sc_delete(0, 255);
  for (int offset = 320; offset < 320 + LadderDepth - 1; offset++) sc_delete(0, offset);
  sc_drain(0);
  restart(SourceDirected, 0, 0, 0);
  wait_drained();
  check_registers_against_model();
  slide_test_end();
  if (scoreboard.model_large_moves == 0 || sdw_model_ovf_high_water() < 128)
    fail("the add did not start a slide that spills 128 levels");
endtask
