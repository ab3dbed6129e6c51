// =============================================================================
// tests_stop.svh : books stopped by their own slide
// =============================================================================

// -----------------------------------------------------------------------------
// Stop monitor
// -----------------------------------------------------------------------------
// An event is stopped when it is accepted while the model has a slide of its
// book that moves levels and has not pulsed, or while an earlier stopped event
// of its book has no record yet. Stopped records are printed apart. Every
// other record that slides no anchor must leave within 10 cycles.
typedef struct {
  longint index;
  longint accept;
  bit     stopped;
  bit     slid;
} stop_event_t;

typedef struct {
  longint index;
  longint accept;
  int     levels;
  bit     stopped;
} stop_slide_t;

bit          stop_on = 1'b0;
bit          stop_check_slides = 1'b1;
bit          stop_print_slides = 1'b1;
stop_event_t stop_events[NumBooks][$];
stop_slide_t stop_slides[NumBookSides][$];
int          stop_moving[NumBooks];
int          stop_waiting[NumBooks];
bit          stop_accepted = 1'b0;
int          stop_accepted_book;
longint      stop_accepted_cycle;
bit          stop_in_record = 1'b0;

// Figures of the current phase
int          stop_direct_max;
longint      stop_direct_late;
int          stop_stopped_max;
longint      stop_stopped_count;
int          stop_trigger_max;
longint      stop_slide_count;
longint      stop_slide_moving;
int          stop_slide_max;
int          stop_small_max;
longint      stop_small_late;
longint      stop_stalls_start;
int          stop_book_direct[NumBooks];
int          stop_book_stopped[NumBooks];

// Figures of the whole test
longint      stop_moved_accept;
longint      stop_moved_end;
longint      stop_total_late;
longint      stop_total_small_late;
longint      stop_levels_seen[8];
longint      stop_unexpected;

function automatic void stop_phase_clear();
  stop_direct_max    = 0;
  stop_direct_late   = 0;
  stop_stopped_max   = 0;
  stop_stopped_count = 0;
  stop_trigger_max   = 0;
  stop_slide_count   = 0;
  stop_slide_moving  = 0;
  stop_slide_max     = 0;
  stop_small_max     = 0;
  stop_small_late    = 0;
  stop_stalls_start  = input_stalls;
  for (int b = 0; b < NumBooks; b++) begin
    stop_book_direct[b]  = 0;
    stop_book_stopped[b] = 0;
  end
endfunction

function automatic void stop_flush();
  for (int b = 0; b < NumBooks; b++) begin
    stop_events[b].delete();
    stop_moving[b]  = 0;
    stop_waiting[b] = 0;
  end
  for (int s = 0; s < NumBookSides; s++) stop_slides[s].delete();
  stop_accepted  = 1'b0;
  stop_in_record = 1'b0;
endfunction

function automatic void stop_record(int book);
  stop_event_t item;
  int          latency;
  if (stop_events[book].size() == 0) return;
  item    = stop_events[book].pop_front();
  latency = int'(cycle - item.accept);
  if (item.stopped) stop_waiting[book]--;

  if (item.slid) begin
    if (latency > stop_trigger_max) stop_trigger_max = latency;
  end else if (item.stopped) begin
    stop_stopped_count++;
    if (latency > stop_stopped_max) stop_stopped_max = latency;
    if (latency > stop_book_stopped[book]) stop_book_stopped[book] = latency;
  end else begin
    if (latency > stop_direct_max) stop_direct_max = latency;
    if (latency > stop_book_direct[book]) stop_book_direct[book] = latency;
    if (latency > LatencyLimit) begin
      stop_direct_late++;
      stop_total_late++;
      fail_figure($sformatf("event=%0d book=%0d not stopped, record after %0d cycles (limit %0d)", item.index,
                            book, latency, LatencyLimit));
    end
  end
endfunction

function automatic void stop_pulse(int slot);
  stop_slide_t move;
  int          took;
  string       note = "";
  if (stop_slides[slot].size() == 0) begin
    stop_unexpected++;
    fail($sformatf("slide pulse of book=%0d side=%0d at cycle %0d with no model slide", slot / 2, slot % 2, cycle));
    return;
  end
  move = stop_slides[slot].pop_front();
  took = int'(cycle - move.accept);
  if (move.levels > 0) stop_moving[slot/2]--;
  stop_slide_count++;
  if (took > stop_slide_max) stop_slide_max = took;
  if (move.levels > 0) stop_slide_moving++;
  if (move.levels > 0) begin
    stop_moved_accept = move.accept;
    stop_moved_end    = cycle;
  end
  if (move.stopped) note = ", trigger was stopped";
  if (stop_print_slides)
    $display("INFO stop: slide of book %0d side %0d after event %0d, %0d levels, %0d cycles, ended at cycle %0d%s",
             slot / 2, slot % 2, move.index, move.levels, took, cycle, note);
  if (move.levels == 0 || move.levels > SlideSmallMoves || move.stopped) return;
  if (took > stop_small_max) stop_small_max = took;
  if (took <= SlideLimit) return;
  stop_small_late++;
  stop_total_small_late++;
  if (stop_check_slides)
    fail_figure($sformatf("slide of book=%0d side=%0d after event=%0d moved %0d levels in %0d cycles (limit %0d)",
                          slot / 2, slot % 2, move.index, move.levels, took, SlideLimit));
endfunction

always @(posedge clk) begin
  if (!rst_n || !stop_on) begin
    stop_flush();
  end else begin
    if (s_axis_tvalid && s_axis_tready) begin
      stop_accepted       = 1'b1;
      stop_accepted_book  = int'(s_axis_tdata[11:8]);
      stop_accepted_cycle = cycle;
    end
    if (m_axis_tvalid && m_axis_tready) begin
      if (!stop_in_record && m_axis_tdata[2:0] == RecTop) stop_record(int'(m_axis_tdata[10:7]));
      stop_in_record = !m_axis_tlast;
    end
`ifdef SDW_SLIDE_PROBE
    if (dut.sched_regs_slide) stop_pulse(int'(dut.sched_regs_slide_side));
`endif
  end
end

// The scoreboard has applied the beat at the edge, so the model's slides of
// that event are read half a cycle later
always @(negedge clk) begin
  expect_t     entry;
  stop_event_t item;
  stop_slide_t move;
  longint      from_anchor;
  longint      to_anchor;
  int          book;

  if (stop_on && rst_n && stop_accepted) begin
    stop_accepted = 1'b0;
    book          = stop_accepted_book;
    entry         = scoreboard.pending[book][$];
    item.index    = entry.index;
    item.accept   = stop_accepted_cycle;
    item.stopped  = stop_moving[book] > 0 || stop_waiting[book] > 0;
    item.slid     = entry.slid != 0;
    stop_events[book].push_back(item);
    if (item.stopped) stop_waiting[book]++;
    for (int side = 0; side < 2; side++) begin
      if (sdw_model_last_slide(side, move.levels, from_anchor, to_anchor) == 0) continue;
      move.index   = item.index;
      move.accept  = item.accept;
      move.stopped = item.stopped;
      stop_slides[2*book+side].push_back(move);
      stop_levels_seen[move.levels < 7 ? move.levels : 7]++;
      if (move.levels > 0) stop_moving[book]++;
    end
  end
end

// -----------------------------------------------------------------------------
// Reports
// -----------------------------------------------------------------------------
function automatic void stop_report(string test, string phase);
  string mode = "printed only";
  if (stop_check_slides) mode = "checked";
  $display("INFO %s: %s: records not stopped max %0d cycles (%0d over %0d, checked), %0d stopped records max %0d cycles (printed), triggers max %0d cycles (printed)",
           test, phase, stop_direct_max, stop_direct_late, LatencyLimit, stop_stopped_count, stop_stopped_max,
           stop_trigger_max);
  $display("INFO %s: %s: %0d slides, %0d moving levels, max %0d cycles, max %0d cycles over slides of 1 to %0d levels (%0d over %0d, %s), %0d cycles with a beat held off",
           test, phase, stop_slide_count, stop_slide_moving, stop_slide_max, stop_small_max, SlideSmallMoves,
           stop_small_late, SlideLimit, mode,
           input_stalls - stop_stalls_start);
  stop_phase_clear();
endfunction

function automatic void stop_book_table(string test);
  $display("INFO %s: book  max not stopped  max stopped", test);
  for (int b = 0; b < NumBooks; b++)
    $display("INFO %s: %4d %16d %12d", test, b, stop_book_direct[b], stop_book_stopped[b]);
endfunction

function automatic void stop_end(string test);
  int due = 0;
  for (int s = 0; s < NumBookSides; s++) begin
    if (stop_slides[s].size() == 0) continue;
    due += stop_slides[s].size();
    fail($sformatf("slide of book=%0d side=%0d after event=%0d never pulsed", s / 2, s % 2, stop_slides[s][0].index));
  end
  $display("INFO %s: %0d records, %0d differ from the model, %0d records not stopped over %0d cycles, %0d slides of 1 to %0d levels over %0d cycles, %0d slides never pulsed, %0d unexpected pulses",
           test, scoreboard.records, scoreboard.mismatches, stop_total_late, LatencyLimit, stop_total_small_late,
           SlideSmallMoves, SlideLimit, due, stop_unexpected);
  $display("INFO %s: model slides by levels moved: 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7+:%0d", test,
           stop_levels_seen[0], stop_levels_seen[1], stop_levels_seen[2], stop_levels_seen[3], stop_levels_seen[4],
           stop_levels_seen[5], stop_levels_seen[6], stop_levels_seen[7]);
  if (scoreboard.outstanding() != 0) fail($sformatf("%0d records never came", scoreboard.outstanding()));
endfunction

// -----------------------------------------------------------------------------
// Phase process
// -----------------------------------------------------------------------------
localparam int StopCheck    = 0;
localparam int StopSnapshot = 1;
localparam int StopWalk     = 2;

bit    stop_pending = 1'b0;
int    stop_kind;
string stop_test;
string stop_name;
int    stop_books[$];

initial begin
  forever begin
    wait (stop_pending);
    case (stop_kind)
      StopCheck: begin
        window_phase(stop_test, stop_name);
        stop_report(stop_test, stop_name);
      end
      StopSnapshot: flow_snapshots(stop_books, stop_name);
      default: foreach (stop_books[i]) snapshot_book(stop_books[i], 1'b0);
    endcase
    stop_pending = 1'b0;
  end
end

task automatic stop_phase(string test, string phase, int kind = StopCheck);
  stop_test    = test;
  stop_name    = phase;
  stop_kind    = kind;
  stop_pending = 1'b1;
  wait (!stop_pending);
endtask

// Walks started while the queued beats are offered
task automatic stop_walk_now(int books[$]);
  stop_books = books;
  stop_phase("", "", StopWalk);
endtask

task automatic stop_snapshots(string test, int books[$], string phase);
  stop_books = books;
  stop_phase(test, phase, StopSnapshot);
endtask

task automatic stop_begin();
  if (!SlideProbe) fail("sdw_top has no sched_regs_slide net, so slide times cannot be measured");
  consumer_on              = 1'b1;
  scoreboard.check_latency = 1'b0;
  stop_on                  = 1'b1;
  stop_total_late          = 0;
  stop_total_small_late    = 0;
  stop_unexpected          = 0;
  for (int n = 0; n < 8; n++) stop_levels_seen[n] = 0;
  for (int b = 0; b < NumBooks; b++) flow_next_serial[b] = 0;
  stop_phase_clear();
endtask

// -----------------------------------------------------------------------------
// Stream helpers
// -----------------------------------------------------------------------------
// Focus beats are built apart from background beats and merged with spacing
// slots between them, each book keeping its own order
function automatic void stop_take(ref bit [BeatW-1:0] beats[$]);
  foreach (directed.beats[i]) beats.push_back(directed.beats[i]);
  directed.beats.delete();
endfunction

// The first burst focus beats go back to back. The merged beats are queued
// behind any beats already waiting.
function automatic void stop_merge(bit [BeatW-1:0] focus[$], bit [BeatW-1:0] others[$], int lead, int spacing,
                                   int burst = 0);
  int sent = 0;
  for (int i = 0; i < lead && others.size() != 0; i++) directed.beats.push_back(others.pop_front());
  while (focus.size() != 0) begin
    directed.beats.push_back(focus.pop_front());
    sent++;
    if (sent < burst) continue;
    for (int i = 1; i < spacing && others.size() != 0; i++) directed.beats.push_back(others.pop_front());
  end
  while (others.size() != 0) directed.beats.push_back(others.pop_front());
endfunction

function automatic void stop_own(int book, int events);
  int books[$];
  books.push_back(book);
  flow_ordinary(books, events, 0);
endfunction

// Deletes every order of one side, best first
function automatic void stop_drain_side(int book, int side);
  bit [OrderIdW-1:0] ids[$];
  longint            keys[$];
  longint            key;
  int                at;
  foreach (tracked[entry]) begin
    if (tracked[entry].book != book || tracked[entry].side != side) continue;
    key = key_of(side, tracked[entry].price);
    at  = keys.size();
    while (at > 0 && keys[at-1] > key) at--;
    keys.insert(at, key);
    ids.insert(at, entry);
  end
  foreach (ids[i]) begin
    directed.delete_order(book, ids[i]);
    tracked.delete(ids[i]);
  end
endfunction

function automatic longint stop_moving_total();
  longint total = 0;
  for (int n = 1; n < 8; n++) total += stop_levels_seen[n];
  return total;
endfunction

function automatic void stop_background(int books[$], int events, ref bit [BeatW-1:0] beats[$]);
  flow_ordinary(books, events, 0);
  stop_take(beats);
endfunction

function automatic void stop_build_plain(int books[$], int ladder);
  longint none[$];
  foreach (books[i]) begin
    flow_build_side(books[i], 0, ladder, none);
    flow_build_side(books[i], 1, ladder, none);
  end
endfunction

// Spill side: touch at a + 340, 12 ladder levels and 4 levels in the words
// that a trigger add at a - 260 hands to the overflow store (the new window
// ends at a + 3455). Extra offsets add more levels.
longint stop_no_levels[$];

function automatic void stop_spill_side(int book, int side, bit one_word, longint extra[$]);
  longint offsets[$];
  longint none[$];
  if (one_word) offsets = '{3460, 3461, 3470, 3500};
  else offsets = '{3460, 3530, 3600, 3670};
  foreach (extra[i]) offsets.push_back(extra[i]);
  flow_build_side(book, side, 12, offsets);
  flow_build_side(book, 1 - side, 3, none);
endfunction

function automatic void stop_spill(int book, int side);
  key_add(book, side, 200, flow_anchor(book, side) - 260, 30);
endfunction

// Restore side: a lone touch at a + 340, ladder levels from a + 700 and 4
// overflow levels that the worse slide to a + 320 brings back (the new window
// ends at a + 4415)
function automatic void stop_restore_side(int book, int side, bit one_word, int ladder = 12);
  longint a = flow_anchor(book, side);
  longint offsets[$];
  longint none[$];
  if (one_word) offsets = '{4100, 4101, 4130, 4150};
  else offsets = '{4100, 4170, 4240, 4310};
  key_add(book, side, 0, a + 340, 100);
  for (int i = 1; i <= ladder; i++) key_add(book, side, i, a + 700 + i - 1, 10 + i);
  foreach (offsets[i]) key_add(book, side, 100 + i, a + offsets[i], 20 + i);
  flow_build_side(book, 1 - side, 3, none);
endfunction

function automatic void stop_restore(int book, int side);
  key_delete(book, side, 0);
endfunction

function automatic void stop_list(ref int books[$], input int first, input int count);
  flow_list(books, first, count);
endfunction

function automatic void stop_expect_slides(string test, int levels, longint least);
  if (stop_levels_seen[levels < 7 ? levels : 7] < least)
    fail($sformatf("%s: %0d model slides of %0d levels, at least %0d intended", test,
                   stop_levels_seen[levels < 7 ? levels : 7], levels, least));
endfunction

// -----------------------------------------------------------------------------
// 4-level spill and restore
// -----------------------------------------------------------------------------
// Book 0 spills 4 levels of one leaf word, book 1 4 levels of four words,
// book 2 restores 4 levels of one word and book 3 4 levels of four words.
// Each trigger is followed by 8 events of its book, one every 4 cycles, with
// books 4 to 15 in every other slot.
task automatic test_stop_spill_restore();
  string          test = "stop_spill_restore";
  int             focus[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];

  stop_begin();
  stop_list(focus, 0, 4);
  stop_list(others, 4, 12);
  stop_spill_side(0, 1, 1'b1, stop_no_levels);
  stop_spill_side(1, 0, 1'b0, stop_no_levels);
  stop_restore_side(2, 1, 1'b1);
  stop_restore_side(3, 0, 1'b0);
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  for (int b = 0; b < 4; b++) begin
    string kind = "restore";
    string words = "four words";
    if (b < 2) kind = "spill";
    if (b % 2 == 0) words = "one word";
    if (b < 2) stop_spill(b, 1 - b);
    else stop_restore(b, 1 - b % 2);
    stop_own(b, 8);
    stop_take(mine);
    stop_background(others, 40, rest);
    stop_merge(mine, rest, 6, 2);
    mine.delete();
    rest.delete();
    stop_phase(test, $sformatf("%s of 4 levels in %s", kind, words));
  end

  stop_snapshots(test, focus, "after the four slides");
  stop_end(test);
  stop_expect_slides(test, 4, 4);
endtask

// -----------------------------------------------------------------------------
// Four and five books at once
// -----------------------------------------------------------------------------
// Books 0 to 3 spill 4 levels each, triggered in four neighbouring slots.
// Books 4 to 8 then trigger 4-level slides in five neighbouring slots, so the
// fifth finds every engine context busy. Slide times are printed only.
task automatic test_stop_many_books();
  string          test = "stop_many_books";
  int             slid[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];

  stop_begin();
  stop_check_slides       = 1'b0;
  scoreboard.check_slides = 1'b0;
  stop_list(slid, 0, 9);
  stop_list(others, 9, 7);
  for (int b = 0; b < 4; b++) stop_spill_side(b, 1, b % 2 == 0, stop_no_levels);
  for (int b = 4; b < 9; b++) begin
    if (b % 2 == 0) stop_spill_side(b, b / 2 % 2, 1'b0, stop_no_levels);
    else stop_restore_side(b, b / 2 % 2, 1'b0);
  end
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  for (int b = 0; b < 4; b++) stop_spill(b, 1);
  for (int round = 0; round < 3; round++)
    for (int b = 0; b < 4; b++) stop_own(b, 1);
  stop_take(mine);
  stop_background(others, 40, rest);
  stop_merge(mine, rest, 6, 2, 4);
  mine.delete();
  rest.delete();
  stop_phase(test, "four books spill 4 levels in neighbouring slots");

  for (int b = 4; b < 9; b++) begin
    if (b % 2 == 0) stop_spill(b, b / 2 % 2);
    else stop_restore(b, b / 2 % 2);
  end
  for (int round = 0; round < 3; round++)
    for (int b = 4; b < 9; b++) stop_own(b, 1);
  stop_take(mine);
  stop_background(others, 40, rest);
  stop_merge(mine, rest, 6, 2, 5);
  mine.delete();
  rest.delete();
  stop_phase(test, "five books slide 4 levels within 10 cycles");

  stop_snapshots(test, slid, "after the slides");
  stop_end(test);
  stop_expect_slides(test, 4, 9);
endtask

// -----------------------------------------------------------------------------
// Limit move and guard-band walk with stopped records told apart
// -----------------------------------------------------------------------------
task automatic test_stop_walk(longint events);
  string test = "stop_walk";

  stop_begin();
  stop_print_slides = 1'b0;
  restart(SourceGenerator, GenJump, seed, events / 3);
  wait_drained();
  check_registers_against_model();
  stop_book_table(test);
  stop_report(test, "limit moves of 1,500 ticks");

  restart(SourceGenerator, GenBandWalk, seed + 1, events);
  wait_drained();
  check_registers_against_model();
  stop_book_table(test);
  stop_report(test, "guard-band walk over 16 books");
  stop_end(test);
  if (stop_levels_seen[1] + stop_levels_seen[2] + stop_levels_seen[3] + stop_levels_seen[4] < 500)
    fail("the flows made fewer than 500 slides of 1 to 4 levels");
endtask

// -----------------------------------------------------------------------------
// Clear, gap and a second trigger behind a slide
// -----------------------------------------------------------------------------
// Books 0 to 5 clear 2, 4 or 6 slots behind a 4-level spill and are built
// again. Books 6 and 7 skip two sequence numbers 1 or 2 slots behind it, send
// three more events, then clear and rebuild. Book 8 adds a second better
// touch one slot behind, which spills 2 more levels, and book 9 deletes its
// bid touch one slot behind an ask spill, which restores 4 bid levels.
function automatic void stop_after_clear(int book, int side);
  longint none[$];
  flow_build_side(book, side, 5, none);
  flow_build_side(book, 1 - side, 2, none);
  stop_own(book, 3);
endfunction

task automatic test_stop_clear_gap();
  string          test = "stop_clear_gap";
  int             focus[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];
  longint         far[$] = '{1000, 1001};

  stop_begin();
  stop_list(focus, 0, 10);
  stop_list(others, 10, 6);
  for (int b = 0; b < 8; b++) stop_spill_side(b, b % 2, 1'b0, stop_no_levels);
  stop_spill_side(8, 1, 1'b0, far);
  stop_restore_side(9, 0, 1'b0);
  for (int i = 0; i < 4; i++) key_add(9, 1, 100 + i, flow_anchor(9, 1) + 3460 + 70 * i, 6);
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  for (int b = 0; b < 6; b++) begin
    stop_spill(b, b % 2);
    stop_own(b, b % 3);
    sc_clear(b);
    stop_after_clear(b, b % 2);
    stop_take(mine);
    stop_background(others, 16, rest);
    stop_merge(mine, rest, 4, b < 3 ? 1 : 2);
    mine.delete();
    rest.delete();
    stop_phase(test, $sformatf("book %0d cleared %0d slots behind its trigger", b, b < 3 ? b % 3 + 1 : 2 * (b % 3) + 2));
    if (model_stale_bits() != 0) fail($sformatf("book %0d stale in the model after its clear", b));
  end

  for (int b = 6; b < 8; b++) begin
    stop_spill(b, b % 2);
    if (b == 7) stop_own(b, 1);
    directed.skip_sequence(b, 2);
    stop_own(b, 4);
    stop_take(mine);
    stop_background(others, 16, rest);
    stop_merge(mine, rest, 4, 1);
    mine.delete();
    rest.delete();
    stop_phase(test, $sformatf("book %0d skips two sequence numbers %0d slots behind its trigger", b, b - 5));
    if (model_stale_bits() != 32'(1) << b) fail($sformatf("model stale books 0x%04h, only book %0d intended", model_stale_bits(), b));
    sc_clear(b);
    stop_after_clear(b, b % 2);
    stop_phase(test, $sformatf("book %0d cleared and built again", b));
  end

  stop_spill(8, 1);
  key_add(8, 1, 201, flow_anchor(8, 1) - 3300, 40);
  stop_own(8, 4);
  stop_spill(9, 1);
  stop_restore(9, 0);
  stop_own(9, 4);
  stop_take(mine);
  stop_background(others, 24, rest);
  stop_merge(mine, rest, 4, 1);
  mine.delete();
  rest.delete();
  stop_phase(test, "stopped events that trigger slides on books 8 and 9");

  stop_snapshots(test, focus, "after every round");
  stop_end(test);
  if (sdw_model_err_count(ErrSeqGap) != 2) fail($sformatf("%0d gaps in the model, 2 intended", sdw_model_err_count(ErrSeqGap)));
  stop_expect_slides(test, 4, 10);
  stop_expect_slides(test, 2, 1);
endtask

// -----------------------------------------------------------------------------
// Overflow store full during a spill
// -----------------------------------------------------------------------------
// Book 15 holds 254 overflow levels, so a 4-level spill finds 2 free entries
// and loses 2 levels. In the first round the other books keep trading, and
// book 15 resizes its overflow levels at the full rate while book 0 spills,
// which uses the overflow port without changing its occupancy. Which book
// finds the last entry is free when several books need one, so every new
// entry comes from the sliding book. In the next rounds the spilling book is
// cleared 1, 2 or 3 slots behind its trigger.
localparam int StopStoreBook = 15;
localparam int StopStoreUsed = OvfEntries - 2;

function automatic void stop_store_resize(int events);
  for (int i = 0; i < events; i++)
    key_modify(StopStoreBook, 1, 100 + (7 * i) % StopStoreUsed,
               flow_anchor(StopStoreBook, 1) + 4500 + 3 * ((7 * i) % StopStoreUsed), 30 + i % 40);
endfunction

task automatic test_stop_ovf_full();
  string          test = "stop_ovf_full";
  int             focus[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];
  longint         offsets[$];
  int unsigned    lost;

  stop_begin();
  stop_list(focus, 0, 4);
  stop_list(others, 4, 11);
  for (int i = 0; i < StopStoreUsed; i++) offsets.push_back(4500 + 3 * i);
  flow_build_side(StopStoreBook, 1, 3, offsets);
  for (int b = 0; b < 4; b++) stop_spill_side(b, b % 2, 1'b0, stop_no_levels);
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "254 overflow levels held by book 15");

  lost = sdw_model_err_count(ErrOvfFull);
  stop_spill(0, 0);
  stop_own(0, 4);
  stop_take(mine);
  stop_store_resize(12);
  stop_background(others, 30, rest);
  stop_merge(mine, rest, 2, 3);
  mine.delete();
  rest.delete();
  stop_phase(test, "book 0 spills into a store with 2 free entries");
  $display("INFO %s: ERR_OVF_FULL raised %0d times, stale books 0x%04h", test, sdw_model_err_count(ErrOvfFull) - lost,
           model_stale_bits());
  if (sdw_model_err_count(ErrOvfFull) == lost || model_stale_bits() != 32'h1)
    fail("the spill did not make book 0, and only book 0, lose levels");
  sc_clear(0);
  stop_after_clear(0, 0);
  stop_phase(test, "book 0 cleared and built again");

  for (int b = 1; b < 4; b++) begin
    lost = sdw_model_err_count(ErrOvfFull);
    stop_spill(b, b % 2);
    stop_own(b, b - 1);
    sc_clear(b);
    stop_after_clear(b, b % 2);
    stop_take(mine);
    stop_background(others, 16, rest);
    stop_merge(mine, rest, 4, 1);
    mine.delete();
    rest.delete();
    stop_phase(test, $sformatf("book %0d spills into a full store and clears %0d slots behind", b, b));
    if (sdw_model_err_count(ErrOvfFull) == lost) fail($sformatf("the spill of book %0d did not lose levels", b));
    if (model_stale_bits() != 0) fail($sformatf("stale books 0x%04h after the clear of book %0d", model_stale_bits(), b));
  end

  stop_snapshots(test, focus, "after every round");
  stop_end(test);
endtask

// -----------------------------------------------------------------------------
// Stash freed by the clear of a sliding book
// -----------------------------------------------------------------------------
// Book 0 holds 23 orders on one pair of sets, so 15 stash entries are in use
// and one is free. Book 1 holds 8 orders on a pair of its own. Book 0 spills
// 4 levels, its clear follows one slot behind, and book 1 adds 3 more orders
// on its pair right behind. In acceptance order the clear frees the stash
// first, so no add may find it full.
task automatic test_stop_stash();
  string             test = "stop_stash";
  int                focus[$] = '{0, 1};
  int                others[$];
  bit [OrderIdW-1:0] slide_ids[$];
  bit [OrderIdW-1:0] add_ids[$];
  longint            a = flow_anchor(0, 1);
  longint            b = flow_anchor(1, 1);
  longint            spill[4] = '{3460, 3530, 3600, 3670};
  longint            none[$];

  stop_begin();
  stop_list(others, 2, 14);
  colliding_ids(0, 23, 5000, slide_ids);
  colliding_ids(1, 11, 6000, add_ids);
  directed.add(0, 1, slide_ids[0], price_of(1, a + 340), 100);
  for (int i = 1; i < 19; i++) directed.add(0, 1, slide_ids[i], price_of(1, a + 340 + i), 10 + i);
  for (int i = 0; i < 4; i++) directed.add(0, 1, slide_ids[19+i], price_of(1, a + spill[i]), 20 + i);
  flow_build_side(0, 0, 3, none);
  for (int i = 0; i < 8; i++) directed.add(1, 1, add_ids[i], price_of(1, b + 340 + i), 5 + i);
  flow_build_side(1, 0, 3, none);
  stop_build_plain(others, 3);
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "stash at 15 of 16 entries");

  stop_spill(0, 1);
  sc_clear(0);
  for (int i = 8; i < 11; i++) directed.add(1, 1, add_ids[i], price_of(1, b + 345 + i), 7);
  stop_own(2, 3);
  stop_own(3, 3);
  directed.add(0, 1, slide_ids[0], price_of(1, a + 340), 9);
  directed.add(0, 0, slide_ids[1], price_of(0, flow_anchor(0, 0) + 340), 8);
  stop_phase(test, "clear of the sliding book, then adds of book 1");
  $display("INFO %s: ERR_STASH_FULL %0d, stale books 0x%04h", test, sdw_model_err_count(ErrStashFull), model_stale_bits());
  if (sdw_model_err_count(ErrStashFull) != 0 || model_stale_bits() != 0)
    fail("an add found the stash full although the clear came first");

  stop_snapshots(test, focus, "after the clear");
  stop_end(test);
  stop_expect_slides(test, 4, 1);
endtask

// -----------------------------------------------------------------------------
// Slides against a price-changing modify stream
// -----------------------------------------------------------------------------
// Books 2 to 15 hold 34 ladder levels and 16 lone orders below the ladder,
// each moved between a + 600 + 2i and a + 601 + 2i by a modify in every slot
// that a slide trigger or its book does not use. Book 0 restores 4 levels and
// book 1 spills 4.
function automatic void stop_mover_side(int book, int side);
  longint offsets[$];
  longint none[$];
  for (int i = 0; i < 16; i++) offsets.push_back(600 + 2 * i);
  flow_build_side(book, side, 33, offsets);
  flow_build_side(book, 1 - side, 2, none);
endfunction

int stop_mover_turn[NumBooks];

function automatic void stop_movers(int books[$], int events, ref bit [BeatW-1:0] beats[$]);
  int book;
  int index;
  for (int n = 0; n < events; n++) begin
    book  = books[n % books.size()];
    index = stop_mover_turn[book] % 16;
    key_modify(book, book % 2, 100 + index,
               flow_anchor(book, book % 2) + 600 + 2 * index + 1 - (stop_mover_turn[book] / 16) % 2, 10 + n % 50);
    stop_mover_turn[book]++;
  end
  stop_take(beats);
endfunction

task automatic test_stop_port_share();
  string          test = "stop_port_share";
  int             focus[$] = '{0, 1};
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];

  stop_begin();
  check_stalls = 1'b0;
  stop_list(others, 2, 14);
  stop_restore_side(0, 1, 1'b0);
  stop_spill_side(1, 0, 1'b0, stop_no_levels);
  foreach (others[i]) begin
    stop_mover_side(others[i], others[i] % 2);
    stop_mover_turn[others[i]] = 0;
  end
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  for (int b = 0; b < 2; b++) begin
    string kind = "spill";
    if (b == 0) kind = "restore";
    if (b == 0) stop_restore(0, 1);
    else stop_spill(1, 0);
    stop_own(b, 4);
    stop_take(mine);
    stop_movers(others, 120, rest);
    stop_merge(mine, rest, 40, 4);
    mine.delete();
    rest.delete();
    stop_phase(test, $sformatf("4-level %s under price-changing modifies below the ladder", kind));
  end

  stop_snapshots(test, focus, "after both slides");
  stop_end(test);
  stop_expect_slides(test, 4, 2);
endtask

// -----------------------------------------------------------------------------
// Snapshot walks
// -----------------------------------------------------------------------------
// Background events that make two-beat records: size changes of orders
// behind the touch and adds 1 to 6 keys behind it
function automatic void stop_two_beat(int books[$], int events, ref bit [BeatW-1:0] beats[$]);
  bit [OrderIdW-1:0] ids[$];
  bit [OrderIdW-1:0] id;
  int                book;
  int                side;
  bit                found;
  longint            touch;
  for (int n = 0; n < events; n++) begin
    book  = books[draw(books.size())];
    side  = int'(draw(2));
    touch = flow_touch(book, side, found);
    ids.delete();
    foreach (tracked[entry])
      if (tracked[entry].book == book && tracked[entry].side == side && key_of(side, tracked[entry].price) != touch)
        ids.push_back(entry);
    if (ids.size() != 0 && draw(3) != 0) begin
      id = ids[draw(ids.size())];
      directed.modify(book, id, tracked[id].price, 1 + draw(60));
      tracked[id].qty = directed.beats[$][159:128];
    end else begin
      sc_add(book, side, flow_serial(book), price_of(side, touch + 1 + draw(6)), 1 + draw(20));
    end
  end
  stop_take(beats);
endfunction

task automatic test_stop_snapshot();
  string          test = "stop_snapshot";
  int             quiet[$] = '{0};
  int             sliding[$] = '{1};
  int             focus[$] = '{0, 1};
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];
  longint         deep[$];
  longint         walk_start;
  longint         walk_end;

  stop_begin();
  stop_list(others, 2, 14);
  for (int i = 0; i < 30; i++) deep.push_back(700 + 5 * i);
  flow_build_side(0, 0, 20, deep);
  flow_build_side(0, 1, 20, deep);
  stop_spill_side(1, 1, 1'b0, deep);
  stop_build_plain(others, 10);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  stop_two_beat(others, 300, rest);
  directed.beats = rest;
  rest.delete();
  stop_walk_now(quiet);
  stop_phase(test, "walk of book 0 under two-beat records of 14 books");
  if (sdw_consumer_equals_model(0) == 0) fail("the walk of book 0 under traffic differs from the model");

  stop_spill(1, 1);
  stop_own(1, 10);
  stop_take(mine);
  stop_two_beat(others, 200, rest);
  stop_merge(mine, rest, 10, 3);
  mine.delete();
  rest.delete();
  walk_start = cycle;
  stop_walk_now(sliding);
  walk_end = cycle;
  stop_phase(test, "walk of book 1 while it spills 4 levels");
  $display("INFO %s: walk of book 1 from cycle %0d to %0d, its spill from cycle %0d to %0d", test, walk_start, walk_end,
           stop_moved_accept, stop_moved_end);
  if (walk_start >= stop_moved_end || walk_end <= stop_moved_accept) fail("the walk of book 1 did not overlap its spill");
  if (sdw_consumer_equals_model(1) == 0) fail("the walk of book 1 across its slide differs from the model");

  stop_snapshots(test, focus, "quiet walks of both books");
  stop_end(test);
  stop_expect_slides(test, 4, 1);
endtask

// -----------------------------------------------------------------------------
// Event right behind a slide that moves nothing
// -----------------------------------------------------------------------------
// Better slides from a touch at a + 340 to a - 260 with no level in the
// leaving words, and worse slides from a lone touch at a + 340 to a + 700
// with nothing to restore. The next event of the book follows 1 or 2 slots
// behind and lies in the new window, in a word that left, or in a word that
// arrived.
task automatic test_stop_fast();
  string          test = "stop_fast";
  int             focus[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];
  bit [BeatW-1:0] stream[$];
  longint         none[$];
  longint         a;
  longint         behind;

  stop_begin();
  stop_list(focus, 0, 12);
  stop_list(others, 12, 4);
  for (int b = 0; b < 12; b++) begin
    a = flow_anchor(b, b % 2);
    if (b < 6) begin
      flow_build_side(b, b % 2, 12, none);
    end else begin
      key_add(b, b % 2, 0, a + 340, 100);
      for (int i = 1; i <= 12; i++) key_add(b, b % 2, i, a + 700 + i - 1, 10 + i);
    end
    flow_build_side(b, 1 - b % 2, 3, none);
  end
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  for (int b = 0; b < 12; b++) begin
    a = flow_anchor(b, b % 2);
    if (b < 6) begin
      stop_spill(b, b % 2);
      case (b % 3)
        0:       behind = a - 250;
        1:       behind = a + 3500;
        default: behind = a + 345;
      endcase
    end else begin
      stop_restore(b, b % 2);
      case (b % 3)
        0:       behind = a + 650;
        1:       behind = a + 4200;
        default: behind = a + 705;
      endcase
    end
    key_add(b, b % 2, 300, behind, 3);
    stop_own(b, 2);
    stop_take(mine);
    stop_background(others, 12, rest);
    stop_merge(mine, rest, 2, 1 + b % 2);
    stop_take(stream);
    mine.delete();
    rest.delete();
  end
  directed.beats = stream;
  stop_phase(test, "events 1 or 2 slots behind slides that move nothing");
  stop_snapshots(test, focus, "after the slides");
  stop_end(test);
  stop_expect_slides(test, 0, 12);
  if (stop_moving_total() != 0) fail("a slide of this test moved levels in the model");
endtask

// -----------------------------------------------------------------------------
// Executes ending in a worse slide
// -----------------------------------------------------------------------------
// Three lone touch levels at a + 340 to a + 342 are fully executed one slot
// apart, and the third leaves the touch at a + 700, which slides to a + 320
// and restores 4 levels. Four more executes near the new touch follow at the
// same rate. Books 0 to 3 hold 40 levels from a + 700, so their refills stay
// on keys that both anchors keep. Books 4 and 5 hold 29, so level 32 must come
// from the restored levels, and a refill that reaches them may wait for the
// slide. Their deficit is printed only.
task automatic test_stop_sweep();
  string          test = "stop_sweep";
  int             focus[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];
  longint         a;
  longint         restore[4] = '{4100, 4170, 4240, 4310};
  longint         none[$];

  stop_begin();
  stop_list(focus, 0, 6);
  stop_list(others, 6, 10);
  for (int b = 0; b < 6; b++) begin
    a = flow_anchor(b, b % 2);
    for (int i = 0; i < 3; i++) key_add(b, b % 2, i, a + 340 + i, 20 + i);
    for (int i = 0; i < (b < 4 ? 40 : 29); i++) key_add(b, b % 2, 10 + i, a + 700 + i, 30 + i);
    foreach (restore[i]) key_add(b, b % 2, 100 + i, a + restore[i], 5 + i);
    flow_build_side(b, 1 - b % 2, 3, none);
  end
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  for (int b = 0; b < 6; b++) begin
    string mode = "checked";
    if (b >= 4) mode = "printed only";
    fill_enable = b < 4;
    for (int kind = 0; kind < FillKinds; kind++) begin
      fill_max[kind]      = 0;
      fill_deficits[kind] = 0;
    end
    for (int i = 0; i < 3; i++) key_execute(b, b % 2, i, 0);
    for (int i = 0; i < 4; i++) key_execute(b, b % 2, 10 + i, i % 2 != 0 ? 0 : 7);
    stop_take(mine);
    stop_background(others, 16, rest);
    stop_merge(mine, rest, 4, 1);
    mine.delete();
    rest.delete();
    stop_phase(test, $sformatf("book %0d executes its touch at the full rate into a 4-level restore", b));
    $display("INFO %s: book %0d level-32 deficit after deletes and executes: %0d events, max %0d cycles (limit %0d, %s)",
             test, b, fill_deficits[FillRemove], fill_max[FillRemove], FillLimit, mode);
  end
  fill_enable = 1'b1;
  stop_snapshots(test, focus, "after the sweeps");
  stop_end(test);
  stop_expect_slides(test, 4, 6);
endtask

// -----------------------------------------------------------------------------
// Side emptied during its slide, reset during a slide
// -----------------------------------------------------------------------------
// Book 0 spills 4 ask levels and deletes every ask order right behind it.
// Book 1 restores 4 bid levels and deletes every bid order right behind it.
// Both sides are then built again 1,000 ticks away. Book 2 then spills 4
// levels and the block is reset 5 cycles after the trigger is accepted, with
// books 3 to 15 trading. The first cycle after the reset has an APB write and
// an offered beat, and the same slide then runs again from a fresh build.
task automatic test_stop_empty_reset();
  string          test = "stop_empty_reset";
  int             focus[$];
  int             others[$];
  bit [BeatW-1:0] mine[$];
  bit [BeatW-1:0] rest[$];
  longint         trigger_at;

  stop_begin();
  stop_list(focus, 0, 3);
  stop_list(others, 3, 13);
  stop_spill_side(0, 1, 1'b0, stop_no_levels);
  stop_restore_side(1, 0, 1'b0);
  stop_spill_side(2, 0, 1'b0, stop_no_levels);
  stop_build_plain(others, 3);
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");

  stop_spill(0, 1);
  stop_drain_side(0, 1);
  stop_restore(1, 0);
  stop_drain_side(1, 0);
  key_add(0, 1, 400, flow_anchor(0, 1) + 1340, 4);
  key_add(0, 0, 400, flow_anchor(0, 0) + 340, 4);
  key_add(1, 0, 400, flow_anchor(1, 0) - 660, 5);
  key_add(1, 1, 400, flow_anchor(1, 1) + 340, 5);
  stop_take(mine);
  stop_background(others, 30, rest);
  stop_merge(mine, rest, 4, 1);
  mine.delete();
  rest.delete();
  stop_phase(test, "sides emptied during their slides and built again");

  stop_spill(2, 0);
  stop_take(mine);
  stop_background(others, 40, rest);
  trigger_at = events_accepted + 4;
  stop_merge(mine, rest, 4, 1);
  mine.delete();
  rest.delete();
  last_progress_cycle = cycle;
  while (events_accepted <= trigger_at) @(posedge clk);
  repeat (5) @(posedge clk);
  $display("INFO %s: reset asserted 5 cycles after the trigger was accepted, %0d records in flight", test,
           scoreboard.outstanding());
  drive_enable = 1'b0;
  directed.beats.delete();
  assert_reset();
  sdw_model_reset();
  scoreboard.flush();
  tracked.delete();
  stop_spill_side(2, 0, 1'b0, stop_no_levels);
  stop_build_plain(others, 3);
  stop_spill(2, 0);
  stop_own(2, 4);
  start_traffic(SourceDirected, 0, 0, 0);
  release_reset(4);
  first_cycle_access();
  bring_up();
  stop_phase(test, "after the reset, the same spill again");

  stop_snapshots(test, focus, "after the reset");
  stop_end(test);
  stop_expect_slides(test, 4, 3);
endtask

// -----------------------------------------------------------------------------
// One-bank modify stream
// -----------------------------------------------------------------------------
// Books 0 to 7 hold 44 levels on even keys from a + 340 and 16 lone orders on
// even keys from a + 600, all in bank 0, so the moved orders stay below the
// ladder after the deletes. Seven of every eight slots move one of those
// orders between a + 600 + 4i and a + 602 + 4i, and the eighth deletes a
// ladder level, whose refill reads bank 0 as well.
task automatic test_stop_bank_modify();
  string test = "stop_bank_modify";
  int    books[$];
  int    book;
  int    index;
  int    removed[NumBooks];
  longint a;

  stop_begin();
  check_stalls = 1'b0;
  stop_list(books, 0, 8);
  foreach (books[i]) begin
    book = books[i];
    a    = flow_anchor(book, book % 2);
    for (int n = 0; n < 44; n++) key_add(book, book % 2, n, a + 340 + 2 * n, 10 + n);
    for (int n = 0; n < 16; n++) key_add(book, book % 2, 100 + n, a + 600 + 4 * n, 5 + n);
    key_add(book, 1 - book % 2, 0, flow_anchor(book, 1 - book % 2) + 340, 50);
    stop_mover_turn[book] = 0;
    removed[book]         = 0;
  end
  interleave_books();
  restart(SourceDirected, 0, 0, 0);
  stop_phase(test, "books built");
  for (int kind = 0; kind < FillKinds; kind++) begin
    fill_max[kind]      = 0;
    fill_deficits[kind] = 0;
  end

  for (int n = 0; n < 480; n++) begin
    book = n % 8 == 7 ? books[(n / 8) % 8] : books[n % 8];
    if (n % 8 == 7) begin
      removed[book]++;
      key_delete(book, book % 2, removed[book]);
    end else begin
      index = stop_mover_turn[book] % 16;
      a     = flow_anchor(book, book % 2);
      key_modify(book, book % 2, 100 + index, a + 600 + 4 * index + 2 - 2 * ((stop_mover_turn[book] / 16) % 2),
                 5 + n % 40);
      stop_mover_turn[book]++;
    end
  end
  stop_phase(test, "one-bank modifies at the full rate with a ladder delete every 8 slots");
  $display("INFO %s: level-32 deficit after deletes: %0d events, max %0d cycles (limit %0d, checked)", test,
           fill_deficits[FillRemove], fill_max[FillRemove], FillLimit);
  $display("INFO %s: level-32 deficit after price-changing modifies: %0d events, max %0d cycles (printed only)", test,
           fill_deficits[FillMove], fill_max[FillMove]);
  stop_snapshots(test, books, "after the stream");
  stop_end(test);
endtask
