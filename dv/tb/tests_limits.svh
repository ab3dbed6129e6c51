// =============================================================================
// tests_limits.svh : output room, key range, refill and ingress limits
// =============================================================================

localparam int     LimitsKindLevel = 4;
localparam longint LimitsPriceTop  = 64'sd2147483647;
localparam longint LimitsPriceLow  = -64'sd2147483648;

// -----------------------------------------------------------------------------
// Output sink share
// -----------------------------------------------------------------------------
// The sink of tb_top holds m_axis_tready low while sink_hold is set, so a
// fixed ready share is drawn here half a cycle ahead of each edge.
bit limits_sink_on       = 1'b0;
int limits_ready_percent = 50;

always @(negedge clk) begin
  if (limits_sink_on) sink_hold = draw(100) >= limits_ready_percent;
end

task automatic limits_sink(bit on, int percent = 50);
  limits_ready_percent = percent;
  limits_sink_on       = on;
  if (!on) sink_hold = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Walk record count
// -----------------------------------------------------------------------------
// SNAP_LEVEL beats that left between each book's SNAP_BEGIN and SNAP_END
int limits_walk_levels[NumBooks];
int limits_walk_counted[NumBooks];

always @(posedge clk) begin
  int book;
  if (rst_n && m_axis_tvalid && m_axis_tready) begin
    book = int'(m_axis_tdata[10:7]);
    case (int'(m_axis_tdata[2:0]))
      RecSnapBegin:    limits_walk_levels[book] = 0;
      LimitsKindLevel: limits_walk_levels[book]++;
      RecSnapEnd:      limits_walk_counted[book] = limits_walk_levels[book];
      default: ;
    endcase
  end
end

// -----------------------------------------------------------------------------
// Repeated walks
// -----------------------------------------------------------------------------
// Walks of one book, one after another, in a process of their own while the
// test process queues traffic. A quiet walk is of a book with no events, so
// the consumer book and the received level count are checked at every
// SNAP_END. The test clears limits_walk_on and waits for limits_walk_busy to
// fall before it uses the APB port itself.
bit limits_walk_on    = 1'b0;
bit limits_walk_busy  = 1'b0;
bit limits_walk_quiet = 1'b0;
int limits_walk_book  = 0;
int limits_walks      = 0;

initial begin
  int levels;
  forever begin
    wait (limits_walk_on);
    limits_walk_busy = 1'b1;
    while (limits_walk_on) begin
      snapshot_book(limits_walk_book, limits_walk_quiet);
      limits_walks++;
      if (limits_walk_quiet) begin
        levels = sdw_model_level_count(limits_walk_book, 0) + sdw_model_level_count(limits_walk_book, 1);
        if (limits_walk_counted[limits_walk_book] != levels)
          fail($sformatf("walk %0d of book %0d: %0d SNAP_LEVEL records received, model holds %0d levels",
                         limits_walks, limits_walk_book, limits_walk_counted[limits_walk_book], levels));
      end
      repeat (1 + draw(24)) @(posedge clk);
    end
    limits_walk_busy = 1'b0;
  end
end

task automatic limits_walks_stop();
  limits_walk_on = 1'b0;
  wait (!limits_walk_busy);
endtask

// -----------------------------------------------------------------------------
// Stream helpers
// -----------------------------------------------------------------------------
// Queued beats merged at random, each book keeping its own order, so the
// sequence numbers stay valid
function automatic void limits_shuffle();
  bit [BeatW-1:0] queues[NumBooks][$];
  int             books[$];
  int             left = directed.beats.size();
  int             book;
  foreach (directed.beats[i]) queues[int'(directed.beats[i][11:8])].push_back(directed.beats[i]);
  directed.beats.delete();
  while (left > 0) begin
    books.delete();
    for (int b = 0; b < NumBooks; b++) if (queues[b].size() != 0) books.push_back(b);
    book = books[draw(books.size())];
    directed.beats.push_back(queues[book].pop_front());
    left--;
  end
endfunction

task automatic limits_end(string test);
  $display("INFO %s: %0d records, %0d differ from the model, max latency %0d cycles, %0d over %0d, %0d cycles with s_axis_tready low and a beat offered, %0d walks",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.max_latency, scoreboard.late_count,
           LatencyLimit, input_stalls, limits_walks);
  if (scoreboard.outstanding() != 0) fail($sformatf("%0d records never came", scoreboard.outstanding()));
endtask

// =============================================================================
// Output room taken by new starts, replays and forced walk records
// =============================================================================
// Book 0 holds 40 levels per side and takes no events, so it is walked again
// and again and every walk is checked at its SNAP_END. Books 1 to 6 spill 4
// levels by a better add at a - 260 and restore them by deleting it, which
// stops the book each time, and each trigger is followed by size changes of
// ladder levels behind the touch, so every stopped event replays as a
// two-beat record. Books 7 to 15 send two-beat records. m_axis_tready is
// high in about half of the cycles, so walk records are forced while new
// starts and replays compete for the same output room.
localparam int RoomWalkBook = 0;
localparam int RoomRounds   = 160;

bit room_spilled[NumBooks];

function automatic void room_focus(int book);
  int     side = book % 2;
  longint a    = flow_anchor(book, side);
  int     index;
  if (room_spilled[book]) key_delete(book, side, 200);
  else stop_spill(book, side);
  room_spilled[book] = !room_spilled[book];
  for (int n = 0; n < 5; n++) begin
    index = 1 + int'(draw(12));
    key_modify(book, side, index, a + 340 + index, 1 + draw(90));
  end
endfunction

task automatic test_out_room_replay(longint events);
  string          test = "out_room_replay";
  int             sliders[$];
  int             others[$];
  int             walked[$] = '{RoomWalkBook};
  bit [BeatW-1:0] first[$];
  bit [BeatW-1:0] second[$];
  bit [BeatW-1:0] rest[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] waiting[$];
  longint         none[$];
  int             pair;

  flow_begin();
  check_stalls             = 1'b0;
  scoreboard.check_latency = 1'b0;
  scoreboard.check_slides  = 1'b0;
  fill_enable              = 1'b0;
  stop_list(sliders, 1, 6);
  stop_list(others, 7, 9);
  flow_build_side(RoomWalkBook, 0, 39, none);
  flow_build_side(RoomWalkBook, 1, 39, none);
  foreach (sliders[i]) begin
    stop_spill_side(sliders[i], sliders[i] % 2, 1'b0, stop_no_levels);
    room_spilled[sliders[i]] = 1'b0;
  end
  stop_build_plain(others, 6);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  // Directed rounds: two books stop in each round, the second trigger a few
  // beats behind the first, under half-rate output and repeated walks
  limits_sink(1'b1, 50);
  limits_walk_book  = RoomWalkBook;
  limits_walk_quiet = 1'b1;
  limits_walk_on    = 1'b1;
  for (int round = 0; round < RoomRounds; round++) begin
    // Beats still waiting are set aside while the round is built
    waiting = directed.beats;
    directed.beats.delete();
    pair = (2 * round) % sliders.size();
    room_focus(sliders[pair]);
    stop_take(first);
    room_focus(sliders[pair+1]);
    stop_take(second);
    for (int i = 0; i < 1 + round % 4; i++) mine.push_back(first.pop_front());
    while (first.size() != 0 || second.size() != 0) begin
      if (second.size() != 0) mine.push_back(second.pop_front());
      if (first.size() != 0) mine.push_back(first.pop_front());
    end
    stop_two_beat(others, 30, rest);
    directed.beats = waiting;
    stop_merge(mine, rest, 2 + round % 5, 1 + round % 3);
    mine.delete();
    rest.delete();
    while (directed.beats.size() > 40) @(posedge clk);
    if (round % 40 == 39) limits_ready_percent = 35 + 15 * ((round / 40) % 3);
  end
  last_progress_cycle = cycle;
  while (directed.beats.size() != 0 || offer_active) @(posedge clk);
  limits_walks_stop();
  limits_sink(1'b0);
  window_phase(test, $sformatf("%0d rounds of two stopping books under walks of book %0d", RoomRounds,
                               RoomWalkBook));
  if (model_stale_bits() != 0) fail($sformatf("the rounds left stale books 0x%04h in the model", model_stale_bits()));
  $display("INFO %s: %0d walks of book %0d checked at their SNAP_END", test, limits_walks, RoomWalkBook);
  if (limits_walks < 3) fail($sformatf("only %0d walks ended during the rounds", limits_walks));
  flow_snapshots(sliders, "sliding books after the rounds");

  // Band-walk flow on 16 books at half-rate output, with one book walked
  // again and again under its own traffic
  restart(SourceGenerator, GenBandWalk, seed, events);
  limits_sink(1'b1, 50);
  limits_walk_book  = int'(seed % NumBooks);
  limits_walk_quiet = 1'b0;
  limits_walk_on    = 1'b1;
  while (!(source_empty() && !offer_active)) @(posedge clk);
  limits_walks_stop();
  limits_sink(1'b0);
  wait_drained();
  check_registers_against_model();
  walked[0] = limits_walk_book;
  flow_snapshots(walked, "walked book after the band walk");
  $display("INFO %s: %0d model slides, %0d of them moving levels, %0d walks in all", test,
           sdw_model_counter('h090), scoreboard.model_small_moves + scoreboard.model_large_moves, limits_walks);
  limits_end(test);
  window_summary(test);
endtask

// =============================================================================
// Keys at both ends of the price range
// =============================================================================
// An ask at 2147483647 sets A = 2147483264. An ask at -2147483648 then slides
// the side to A' = -2147483968 and leaves the first level 4,294,967,615 keys
// past the anchor, in the overflow store, and deleting it slides back.
localparam longint ExtremeFarAnchor  = -64'sd2147483968;
localparam longint ExtremeNearAnchor = 64'sd2147483264;
localparam longint ExtremeBidAnchor  = 64'sd2147483328;

function automatic void extreme_first(int book);
  directed.next_seq[book] = 1;
  directed.add(book, 1, 64'd1, int'(LimitsPriceTop), 1);
  directed.add(book, 1, 64'd2, int'(LimitsPriceLow), 1);
endfunction

task automatic extreme_expect(string what, int book, int side, longint anchor, int ovf_levels, int slides);
  longint model_anchor;
  void'(sdw_model_anchor(book, side, model_anchor));
  if (model_anchor != anchor || sdw_model_ovf_levels(book, side) != ovf_levels || sdw_model_counter('h090) != slides)
    fail($sformatf("%s: model anchor %0d, %0d overflow levels, CNT_SLIDE %0d, expected %0d, %0d, %0d", what,
                   model_anchor, sdw_model_ovf_levels(book, side), sdw_model_counter('h090), anchor, ovf_levels,
                   slides));
endtask

// Near-limit price on either end, in steps of 3 ticks from the limit
function automatic int extreme_price(bit top, int step);
  return top ? int'(LimitsPriceTop - 3 * step) : int'(LimitsPriceLow + 3 * step);
endfunction

// Random traffic on one book: both sides hold a few levels near each end of
// the range, and modifies move orders between the ends
localparam int ExtremeRandomBook = 5;

function automatic void extreme_random(int book, int events);
  bit [OrderIdW-1:0] ids[$];
  bit [OrderIdW-1:0] id;
  int                choice;
  int                side;
  for (int n = 0; n < events; n++) begin
    ids.delete();
    foreach (tracked[entry]) if (tracked[entry].book == book) ids.push_back(entry);
    choice = int'(draw(100));
    side   = int'(draw(2));
    if (ids.size() < 8 || (choice < 35 && ids.size() < 48)) begin
      sc_add(book, side, flow_serial(book), extreme_price(draw(2) != 0, int'(draw(40))), 1 + draw(30));
    end else begin
      id = ids[draw(ids.size())];
      if (choice < 60) begin
        directed.modify(book, id, extreme_price(draw(2) != 0, int'(draw(40))), 1 + draw(30));
        tracked[id].price = int'(directed.beats[$][127:96]);
        tracked[id].qty   = directed.beats[$][159:128];
      end else if (choice < 75 && tracked[id].qty > 1) begin
        directed.execute(book, id, 1);
        tracked[id].qty -= 1;
      end else begin
        directed.delete_order(book, id);
        tracked.delete(id);
      end
    end
  end
endfunction

task automatic test_key_extremes();
  string test = "key_extremes";
  int    books[$] = '{1, 2, 3, ExtremeRandomBook};
  int    walked[$] = '{3};

  flow_begin();

  // The case as given, from reset, one event every 2 cycles
  extreme_first(1);
  directed.delete_order(1, 64'd2);
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "book 1 asks at 2147483647 and -2147483648, then the second deleted");
  extreme_expect("book 1 after the delete", 1, 1, ExtremeNearAnchor, 0, 2);
  if (sdw_model_ovf_high_water() != 1)
    fail($sformatf("model OVF_LEVEL high water %0d after the case, expected 1", sdw_model_ovf_high_water()));

  // Again with the store read while the far level is held there
  extreme_first(1);
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "book 1 asks at both ends of the range");
  extreme_expect("book 1 after the second add", 1, 1, ExtremeFarAnchor, 1, 1);
  directed.delete_order(1, 64'd2);
  window_phase(test, "book 1 low ask deleted");
  extreme_expect("book 1 after the delete", 1, 1, ExtremeNearAnchor, 0, 2);

  // Bids: keys are minus the price, so -2147483648 is key 2^31 and needs the
  // 33rd key bit
  sc_add(2, 0, 1, int'(LimitsPriceLow), 4);
  sc_add(2, 0, 2, int'(LimitsPriceTop), 5);
  window_phase(test, "book 2 bids at -2147483648, then at 2147483647");
  extreme_expect("book 2 bids", 2, 0, ExtremeFarAnchor, 1, 3);
  sc_delete(2, 2);
  window_phase(test, "book 2 high bid deleted");
  extreme_expect("book 2 bids after the delete", 2, 0, ExtremeBidAnchor, 0, 4);

  // Book 3: four levels near each end on both sides, slides both ways, and
  // an order of each side moved from one end to the other and back
  for (int i = 0; i < 4; i++) sc_add(3, 1, 10 + i, extreme_price(1'b1, i), 10 + i);
  for (int i = 0; i < 4; i++) sc_add(3, 0, 20 + i, extreme_price(1'b0, i), 20 + i);
  window_phase(test, "book 3 asks near the top, bids near the bottom");
  for (int i = 0; i < 4; i++) sc_add(3, 1, 30 + i, extreme_price(1'b0, i), 30 + i);
  for (int i = 0; i < 4; i++) sc_add(3, 0, 40 + i, extreme_price(1'b1, i), 40 + i);
  window_phase(test, "book 3 better levels at the other end, 4 levels of each side spilled");
  flow_snapshots(walked, "book 3 with levels at both ends");
  for (int i = 0; i < 4; i++) begin
    sc_delete(3, 30 + i);
    sc_delete(3, 40 + i);
  end
  window_phase(test, "book 3 better levels deleted, each side slid back across the range");
  sc_modify(3, 10, extreme_price(1'b0, 10), 7);
  sc_modify(3, 20, extreme_price(1'b1, 10), 8);
  window_phase(test, "book 3 best order of each side moved to the other end");
  flow_snapshots(walked, "book 3 after the moves");
  sc_modify(3, 10, extreme_price(1'b1, 20), 9);
  sc_modify(3, 20, extreme_price(1'b0, 20), 6);
  window_phase(test, "book 3 orders moved back");
  flow_snapshots(walked, "book 3 after slides both ways");

  // Random traffic near both ends, then every order deleted
  pace         = PaceRandom;
  check_stalls = 1'b0;
  extreme_random(ExtremeRandomBook, 3000);
  window_phase(test, "3,000 random events of one book near both ends");
  walked[0] = ExtremeRandomBook;
  flow_snapshots(walked, "random book");
  foreach (books[i]) sc_drain(books[i]);
  window_phase(test, "every order deleted");
  slide_test_end();
  flow_summary(test);
  window_summary(test);
endtask

// =============================================================================
// Refills in flight when a slide moves nothing
// =============================================================================
// Directed part: one side of every book holds its touch at a + 340, three
// levels at a + 500, a + 505 and a + 508 and 30 window levels from a + 600,
// which fill the ladder. Below it lie 0 to 3 window levels from a + 3000 and
// 8 overflow levels from a + 6000, so successive refills move from the
// window search to the overflow search. Deleting the four best levels back to back starts refills that
// search the store, and the fourth moves the touch to a + 600, which slides
// the anchor to a + 256 with nothing to move. An add on the same side
// follows at once, at a key that varies by book.
function automatic void head_build(int book, int side);
  longint a = flow_anchor(book, side);
  longint none[$];
  longint near[3] = '{500, 505, 508};
  key_add(book, side, 0, a + 340, 30);
  foreach (near[i]) key_add(book, side, 1 + i, a + near[i], 31 + i);
  for (int i = 0; i < 30; i++) key_add(book, side, 10 + i, a + 600 + 40 * i, 40 + i);
  for (int i = 0; i < book % 4; i++) key_add(book, side, 45 + i, a + 3000 + 100 * i, 20 + i);
  for (int i = 0; i < 8; i++) key_add(book, side, 50 + i, a + 6000 + 100 * i, 60 + i);
  flow_build_side(book, 1 - side, 3, none);
endfunction

// Size changes on the other side of other books, which leave the levels of
// the directed cases alone
function automatic void head_filler(int book, int events);
  int other;
  int index;
  for (int n = 0; n < events; n++) begin
    other = (book + 1 + int'(draw(NumBooks - 1))) % NumBooks;
    index = int'(draw(4));
    key_modify(other, 1 - other % 2, index, flow_anchor(other, 1 - other % 2) + 340 + index, 1 + draw(60));
  end
endfunction

function automatic void head_case(int book, int side, int variant, int gap);
  longint a = flow_anchor(book, side);
  longint added[5] = '{590, 300, 4300, 700, 6050};
  for (int i = 0; i < 4; i++) begin
    key_delete(book, side, i);
    if (i < 3 && gap > 0) head_filler(book, gap);
  end
  key_add(book, side, 90, a + added[variant], 9);
endfunction

// Timed case: the first three deletes back to back, then the given number of
// idle cycles, then the fourth delete and the add back to back. Sweeping the
// idle cycles puts the fourth delete on both phases with an empty input
// queue, so the add can be accepted in the very next cycle while the three
// refills run.
task automatic head_timed(int book, int side, int idle, int variant);
  bit [BeatW-1:0] focus[$];
  longint         a = flow_anchor(book, side);
  longint         added[5] = '{590, 300, 4300, 700, 6050};
  for (int i = 0; i < 4; i++) key_delete(book, side, i);
  key_add(book, side, 90, a + added[variant], 9);
  stop_take(focus);

  @(negedge clk);
  for (int i = 0; i < 3; i++) directed.beats.push_back(focus.pop_front());
  while (directed.beats.size() != 0 || offer_active) @(negedge clk);
  repeat (idle) @(negedge clk);
  directed.beats.push_back(focus.pop_front());
  directed.beats.push_back(focus.pop_front());
  while (directed.beats.size() != 0 || offer_active) @(negedge clk);
  repeat (24) @(negedge clk);
endtask

// Random part: books 0 to 11 trade near their touches, and books 12 to 15
// move their mid 40 ticks at a time, cancelling the levels it passes. Each
// walking side keeps 36 levels every 4 ticks from the mid and 6 levels 3,600
// to 5,200 ticks out. The ladder holds 34 near levels, so its refills search
// the window and then the overflow store, and the slides move far levels
// into and out of the window.
localparam int HeadWalkers = 4;
localparam int HeadPasses  = 2;
localparam int HeadIdles   = 6;
localparam int HeadSerial  = 200_000;
localparam int HeadFar     = 6;
localparam int HeadNear    = 36;

int head_mid[NumBooks];
int head_trend[NumBooks];
int head_far[NumBooks][2][HeadFar];
int head_near[NumBooks][2][int];

function automatic int head_serial(int book);
  flow_next_serial[book]++;
  return HeadSerial + flow_next_serial[book];
endfunction

function automatic int head_price(int side, int mid, int distance);
  return side != 0 ? mid + distance : mid - distance;
endfunction

function automatic void head_far_level(int book, int side, int slot);
  int serial = head_serial(book);
  sc_add(book, side, serial, head_price(side, head_mid[book], 4300 + 80 * slot), 7 + slot);
  head_far[book][side][slot] = serial;
endfunction

function automatic void head_near_level(int book, int side, int price);
  head_near[book][side][price] = head_serial(book);
  sc_add(book, side, head_near[book][side][price], price, 1 + draw(40));
endfunction

function automatic void head_walker_build(int book);
  head_mid[book]   = 2_000_000 + 100_000 * book;
  head_trend[book] = book % 2 != 0 ? 1 : -1;
  for (int side = 0; side < 2; side++) begin
    head_near[book][side].delete();
    for (int j = 0; j < HeadNear; j++) head_near_level(book, side, head_price(side, head_mid[book], 1 + 4 * j));
    for (int slot = 0; slot < HeadFar; slot++) head_far_level(book, side, slot);
  end
endfunction

function automatic void head_walker_step(int book);
  int prices[$];
  int distance;
  int price;
  if (draw(6) == 0) head_trend[book] = -head_trend[book];
  head_mid[book] += 40 * head_trend[book];
  for (int side = 0; side < 2; side++) begin
    // Passed and deep levels cancelled
    prices.delete();
    foreach (head_near[book][side][p]) begin
      distance = side != 0 ? p - head_mid[book] : head_mid[book] - p;
      if (distance < 1 || distance > 4 * HeadNear) prices.push_back(p);
    end
    foreach (prices[i]) begin
      sc_delete(book, head_near[book][side][prices[i]]);
      head_near[book][side].delete(prices[i]);
    end

    for (int j = 0; j < HeadNear; j++) begin
      price = head_price(side, head_mid[book], 1 + 4 * j);
      if (!head_near[book][side].exists(price)) head_near_level(book, side, price);
    end

    for (int slot = 0; slot < HeadFar; slot++) begin
      price    = tracked[order_id(book, head_far[book][side][slot])].price;
      distance = side != 0 ? price - head_mid[book] : head_mid[book] - price;
      if (distance >= 3600 && distance <= 5200) continue;
      sc_delete(book, head_far[book][side][slot]);
      head_far_level(book, side, slot);
    end
  end
endfunction

// A walking book's step goes out as one run of beats, so a delete of its
// touch is often followed at once by an add on the same side. The runs are
// placed at random between the shuffled beats of the other books.
function automatic void head_random_chunk(int events);
  bit [BeatW-1:0] waiting[$];
  bit [BeatW-1:0] ordinary_beats[$];
  bit [BeatW-1:0] walker_beats[HeadWalkers][$];
  int             ordinary[$];
  int             cut;

  waiting = directed.beats;
  directed.beats.delete();
  flow_list(ordinary, 0, NumBooks - HeadWalkers);
  flow_ordinary(ordinary, events, 8);
  limits_shuffle();
  ordinary_beats = directed.beats;
  directed.beats.delete();
  for (int w = 0; w < HeadWalkers; w++) begin
    head_walker_step(NumBooks - HeadWalkers + w);
    walker_beats[w] = directed.beats;
    directed.beats.delete();
  end

  directed.beats = waiting;
  for (int w = 0; w < HeadWalkers; w++) begin
    cut = int'(draw(events / HeadWalkers + 1));
    for (int i = 0; i < cut && ordinary_beats.size() != 0; i++) directed.beats.push_back(ordinary_beats.pop_front());
    foreach (walker_beats[w][i]) directed.beats.push_back(walker_beats[w][i]);
  end
  while (ordinary_beats.size() != 0) directed.beats.push_back(ordinary_beats.pop_front());
endfunction

// Anchor switch over a refill chain: one side of one book at a time holds its
// touch at a + 340, 31 ladder levels from a + 600, window levels from a + 3000
// and overflow levels from a + 6000. Ladder levels from a + 1000 are deleted
// one at a time, so the refills that replace them run ahead into the levels
// past the ladder. Deleting the touch then slides the anchor to a + 256 with
// nothing to move. The state depends on timing, so the level counts, the
// number of deletes, the side and the book are swept.
localparam int SwitchWindowFirst = 5;
localparam int SwitchWindowLast  = 10;
localparam int SwitchOvfFirst    = 2;
localparam int SwitchOvfLast     = 6;
localparam int SwitchDeletesLast = 4;

// A switch counts when it meets a context of neither overflow kind chained
// behind one that waits on the overflow store or ends on an overflow level,
// beside a head of neither kind on the same side
bit     switch_monitor_on = 1'b0;
longint switch_chain_cuts = 0;
string  switch_case_name  = "";

// run.sh defines SDW_UNIT_PROBE only when the units keep their own nets, so
// without it no cut is counted and the test fails
`ifdef SDW_UNIT_PROBE
always @(posedge clk) begin
  bit cut;
  bit kept_head;
  if (rst_n && switch_monitor_on && dut.u_sched.u_refill.sched_refill_switch_valid) begin
    cut       = 1'b0;
    kept_head = 1'b0;
    for (int i = 0; i < dut.u_sched.u_refill.NumContexts; i++) begin
      if (dut.u_sched.u_refill.ctx_active[i] &&
          dut.u_sched.u_refill.ctx_side[i] == dut.u_sched.u_refill.sched_refill_switch_side &&
          !dut.u_sched.u_refill.ctx_ovf_wait[i] && !dut.u_sched.u_refill.ctx_ovf_tail[i]) begin
        if (!dut.u_sched.u_refill.pred_alive[i]) kept_head = 1'b1;
        else if (dut.u_sched.u_refill.ctx_ovf_wait[dut.u_sched.u_refill.ctx_pred[i]] ||
                 dut.u_sched.u_refill.ctx_ovf_tail[dut.u_sched.u_refill.ctx_pred[i]])
          cut = 1'b1;
      end
    end
    if (cut && kept_head) begin
      switch_chain_cuts++;
      $display("INFO refill_head_switch: switch at cycle %0d (time %0t) cut a chain beside a head, %s", cycle,
               $realtime, switch_case_name);
    end
  end
end
`endif

task automatic switch_quiet(int extra);
  while (!(source_empty() && !offer_active && scoreboard.outstanding() == 0)) @(posedge clk);
  repeat (extra) @(posedge clk);
endtask

task automatic switch_case(int book, int side, int window_levels, int ovf_levels, int deletes);
  longint a = flow_anchor(book, side);
  longint anchor;

  switch_case_name = $sformatf("book %0d side %0d, %0d window levels, %0d overflow levels, %0d deletes", book,
                               side, window_levels, ovf_levels, deletes);
  key_add(book, side, 0, a + 340, 5);
  for (int i = 0; i < 31; i++) key_add(book, side, 1 + i, a + 600 + 40 * i, 10 + i);
  for (int i = 0; i < window_levels; i++) key_add(book, side, 40 + i, a + 3000 + 4 * i, 50 + i);
  for (int i = 0; i < ovf_levels; i++) key_add(book, side, 60 + i, a + 6000 + 100 * i, 70 + i);
  switch_quiet(80);

  // Ladder levels at a + 1000 + 40 i
  for (int i = 0; i < deletes; i++) begin
    key_delete(book, side, 11 + i);
    switch_quiet(40);
  end

  key_delete(book, side, 0);
  switch_quiet(40);
  if (sdw_model_anchor(book, side, anchor) == 0 || anchor != a + 256)
    fail($sformatf("%s: model anchor a + %0d after the touch delete, expected a + 256", switch_case_name,
                   anchor - a));
  sc_clear(book);
  switch_quiet(8);
endtask

task automatic test_refill_head_switch(longint cycles);
  string          test = "refill_head_switch";
  int             books[$];
  longint         none[$];
  longint         start;
  int             chunks = 0;
  int             switch_cases = 0;

  flow_begin();
  check_stalls             = 1'b0;
  scoreboard.check_latency = 1'b0;
  scoreboard.check_slides  = 1'b0;
  fill_enable              = 1'b0;
  flow_list(books, 0, NumBooks);

  // Directed: back to back, then with random input gaps and 1 to 3 other
  // beats between the deletes
  for (int pass = 0; pass < HeadPasses; pass++) begin
    tracked.delete();
    for (int b = 0; b < NumBooks; b++) head_build(b, b % 2);
    interleave_books();
    if (pass == 0) begin
      pace = PaceBurst;
      restart(SourceDirected, 0, 0, 0);
    end else begin
      pace = PaceRandom;
    end
    window_phase(test, $sformatf("pass %0d: ladders reaching into the overflow store", pass));
    for (int b = 0; b < NumBooks; b++) begin
      head_filler(b, 3);
      head_case(b, b % 2, (b + pass) % 5, pass == 0 ? 0 : (b + pass) % 4);
    end
    window_phase(test, $sformatf("pass %0d: four best levels deleted, the fourth slides with nothing to move, add at once",
                                 pass));
    flow_snapshots(books, $sformatf("pass %0d", pass));
    if (model_stale_bits() != 0) fail($sformatf("pass %0d left stale books 0x%04h in the model", pass, model_stale_bits()));
    for (int b = 0; b < NumBooks; b++) sc_clear(b);
  end

  // Timed: one book at a time, every idle count from 0 to 5
  pace = PaceBurst;
  for (int idle = 0; idle < HeadIdles; idle++) begin
    for (int b = 0; b < NumBooks; b++) head_build(b, b % 2);
    interleave_books();
    window_phase(test, $sformatf("timed round %0d: ladders reaching into the overflow store", idle));
    for (int b = 0; b < NumBooks; b++) head_timed(b, b % 2, idle, (b + idle) % 5);
    window_phase(test, $sformatf("timed round %0d: fourth delete %0d idle cycles after the third, add at once", idle,
                                 idle));
    if (model_stale_bits() != 0)
      fail($sformatf("timed round %0d left stale books 0x%04h in the model", idle, model_stale_bits()));
    for (int b = 0; b < NumBooks; b++) sc_clear(b);
  end

  // Anchor switch sweep, one case at a time over the books in turn
  switch_chain_cuts = 0;
  switch_monitor_on = 1'b1;
  pace              = PaceBurst;
  for (int window_levels = SwitchWindowFirst; window_levels <= SwitchWindowLast; window_levels++) begin
    for (int ovf_levels = SwitchOvfFirst; ovf_levels <= SwitchOvfLast; ovf_levels++) begin
      for (int deletes = 0; deletes <= SwitchDeletesLast; deletes++) begin
        for (int side = 0; side < 2; side++) begin
          switch_case((switch_cases / 2) % NumBooks, side, window_levels, ovf_levels, deletes);
          switch_cases++;
        end
      end
    end
  end
  switch_case_name = "random traffic";
  window_phase(test, $sformatf("%0d anchor switch cases", switch_cases));
  $display("INFO %s: %0d switches in %0d cases cut a refill chain beside a head", test, switch_chain_cuts,
           switch_cases);
  if (switch_chain_cuts == 0) fail("no anchor switch cut a refill chain beside a head that stays");

  // Random: input gaps of 0 to 3 cycles
  pace = PaceRandom;
  for (int b = 0; b < NumBooks - HeadWalkers; b++) begin
    flow_build_side(b, 0, 12, none);
    flow_build_side(b, 1, 12, none);
  end
  for (int b = NumBooks - HeadWalkers; b < NumBooks; b++) head_walker_build(b);
  limits_shuffle();
  start = cycle;
  while (cycle - start < cycles) begin
    head_random_chunk(100);
    chunks++;
    while (directed.beats.size() > 200) @(posedge clk);
  end
  window_phase(test, $sformatf("%0d cycles of random traffic, 4 books walking their mid", cycles));
  flow_snapshots(books, "every book after the random traffic");
  $display("INFO %s: %0d chunks, %0d model slides, %0d of them moving levels, overflow high water %0d", test, chunks,
           sdw_model_counter('h090), scoreboard.model_small_moves + scoreboard.model_large_moves,
           sdw_model_ovf_high_water());
  limits_end(test);
  window_summary(test);
endtask

// =============================================================================
// Held start slot and beats accepted in both phases
// =============================================================================
// Books 0 to 7 hold 44 levels on even keys from a + 340 and 16 lone orders on
// even keys from a + 600, all in one level-store bank, and move those orders
// by 2 keys to new deepest prices, which keeps refills of their sides waiting
// for reads. Books 8 to 15 hold 50 ladder levels on odd keys and lose their
// best level now and then, so their sides need refills too. Beats come in
// bursts with random gaps, so accepts meet a held start slot in both phases.
localparam int HeldRounds = 6;

int held_turn[NumBooks];
int held_removed[NumBooks];
int held_next = 0;

function automatic void held_round(int events);
  int     book;
  int     index;
  longint a;
  for (int n = 0; n < events; n++) begin
    if (n % 8 == 7) begin
      book = 8 + (n / 8) % 8;
      key_delete(book, book % 2, held_removed[book]);
      held_removed[book]++;
    end else if (n % 16 == 3) begin
      book = (n / 16) % 8;
      key_delete(book, book % 2, 1 + held_removed[book]);
      held_removed[book]++;
    end else begin
      book      = held_next;
      held_next = (held_next + 1) % 8;
      index     = held_turn[book] % 16;
      a         = flow_anchor(book, book % 2);
      key_modify(book, book % 2, 100 + index, a + 600 + 4 * index + 2 - 2 * ((held_turn[book] / 16) % 2),
                 5 + n % 40);
      held_turn[book]++;
    end
  end
endfunction

task automatic test_ingress_held_start();
  string  test = "ingress_held_start";
  longint a;

  flow_begin();
  check_stalls = 1'b0;
  for (int book = 0; book < 8; book++) begin
    a = flow_anchor(book, book % 2);
    for (int n = 0; n < 44; n++) key_add(book, book % 2, n, a + 340 + 2 * n, 10 + n);
    for (int n = 0; n < 16; n++) key_add(book, book % 2, 100 + n, a + 600 + 4 * n, 5 + n);
    key_add(book, 1 - book % 2, 0, flow_anchor(book, 1 - book % 2) + 340, 50);
    held_turn[book]    = 0;
    held_removed[book] = 0;
  end
  for (int book = 8; book < NumBooks; book++) begin
    a = flow_anchor(book, book % 2);
    for (int n = 0; n < 50; n++) key_add(book, book % 2, n, a + 341 + 2 * n, 10 + n);
    key_add(book, 1 - book % 2, 0, flow_anchor(book, 1 - book % 2) + 340, 50);
    held_removed[book] = 0;
  end
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "books built");

  pace = PaceRandom;
  for (int round = 0; round < HeldRounds; round++) begin
    held_round(480);
    if (round == HeldRounds - 1) pace = PaceBurst;
    window_phase(test, $sformatf("round %0d: one-bank modifies and ladder deletes in bursts", round));
  end
  flow_summary(test);
  if (scoreboard.model_slides != 0) fail($sformatf("%0d model slides, none intended", scoreboard.model_slides));
  limits_end(test);
  window_summary(test);
endtask

// =============================================================================
// Registers read around the record of each event
// =============================================================================
// Book 1 holds an ask at 10,000, so its window ends at 13,759 and every add
// from 20,000 raises its overflow count, the sum and the high water by 1.
// Events are sent one at a time, and each is followed by one read whose
// access phase lies k cycles after the acceptance. Every read must lie
// between the model's value before the event and after it, and must equal the
// value after it once the record's first beat was valid in an earlier cycle.
// Only book 1 takes events, so records leave in acceptance order and the
// model's high water, taken at acceptance, is the one at each record.
//
// Each pass accepts its events in cycles of one parity counted from the
// release of reset, so it keeps one start slot phase. Otherwise the phase
// follows k and the reads miss the cycle after the first beat.
//
// The type counters and the occupancy have no update point of their own. An
// event changes its counter and its overflow entries before its record is
// built, so they are held to the same bounds. The occupancy counts entries in
// use in the cycle of the read, and the stream's one modify moves a lone
// level past the window to a new one, so for a cycle between its two changes
// the occupancy may read one below both bounds.
localparam int RegAfterRecordFirst = 3;
localparam int RegAfterRecordLast  = 16;

typedef struct {
  logic [ApbAddrW-1:0] offset;
  int                  shift;
  int                  width;
  string               name;
  bit                  reach;
  int                  early;
  int                  following_even;
  int                  following_odd;
  int                  late;
} reg_after_record_field_t;

reg_after_record_field_t reg_after_record_fields[$];
logic [ApbAddrW-1:0]     reg_after_record_registers[$];

// Cycles of acceptance, of beat 0 first valid and of the last read access
longint reg_after_record_accepts[$];
longint reg_after_record_firsts[$];
longint reg_after_record_access = -1;
bit     reg_after_record_in_record = 1'b0;
bit     reg_after_record_seen = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    reg_after_record_accepts.delete();
    reg_after_record_firsts.delete();
    reg_after_record_in_record = 1'b0;
    reg_after_record_seen      = 1'b0;
  end else begin
    if (s_axis_tvalid && s_axis_tready) reg_after_record_accepts.push_back(cycle);
    if (m_axis_tvalid && !reg_after_record_in_record && !reg_after_record_seen) begin
      reg_after_record_firsts.push_back(cycle);
      reg_after_record_seen = 1'b1;
    end
    if (m_axis_tvalid && m_axis_tready) begin
      reg_after_record_seen      = 1'b0;
      reg_after_record_in_record = !m_axis_tlast;
    end
    if (psel && penable && pready && !pwrite) reg_after_record_access = cycle;
  end
end

function automatic void reg_after_record_field(logic [ApbAddrW-1:0] offset, int shift, int width, string name,
                                               bit reach);
  reg_after_record_fields.push_back('{offset, shift, width, name, reach, 0, 0, 0, 0});
  if (reg_after_record_registers.size() == 0 || reg_after_record_registers[$] != offset)
    reg_after_record_registers.push_back(offset);
endfunction

function automatic void reg_after_record_table();
  reg_after_record_field('h028, 0, 9, "OVF_LEVEL occupancy", 1'b1);
  reg_after_record_field('h028, 16, 9, "OVF_LEVEL high water", 1'b1);
  for (int offset = 'h044; offset <= 'h058; offset += 4)
    reg_after_record_field(ApbAddrW'(offset), 0, 32, register_name(offset), 1'b1);
  for (int n = 1; n < NumErrors; n++)
    reg_after_record_field(RegErrStatus, n, 1, $sformatf("ERR_STATUS[%0d]", n), n == ErrType || n == ErrDupAdd);
  reg_after_record_field(RegCntErrBase + 4 * ErrType, 0, 32, register_name('h060 + 4 * ErrType), 1'b1);
  reg_after_record_field(RegCntErrBase + 4 * ErrDupAdd, 0, 32, register_name('h060 + 4 * ErrDupAdd), 1'b1);
endfunction

// Adds past the window, one event of each other type, an undefined type, a
// duplicate add that makes the book stale, and the clear that revives it
function automatic void reg_after_record_events();
  for (int i = 0; i < 10; i++) directed.add(1, 1, order_id(1, 100 + i), 20_000 + 100 * i, 1 + i);
  directed.modify(1, order_id(1, 100), 21_500, 7);
  directed.execute(1, order_id(1, 1), 2);
  directed.delete_order(1, order_id(1, 101));
  directed.push(6, 1, 1, '0, 0, 0);
  directed.add(1, 1, order_id(1, 102), 20_600, 3);
  directed.clear(1);
endfunction

task automatic reg_after_record_step(bit [BeatW-1:0] beat, logic [ApbAddrW-1:0] offset, int k, int parity,
                                     ref int reads, ref int misses);
  logic [ApbDataW-1:0] model_before;
  logic [ApbDataW-1:0] model_after;
  logic [ApbDataW-1:0] data;
  bit                  error;
  longint              accepted = events_accepted;
  longint              first;
  longint              access;
  longint              value;
  longint              low;
  longint              high;
  longint              mask;
  longint              slack;
  in_beat_t            offered = in_beat_t'(beat);

  model_before = sdw_model_counter(int'(offset));
  do @(negedge clk); while ((cycle - release_cycle) % 2 != parity);
  directed.beats.push_back(beat);
  wait (events_accepted > accepted);
  model_after = sdw_model_counter(int'(offset));
  repeat (k - 2) @(posedge clk);
  apb_read(offset, data, error);
  while (scoreboard.outstanding() != 0) @(posedge clk);
  repeat (8) @(posedge clk);

  if (reg_after_record_firsts.size() != reg_after_record_accepts.size()) begin
    fail($sformatf("reg_after_record: %0d records seen for %0d events accepted", reg_after_record_firsts.size(),
                   reg_after_record_accepts.size()));
    return;
  end
  accepted = reg_after_record_accepts[$];
  first    = reg_after_record_firsts[$];
  access   = reg_after_record_access;
  reads++;
  if (error || access - accepted != k)
    fail($sformatf("reg_after_record: read of %s at k=%0d had its access phase %0d cycles after the acceptance, pslverr=%0d",
                   register_name(int'(offset)), k, access - accepted, error));

  foreach (reg_after_record_fields[f]) begin
    if (reg_after_record_fields[f].offset != offset) continue;
    mask  = (64'd1 << reg_after_record_fields[f].width) - 1;
    value = (longint'(data) >> reg_after_record_fields[f].shift) & mask;
    low   = (longint'(first < access ? model_after : model_before) >> reg_after_record_fields[f].shift) & mask;
    high  = (longint'(model_after) >> reg_after_record_fields[f].shift) & mask;
    slack = (offset == 'h028 && reg_after_record_fields[f].shift == 0 && offered.event_type == 8'(EvModify)) ? 1 : 0;
    if (value < (low < high ? low : high) - slack || value > (low < high ? high : low)) begin
      misses++;
      fail($sformatf("reg_after_record: %s 0x%08h, %s %0d at k=%0d (access %0d cycles after beat 0 was first valid) after %s, model %0d before and %0d after, so %0d to %0d expected",
                     register_name(int'(offset)), data, reg_after_record_fields[f].name, value, k, access - first,
                     describe_event(beat), (longint'(model_before) >> reg_after_record_fields[f].shift) & mask, high,
                     low < high ? low : high, low < high ? high : low));
    end
    if (((longint'(model_before ^ model_after) >> reg_after_record_fields[f].shift) & mask) != 0) begin
      if (access <= first) reg_after_record_fields[f].early++;
      else if (access == first + 1 && (accepted - release_cycle) % 2 == 0)
        reg_after_record_fields[f].following_even++;
      else if (access == first + 1) reg_after_record_fields[f].following_odd++;
      else reg_after_record_fields[f].late++;
    end
  end
endtask

task automatic test_reg_after_record();
  string          test = "reg_after_record";
  bit [BeatW-1:0] beats[$];
  int             reads = 0;
  int             misses = 0;
  int             decisive = 0;

  reg_after_record_table();
  for (int pass = 0; pass < 2; pass++) begin
    for (int k = RegAfterRecordFirst; k <= RegAfterRecordLast; k++) begin
      directed.add(1, 1, order_id(1, 1), 10_000, 5);
      restart(SourceDirected, 0, 0, 0);
      foreach (reg_after_record_registers[r]) begin
        if (r > 0) directed.add(1, 1, order_id(1, 1), 10_000, 5);
        wait_drained();
        round_reset();

        reg_after_record_events();
        beats = directed.beats;
        directed.beats.delete();
        foreach (beats[i]) reg_after_record_step(beats[i], reg_after_record_registers[r], k, pass, reads, misses);
        wait_drained();
        check_registers_against_model();
        if (r == 0 && sdw_model_ovf_high_water() < 8)
          fail($sformatf("reg_after_record: model high water %0d after the adds, at least 8 intended",
                         sdw_model_ovf_high_water()));
      end
    end
  end

  // Reads before, right after and later than beat 0 of a record that changed
  // the field, those right after for acceptances in both phases
  foreach (reg_after_record_fields[f]) begin
    if (!reg_after_record_fields[f].reach) continue;
    decisive += reg_after_record_fields[f].following_even + reg_after_record_fields[f].following_odd;
    if (reg_after_record_fields[f].early == 0 || reg_after_record_fields[f].following_even == 0 ||
        reg_after_record_fields[f].following_odd == 0 || reg_after_record_fields[f].late == 0)
      fail($sformatf("reg_after_record: %s changed under %0d reads up to the cycle beat 0 was first valid, %0d and %0d in the cycle after (acceptance in even and odd cycles from reset) and %0d later, none may be 0",
                     reg_after_record_fields[f].name, reg_after_record_fields[f].early,
                     reg_after_record_fields[f].following_even, reg_after_record_fields[f].following_odd,
                     reg_after_record_fields[f].late));
  end
  $display("INFO %s: %0d reads at %0d to %0d cycles after the acceptance, %0d fields outside the model's bounds, %0d changed fields read in the cycle after beat 0",
           test, reads, RegAfterRecordFirst, RegAfterRecordLast, misses, decisive);
endtask
