// =============================================================================
// tests_hazard.svh : events of a book that meet its own slide
// =============================================================================

localparam int     HazardFiller     = 15;
localparam int     HazardStore      = 14;
localparam longint HazardTrigger    = -260;
localparam longint HazardSpillFirst = 3460;
localparam longint HazardNewLevel   = 3900;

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

// -----------------------------------------------------------------------------
// Phase process
// -----------------------------------------------------------------------------
// Every task call is inlined into the coroutine of the test process, so the
// phase checks and the closing snapshots run in a process of their own, as
// the APB accesses do, and a test step only hands over its request.
localparam int PhaseCheck  = 0;
localparam int PhaseFinish = 1;

bit    phase_pending = 1'b0;
int    phase_kind;
string phase_test;
string phase_name;

initial begin
  int books[$];
  forever begin
    wait (phase_pending);
    if (phase_kind == PhaseCheck) begin
      window_phase(phase_test, phase_name);
    end else begin
      flow_list(books, 0, NumBooks);
      flow_snapshots(books, phase_name);
      slide_test_end();
    end
    phase_pending = 1'b0;
  end
end

task automatic hazard_phase(string test, string phase, int kind = PhaseCheck);
  phase_test    = test;
  phase_name    = phase;
  phase_kind    = kind;
  phase_pending = 1'b1;
  wait (!phase_pending);
endtask

// Data-path tests check records, registers and snapshots. Events stopped by
// their own book's slide are printed apart, and every other record is held
// to the latency limit. The events behind a long slide can fill the wait
// buffer and hold off the input, so held-off cycles are counted, not failed.
task automatic hazard_begin(string test);
  longint none[$];
  flow_begin();
  check_stalls        = 1'b0;
  hazard_filler_count = 0;
  flow_build_side(HazardFiller, 0, 3, none);
  flow_build_side(HazardFiller, 1, 3, none);
  restart(SourceDirected, 0, 0, 0);
  hazard_phase(test, "filler book built");
endtask

task automatic hazard_end(string test);
  hazard_phase(test, "every book", PhaseFinish);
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
// Clear behind a stopped change
// -----------------------------------------------------------------------------
// The change comes 4 or 6 cycles behind the trigger, in a word the slide moves
// and below the ladder, so it waits for the slide. The clear follows 2, 4 or 6
// cycles after it and waits behind it, and the book is built again at once.
function automatic void clear_defer_round(int book, int side, int spacing, int gap, int variant);
  longint a = flow_anchor(book, side);

  hazard_build(book, side, 39, 20);
  hazard_trigger(book, side);
  hazard_filler(spacing);

  case (variant)
    0:       key_modify(book, side, 103, hazard_spill_key(book, side, 3), 55);
    1:       key_add(book, side, 201, hazard_spill_key(book, side, 5), 6);
    2:       key_delete(book, side, 107);
    3:       key_add(book, side, 202, a + HazardNewLevel, 8);
    default: key_execute(book, side, 109, 5);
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
        for (int variant = 0; variant < 5; variant++) begin
          clear_defer_round(round % 12, side, spacing, gap, variant);
          round++;
        end
    hazard_phase(test, $sformatf("%0d rounds, change %0d cycles behind the trigger", round, 2 * spacing + 2));
  end
  hazard_end(test);
  if (scoreboard.model_large_moves < round) fail("the triggers did not spill their levels");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Errors of changes that wait for a slide
// -----------------------------------------------------------------------------
// Wrap rounds add to, or resize an order of, a moved level that holds
// 0xFFFF_FF17 or more. Full-store rounds start with the overflow store holding
// 216 levels, so the 40-level spill fills it and the new level, which lies
// beyond the new window, finds no entry. The tail behind each error is dropped.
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
  hazard_phase(test, "adds that wrap a moved level");
  for (int book = 4; book < 8; book++) wrap_round(book, book % 2, 1 + (book - 4) / 2, 1'b1);
  hazard_phase(test, "modifies that wrap a moved level");
  $display("INFO %s: ERR_QTY_OVF %0d, stale 0x%04h", test, sdw_model_err_count(ErrQtyOvf), model_stale_bits());
  for (int book = 0; book < 8; book++) sc_clear(book);
  hazard_phase(test, "wrapped books cleared");

  hazard_fill_store(OvfEntries - 40);
  hazard_phase(test, "overflow store filled to 216 levels");
  for (int round = 0; round < 6; round++) begin
    full_round(8 + round % 6, round % 2, round / 2);
    hazard_phase(test, $sformatf("full-store round %0d", round));
    sc_clear(8 + round % 6);
  end
  hazard_phase(test, "full-store books cleared");
  $display("INFO %s: ERR_OVF_FULL %0d, stale 0x%04h", test, sdw_model_err_count(ErrOvfFull), model_stale_bits());
  if (sdw_model_err_count(ErrQtyOvf) < 8 || sdw_model_err_count(ErrOvfFull) < 6)
    fail("the stopped changes did not raise the intended errors");
  hazard_end(test);
endtask

// -----------------------------------------------------------------------------
// Waiting level pushed out of the ladder
// -----------------------------------------------------------------------------
// A spill of 90 levels keeps the first slide running for some 300 cycles. The
// add at a - 100 lies in [a - 640, a) and waits for it. In late rounds an add
// at a - 1,500 waits as well and starts a second slide once it applies, and
// 150 filler slots let the first slide end before 34 adds between a - 640 and
// the waiting price push that level out of the ladder. Early rounds add those
// levels at once, between the touch and the waiting price. The level is then
// changed below the ladder.
function automatic void held_drop_round(int book, int side, int variant, bit late);
  longint a = flow_anchor(book, side);
  longint waiting = a - 100;
  longint offsets[$];
  longint none[$];

  for (int i = 0; i < 90; i++) offsets.push_back(HazardSpillFirst + 7 * i);
  flow_build_side(book, side, 33, offsets);
  flow_build_side(book, 1 - side, 3, none);
  hazard_filler(4);

  hazard_trigger(book, side);
  key_add(book, side, 201, waiting, 7);
  if (late) begin
    key_add(book, side, 204, a - 1500, 9);
    hazard_filler(150);
  end
  for (int i = 0; i < LadderDepth; i++) key_add(book, side, 210 + i, (late ? a - 600 : a - 250) + i, 3);

  case (variant)
    0:       key_modify(book, side, 201, waiting, 19);
    1:       key_add(book, side, 202, waiting, 4);
    2:       key_delete(book, side, 201);
    default: key_modify(book, side, 201, a + HazardNewLevel, 9);
  endcase
  key_add(book, side, 203, waiting, 5);

  // Bring the level back to the top, so records show it
  for (int i = 0; i < LadderDepth; i++) key_delete(book, side, 210 + i);
  key_delete(book, side, 200);
  if (late) key_delete(book, side, 204);
endfunction

task automatic test_held_drop();
  string test = "held_drop";
  int    round = 0;

  hazard_begin(test);
  for (int late = 0; late < 2; late++)
    for (int side = 0; side < 2; side++)
      for (int variant = 0; variant < 4; variant++) begin
        held_drop_round(round % 14, side, variant, late != 0);
        hazard_phase(test, $sformatf("round %0d, side %0d, change %0d, second slide %0d", round, side, variant, late));
        sc_clear(round % 14);
        round++;
      end
  hazard_phase(test, "every round cleared");
  hazard_end(test);
  if (scoreboard.model_large_moves < round) fail("the triggers did not spill their levels");
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Two lost levels in one cycle
// -----------------------------------------------------------------------------
// The overflow store is full before every round, so each level that needs an
// entry is lost whatever the timing. Book x slides 4,968 ticks better and
// loses the 5 levels it moves out, so its next event carries ERR_OVF_FULL and
// the one after is dropped too. Book y slides 268 ticks better with nothing to
// spill and then creates a level at b + 3,982, beyond its new window, which
// is lost on its own record. Book y starts 0 to 40 cycles after book x, so the
// two losses meet in some round.
function automatic void double_loss_round(int x, int y, int offset);
  longint a = flow_anchor(x, 1);
  longint b = flow_anchor(y, 1);
  longint x_offsets[$] = '{1032, 2032};
  longint none[$];
  int     slot = 0;

  flow_build_side(x, 1, 0, x_offsets);
  key_add(x, 1, 1, a + 342, 10);
  key_add(x, 1, 2, a + 432, 10);
  flow_build_side(y, 1, 9, none);
  hazard_filler(8);

  while (slot < 3 || slot < offset + 2) begin
    if (slot == 0) key_add(x, 1, 200, a - 4968, 7);
    if (slot == 1) key_add(x, 1, 201, a + 382, 3);
    if (slot == 2) key_add(x, 1, 202, a - 968, 5);
    if (slot == offset) key_add(y, 1, 200, b - 268, 7);
    if (slot == offset + 1) key_add(y, 1, 201, b + 3982, 5);
    if (slot > 2 && slot != offset && slot != offset + 1) hazard_filler(1);
    slot++;
  end
endfunction

task automatic test_double_loss();
  string       test = "double_loss";
  int unsigned errors;
  int          x;
  int          y;

  hazard_begin(test);
  hazard_fill_store(OvfEntries);
  hazard_phase(test, "overflow store filled");
  for (int round = 0; round <= 20; round++) begin
    x      = 2 * (round % 7);
    y      = x + 1;
    errors = sdw_model_err_count(ErrOvfFull);
    double_loss_round(x, y, round);
    hazard_phase(test, $sformatf("round %0d, book %0d starts %0d cycles behind book %0d", round, y, 2 * round, x));
    $display("INFO %s: round %0d raised ERR_OVF_FULL %0d times in the model, stale 0x%04h", test, round,
             sdw_model_err_count(ErrOvfFull) - errors, model_stale_bits());
    if (sdw_model_err_count(ErrOvfFull) - errors != 2 || model_stale_bits() != (32'h3 << x))
      fail($sformatf("round %0d lost levels in %0d events of the model, 2 intended", round,
                     sdw_model_err_count(ErrOvfFull) - errors));
    sc_clear(x);
    sc_clear(y);
  end
  hazard_phase(test, "every round cleared");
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
    if (i % 2 != 0) key_execute(book, side, better ? i : 100 + i, 0);
    else key_delete(book, side, better ? i : 100 + i);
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
  hazard_phase(test, "ladders drained while their sides slide");
  for (int book = 8; book < 14; book++) refill_empty_round(book, book % 2, (book - 8) / 2);
  hazard_phase(test, "sides emptied during their slides, then refilled by adds");
  for (int kind = 0; kind < FillKinds; kind++)
    $display("INFO %s: %-22s %0d left a visible deficit, max %0d cycles to refill (figure %0d)", test,
             fill_kind_name(kind), fill_deficits[kind], fill_max[kind], FillLimit);
  hazard_end(test);
  if (scoreboard.model_slides < 14) fail($sformatf("only %0d model slides", scoreboard.model_slides));
  window_summary(test);
endtask

// -----------------------------------------------------------------------------
// Level created better than the old window during a slide
// -----------------------------------------------------------------------------
// E1 adds 4,968 ticks better than the anchor, so every word of the window
// leaves and the slide moves 5 levels. E2 adds behind the touch, and E3 adds
// between a - 1,168 and a - 68, 0 to 2 slots behind E2. Both wait for the
// slide, and E3's key, better than the old window, lies deeper than the new
// one. Deleting E1's order then makes E3's level the touch.
function automatic void defer_better_round(int book, longint offset, int spacing);
  longint a = flow_anchor(book, 1);
  longint x_offsets[$] = '{1032, 2032};

  flow_build_side(book, 1, 0, x_offsets);
  key_add(book, 1, 1, a + 342, 10);
  key_add(book, 1, 2, a + 432, 10);
  hazard_filler(100);

  key_add(book, 1, 200, a - 4968, 7);
  key_add(book, 1, 201, a + 382, 3);
  hazard_filler(spacing);
  key_add(book, 1, 202, a + offset, 5);
  hazard_filler(200);
  key_delete(book, 1, 200);
endfunction

task automatic test_defer_better();
  string  test = "defer_better";
  longint offsets[4] = '{-1168, -968, -568, -68};
  int     round = 0;

  hazard_begin(test);
  for (int spacing = 0; spacing < 3; spacing++)
    foreach (offsets[i]) begin
      defer_better_round(round, offsets[i], spacing);
      round++;
    end
  hazard_phase(test, "levels added better than the window during a slide");
  hazard_end(test);
  if (scoreboard.model_large_moves < round) fail("the triggers did not move their levels");
  window_summary(test);
endtask
