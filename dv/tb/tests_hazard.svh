// =============================================================================
// tests_hazard.svh : store hazards of events during a slide
// =============================================================================

localparam int     HazardFiller     = 15;
localparam int     HazardStore      = 14;
localparam longint HazardTrigger    = -260;
localparam longint HazardSpillFirst = 3460;
localparam longint HazardNewLevel   = 3900;
localparam int     HazardStoreFill  = 176;

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
// A side built by flow_build_side with spill levels at a + 3460 + 7i. The
// trigger add at a - 260 slides the anchor to a - 640, whose window ends at
// a + 3455, so every spill level is in a word that the slide hands to the
// overflow store.
function automatic void hazard_build(int book, int side, int ladder, int spill);
  longint offsets[$];
  longint none[$];
  for (int i = 0; i < spill; i++) offsets.push_back(HazardSpillFirst + 7 * i);
  flow_build_side(book, side, ladder, offsets);
  flow_build_side(book, 1 - side, 3, none);
endfunction

function automatic longint hazard_spill_key(int book, int side, int index);
  return flow_anchor(book, side) + HazardSpillFirst + 7 * index;
endfunction

function automatic void hazard_trigger(int book, int side);
  key_add(book, side, 200, flow_anchor(book, side) + HazardTrigger, 30);
endfunction

// Size changes of the filler book's bid touch, to space events of other books
// by whole slots
int hazard_filler_count = 0;

function automatic void hazard_filler(int slots);
  for (int i = 0; i < slots; i++) begin
    hazard_filler_count++;
    key_modify(HazardFiller, 0, 0, flow_anchor(HazardFiller, 0) + 340, 100 + hazard_filler_count % 50);
  end
endfunction

// Six events of a book at one event every 2 cycles, which a stale book drops
function automatic void hazard_tail(int book, int side);
  longint a = flow_anchor(book, side);
  key_add(book, side, 210, a + 345, 4);
  key_modify(book, side, 2, a + 342, 44);
  key_delete(book, side, 5);
  key_add(book, side, 211, a + 3600, 3);
  key_add(book, side, 212, a + 343, 6);
  key_add(book, 1 - side, 213, flow_anchor(book, 1 - side) + 341, 2);
endfunction

// Data-path tests check records, registers and snapshots. A record parked
// behind a deferred change has no latency bound, and the scoreboard cannot
// tell those records apart, so latency is printed but not checked.
task automatic hazard_begin(string test);
  longint none[$];
  flow_begin();
  check_stalls             = 1'b0;
  scoreboard.check_latency = 1'b0;
  hazard_filler_count      = 0;
  flow_build_side(HazardFiller, 0, 3, none);
  flow_build_side(HazardFiller, 1, 3, none);
  restart(SourceDirected, 0, 0, 0);
  window_phase(test, "filler book built");
endtask

task automatic hazard_end(string test);
  int books[$];
  flow_list(books, 0, NumBooks);
  flow_snapshots(books, "every book");
  slide_test_end();
  $display("INFO %s: %0d records, %0d differ from the model, max latency %0d cycles, %0d cycles with s_axis_tready low and a beat offered",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.max_latency, input_stalls);
  if (scoreboard.outstanding() != 0) fail($sformatf("%0d records never came", scoreboard.outstanding()));
endtask

// Levels of a book beyond its ask window, which stay in the overflow store
function automatic void hazard_fill_store(int levels);
  longint offsets[$];
  for (int i = 0; i < levels; i++) offsets.push_back(4500 + 3 * i);
  flow_build_side(HazardStore, 1, 3, offsets);
endfunction

// -----------------------------------------------------------------------------
// Clear behind a deferred change
// -----------------------------------------------------------------------------
// The change lands 4 or 6 cycles behind the trigger, once the slide is with
// the move engine, in a word the slide moves and below the ladder. The clear
// follows 2, 4 or 6 cycles after it, and the book is built again at once.
function automatic void clear_defer_round(int book, int side, int spacing, int gap, int variant);
  longint a = flow_anchor(book, side);

  hazard_build(book, side, 39, 20);
  hazard_trigger(book, side);
  hazard_filler(spacing);

  case (variant)
    0:       key_modify(book, side, 103, hazard_spill_key(book, side, 3), 55);
    1:       key_add(book, side, 201, hazard_spill_key(book, side, 5), 6);
    2:       key_delete(book, side, 107);
    default: key_add(book, side, 202, a + HazardNewLevel, 8);
  endcase

  hazard_filler(gap);
  sc_clear(book);
  key_add(book, side, 300, a + 340, 5);
  key_add(book, side, 301, hazard_spill_key(book, side, 3), 6);
endfunction

task automatic test_clear_behind_defer();
  string test = "clear_behind_defer";
  int    round = 0;

  hazard_begin(test);
  for (int spacing = 1; spacing <= 2; spacing++) begin
    for (int side = 0; side < 2; side++)
      for (int gap = 0; gap < 3; gap++)
        for (int variant = 0; variant < 4; variant++) begin
          clear_defer_round(round % 12, side, spacing, gap, variant);
          round++;
        end
    window_phase(test, $sformatf("%0d rounds, change %0d cycles behind the trigger", round, 2 * spacing + 2));
  end
  hazard_end(test);
  if (scoreboard.model_large_moves < round) fail("the triggers did not spill their levels");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Errors found when a deferred change is applied
// -----------------------------------------------------------------------------
// Wrap rounds add to, or resize an order of, a moved level that holds
// 0xFFFF_FF17 or more. Full-store rounds start with the overflow store holding
// 216 levels, so the 40-level spill fills it and the new level finds no entry.
function automatic void wrap_round(int book, int side, int spacing, bit by_modify);
  longint key = hazard_spill_key(book, side, 3);

  hazard_build(book, side, 39, 20);
  key_add(book, side, 150, key, 32'hFFFF_FF00);
  if (by_modify) key_add(book, side, 151, key, 16);
  hazard_trigger(book, side);
  hazard_filler(spacing);
  if (by_modify) key_modify(book, side, 151, key, 32'h400);
  else key_add(book, side, 201, key, 32'h400);
  hazard_tail(book, side);
endfunction

function automatic void full_round(int book, int side, int spacing);
  hazard_build(book, side, 39, 40);
  hazard_trigger(book, side);
  hazard_filler(spacing);
  key_add(book, side, 202, flow_anchor(book, side) + HazardNewLevel, 8);
  hazard_tail(book, side);
endfunction

task automatic test_defer_errors();
  string test = "defer_errors";

  hazard_begin(test);
  for (int book = 0; book < 4; book++) wrap_round(book, book % 2, 1 + book / 2, 1'b0);
  window_phase(test, "adds that wrap a moved level");
  for (int book = 4; book < 8; book++) wrap_round(book, book % 2, 1 + (book - 4) / 2, 1'b1);
  window_phase(test, "modifies that wrap a moved level");
  $display("INFO %s: ERR_QTY_OVF %0d, stale 0x%04h", test, sdw_model_err_count(ErrQtyOvf), model_stale_bits());
  for (int book = 0; book < 8; book++) sc_clear(book);
  window_phase(test, "wrapped books cleared");

  hazard_fill_store(OvfEntries - 40);
  window_phase(test, "overflow store filled to 216 levels");
  for (int round = 0; round < 6; round++) begin
    full_round(8 + round % 6, round % 2, round / 2);
    window_phase(test, $sformatf("full-store round %0d", round));
    sc_clear(8 + round % 6);
  end
  window_phase(test, "full-store books cleared");
  $display("INFO %s: ERR_OVF_FULL %0d, stale 0x%04h", test, sdw_model_err_count(ErrOvfFull), model_stale_bits());
  if (sdw_model_err_count(ErrQtyOvf) < 8 || sdw_model_err_count(ErrOvfFull) < 6)
    fail("the deferred changes did not raise the intended errors");
  hazard_end(test);
endtask

// -----------------------------------------------------------------------------
// Held level pushed out of the ladder
// -----------------------------------------------------------------------------
// The add at a - 100 is better than the window under the old anchor and is
// held. Adds at 34 keys between the touch and it push it out of the ladder,
// then the level is changed again. The held-write buffer admits about ten
// entries before every book is blocked, so some of these events may start
// only after the slide.
function automatic void held_drop_round(int book, int side, int variant);
  longint a = flow_anchor(book, side);
  longint held = a - 100;

  hazard_build(book, side, 33, 60);
  hazard_trigger(book, side);
  key_add(book, side, 201, held, 7);
  for (int i = 0; i < LadderDepth; i++) key_add(book, side, 210 + i, a - 250 + i, 3);

  case (variant)
    0:       key_modify(book, side, 201, held, 19);
    1:       key_add(book, side, 202, held, 4);
    2:       key_delete(book, side, 201);
    default: key_modify(book, side, 201, a + HazardNewLevel, 9);
  endcase
  key_add(book, side, 203, held, 5);

  // Bring the level back to the top, so records show it
  for (int i = 0; i < LadderDepth; i++) key_delete(book, side, 210 + i);
  key_delete(book, side, 200);
endfunction

task automatic test_held_drop();
  string test = "held_drop";
  hazard_begin(test);
  for (int book = 0; book < 8; book++) held_drop_round(book, book % 2, book / 2);
  window_phase(test, "held levels pushed out of the ladder and changed");
  hazard_end(test);
  if (scoreboard.model_large_moves < 8) fail("the triggers did not spill their levels");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Two lost levels in one cycle
// -----------------------------------------------------------------------------
// The overflow store holds 176 levels of book 14. Book x spills n levels and
// book y 80 - n, which fills it. Book x then creates a level in a moved word
// (deferred, lost) while book y holds a new touch at a - 300 and slides 5,000
// ticks better, so the held level ends beyond the window with no entry left.
// The spill sizes shift the apply of the deferred change against the insert
// of the held level from round to round.
function automatic void double_loss_round(int x, int y, int spill_x, int lead);
  longint a_x = flow_anchor(x, 1);
  longint a_y = flow_anchor(y, 1);

  hazard_build(x, 1, 39, spill_x);
  hazard_build(y, 1, 33, 80 - spill_x);
  hazard_filler(4);

  hazard_trigger(x, 1);
  hazard_filler(lead);
  hazard_trigger(y, 1);
  key_add(x, 1, 202, a_x + HazardNewLevel, 8);
  key_add(y, 1, 201, a_y - 300, 7);
  key_add(y, 1, 202, a_y - 5000, 9);
endfunction

task automatic test_double_loss();
  string       test = "double_loss";
  int unsigned errors;

  hazard_begin(test);
  hazard_fill_store(HazardStoreFill);
  window_phase(test, "overflow store filled to 176 levels");
  for (int round = 0; round < 6; round++) begin
    errors = sdw_model_err_count(ErrOvfFull);
    double_loss_round(2 * round, 2 * round + 1, 8 + 4 * round, round % 2);
    window_phase(test, $sformatf("round %0d, book %0d spills %0d levels", round, 2 * round, 8 + 4 * round));
    $display("INFO %s: round %0d raised ERR_OVF_FULL %0d times in the model, stale 0x%04h", test, round,
             sdw_model_err_count(ErrOvfFull) - errors, model_stale_bits());
    if (sdw_model_err_count(ErrOvfFull) - errors != 2)
      fail($sformatf("round %0d lost levels in %0d events of the model, 2 intended", round,
                     sdw_model_err_count(ErrOvfFull) - errors));
    sc_clear(2 * round);
    sc_clear(2 * round + 1);
  end
  window_phase(test, "every round cleared");
  hazard_end(test);
endtask

// -----------------------------------------------------------------------------
// Refills of a sliding side
// -----------------------------------------------------------------------------
// Drain rounds delete and execute ladder levels at the full rate right behind
// a slide, with 25 levels below the ladder to refill from. Odd books slide
// better and spill 30 levels, even books slide worse by deleting the touch
// and restore 20. Empty rounds delete every level of a side during its
// better slide and then add new levels 1,000 ticks deeper.
function automatic void refill_drain_round(int book, int side);
  longint a = flow_anchor(book, side);
  longint offsets[$];
  longint none[$];
  bit     better = book % 2 != 0;
  int     first = better ? 0 : 1;

  if (better) begin
    for (int i = 0; i < 25; i++) offsets.push_back(600 + 4 * i);
    for (int i = 0; i < 30; i++) offsets.push_back(HazardSpillFirst + 7 * i);
    flow_build_side(book, side, 39, offsets);
  end else begin
    for (int i = 0; i < 59; i++) offsets.push_back(700 + i);
    for (int i = 0; i < 20; i++) offsets.push_back(4100 + 10 * i);
    flow_build_side(book, side, 0, offsets);
  end
  flow_build_side(book, 1 - side, 3, none);
  hazard_filler(4);

  if (better) hazard_trigger(book, side);
  else key_delete(book, side, 0);
  for (int i = 0; i < 20; i++) begin
    if (i % 2 != 0) key_execute(book, side, better ? first + i : 100 + i, 0);
    else key_delete(book, side, better ? first + i : 100 + i);
  end
endfunction

function automatic void refill_empty_round(int book, int side, int gap);
  longint a = flow_anchor(book, side);

  hazard_build(book, side, 5, 20);
  hazard_filler(4);
  hazard_trigger(book, side);
  for (int i = 0; i <= 5; i++) key_delete(book, side, i);
  for (int i = 0; i < 20; i++) key_delete(book, side, 100 + i);
  key_delete(book, side, 200);
  hazard_filler(gap);
  key_add(book, side, 300, a + 1000, 5);
  key_add(book, side, 301, a + 1001, 6);
  key_add(book, side, 302, a + 1200, 7);
  key_delete(book, side, 300);
endfunction

task automatic test_slide_refill();
  string test = "slide_refill";

  hazard_begin(test);
  for (int book = 0; book < 8; book++) refill_drain_round(book, book / 2 % 2);
  window_phase(test, "ladders drained while their sides slide");
  for (int book = 8; book < 14; book++) refill_empty_round(book, book % 2, (book - 8) / 2);
  window_phase(test, "sides emptied during their slides, then refilled by adds");
  for (int kind = 0; kind < FillKinds; kind++)
    $display("INFO %s: %-22s %0d left a visible deficit, max %0d cycles to refill (figure %0d)", test,
             fill_kind_name(kind), fill_deficits[kind], fill_max[kind], FillLimit);
  hazard_end(test);
  if (scoreboard.model_slides < 14) fail($sformatf("only %0d model slides", scoreboard.model_slides));
  window_summary(test);
endtask
