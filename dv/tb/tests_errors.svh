// =============================================================================
// tests_errors.svh : stale drops, high water and hold-back ordering
// =============================================================================

// -----------------------------------------------------------------------------
// Spaced input
// -----------------------------------------------------------------------------
// Each beat carries the idle cycles wanted between the acceptance of the beat
// before it and its own offer. A beat with 0 is queued at once, so it follows
// the one before back to back.
typedef struct {
  bit [BeatW-1:0] beat;
  int             idle;
} spaced_beat_t;

spaced_beat_t spaced[$];

function automatic void spaced_take(int idle);
  while (directed.beats.size() != 0) spaced.push_back('{directed.beats.pop_front(), idle});
endfunction

// Returns in the cycle the last beat is accepted
task automatic spaced_play();
  spaced_beat_t item;
  longint       base = events_accepted;
  int           sent = 0;
  pace = PaceBurst;
  while (spaced.size() != 0) begin
    item = spaced.pop_front();
    if (sent > 0 && item.idle > 0) begin
      wait (events_accepted >= base + sent);
      repeat (item.idle - 1) @(posedge clk);
      @(negedge clk);
    end
    directed.beats.push_back(item.beat);
    sent++;
  end
  wait (events_accepted >= base + sent);
  pace = PaceFixed;
endtask

// -----------------------------------------------------------------------------
// Rounds with their own register check
// -----------------------------------------------------------------------------
// Sticky bits and counters are cleared at the end of each round, in the block
// and in the model, so every round's registers are checked on their own.
longint round_mismatches;
int     round_failures;

function automatic void round_start();
  round_mismatches = scoreboard.mismatches;
  round_failures   = scoreboard.failures;
endfunction

task automatic round_end(string test, string name);
  hazard_phase(test, name);
  $display("ROUND %s: %s: %0d record mismatches, %0d failures", test, name,
           scoreboard.mismatches - round_mismatches, scoreboard.failures - round_failures);
endtask

task automatic round_reset();
  apb_write(RegErrStatus, 32'h0000_0FFE);
  sdw_model_err_clear(32'h0000_0FFE);
  apb_write(RegCounterClear, 32'h1);
  sdw_model_counter_clear();
endtask

// -----------------------------------------------------------------------------
// Latency of chosen books
// -----------------------------------------------------------------------------
// Records of the books in the mask are held to the latency limit, while a
// book that may be held back is left out
bit [NumBooks-1:0] watch_mask = '0;
longint            watch_accept[NumBooks][$];
int unsigned       watch_seq[NumBooks][$];
bit                watch_in_record = 1'b0;
int                watch_max[NumBooks];
longint            watch_late = 0;

always @(posedge clk) begin
  int     book;
  int     latency;
  longint accepted;
  int     seq_number;
  if (!rst_n) begin
    for (int b = 0; b < NumBooks; b++) begin
      watch_accept[b].delete();
      watch_seq[b].delete();
    end
    watch_in_record = 1'b0;
  end else begin
    if (s_axis_tvalid && s_axis_tready && watch_mask[s_axis_tdata[11:8]]) begin
      watch_accept[s_axis_tdata[11:8]].push_back(cycle);
      watch_seq[s_axis_tdata[11:8]].push_back(s_axis_tdata[191:160]);
    end
    if (m_axis_tvalid && m_axis_tready) begin
      book = int'(m_axis_tdata[10:7]);
      if (!watch_in_record && m_axis_tdata[2:0] == RecTop && watch_accept[book].size() != 0) begin
        accepted   = watch_accept[book].pop_front();
        seq_number = int'(watch_seq[book].pop_front());
        latency    = int'(cycle - accepted);
        if (latency > watch_max[book]) watch_max[book] = latency;
        if (latency > LatencyLimit) begin
          watch_late++;
          fail_figure($sformatf("book=%0d seq=%0d accepted at cycle %0d, record after %0d cycles (limit %0d)",
                                book, seq_number, accepted, latency, LatencyLimit));
        end
      end
      watch_in_record = !m_axis_tlast;
    end
  end
end

// -----------------------------------------------------------------------------
// Stale book behind an error
// -----------------------------------------------------------------------------
localparam int ErrorKinds = 5;

function automatic int error_kind_bit(int kind);
  case (kind)
    0:       return ErrDupAdd;
    1:       return ErrUnknown;
    2:       return ErrZeroQty;
    3:       return ErrOverExec;
    default: return ErrQtyOvf;
  endcase
endfunction

// Clear, one order and the error, at one event every 2 cycles
function automatic void stale_error_round(int book, int kind, int serial);
  int p = base_price(book);
  directed.clear(book);
  if (kind == 4) directed.add(book, 1, order_id(book, serial), p, 32'hFFFF_FFF0);
  else directed.add(book, 1, order_id(book, serial), p, 10);
  case (kind)
    0:       directed.add(book, 1, order_id(book, serial), p, 1);
    1:       directed.delete_order(book, order_id(book, serial + 1));
    2:       directed.add(book, 1, order_id(book, serial + 1), p + 1, 0);
    3:       directed.execute(book, order_id(book, serial), 15);
    default: directed.add(book, 1, order_id(book, serial + 1), p, 32'h20);
  endcase
  spaced_take(1);
endfunction

// An undefined type or a sequence gap
function automatic void stale_follower(int book, int gap, bit undefined, int idle, int serial);
  if (undefined) begin
    directed.push(gap % 3 == 0 ? 0 : 5 + gap % 3, book, gap % 2, order_id(book, serial + 2), 7, 7);
  end else begin
    directed.skip_sequence(book, 3);
    directed.add(book, 0, order_id(book, serial + 2), base_price(book) - 5, 4);
  end
  spaced_take(idle);
endfunction

task automatic test_stale_behind_error();
  string       test = "stale_behind_error";
  int          book;
  int          bit_index;
  int unsigned errors_before[NumErrors];
  int          serial = 100;

  // Book 3 from reset, then book 4 with a gap as its third event
  round_start();
  directed.next_seq[3] = 1000;
  directed.next_seq[4] = 1000;
  directed.add(3, 0, order_id(3, 1), 100, 10);
  directed.add(3, 0, order_id(3, 1), 100, 1);
  directed.push(0, 3, 0, '0, 0, 0);
  directed.add(4, 0, order_id(4, 1), 100, 10);
  directed.add(4, 0, order_id(4, 1), 100, 1);
  directed.skip_sequence(4, 7);
  directed.add(4, 0, order_id(4, 2), 100, 5);
  restart(SourceDirected, 0, 0, 0);
  round_end(test, "type 0 behind ERR_DUP_ADD in book 3, sequence gap behind it in book 4");
  if (sdw_model_err_count(ErrDupAdd) != 2 || sdw_model_err_count(ErrType) != 0 ||
      sdw_model_err_count(ErrSeqGap) != 0 || model_stale_bits() != 32'h18)
    fail("the model did not drop the third events of books 3 and 4 as stale");
  round_reset();

  // Every error that makes its book stale, 0 to 4 idle cycles ahead of the
  // next event of the book
  for (int kind = 0; kind < ErrorKinds; kind++) begin
    book      = 5 + kind;
    bit_index = error_kind_bit(kind);
    for (int idle = 0; idle <= 4; idle++) begin
      for (int undefined = 1; undefined >= 0; undefined--) begin
        for (int n = 1; n < NumErrors; n++) errors_before[n] = sdw_model_err_count(n);
        round_start();
        check_stalls = idle != 0;
        stale_error_round(book, kind, serial);
        stale_follower(book, idle, undefined != 0, idle, serial);
        spaced_play();
        for (int n = 1; n < NumErrors; n++)
          if (sdw_model_err_count(n) - errors_before[n] != (n == bit_index ? 1 : 0))
            fail($sformatf("model raised error bit %0d %0d times in the round of bit %0d", n,
                           sdw_model_err_count(n) - errors_before[n], bit_index));
        if (sdw_model_stale(book) == 0) fail($sformatf("model left book %0d valid after error bit %0d", book, bit_index));
        round_end(test, $sformatf("error bit %0d in book %0d, %0d idle cycles, then %s", bit_index, book, idle,
                                  undefined != 0 ? "an undefined type" : "a sequence gap"));
        round_reset();
        serial += 10;
      end
    end
  end
  check_stalls = 1'b1;
  $display("INFO %s: %0d records, %0d differ from the model, max latency %0d cycles, %0d cycles with s_axis_tready low and a beat offered",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.max_latency, input_stalls);
endtask

// -----------------------------------------------------------------------------
// Modify whose level wraps or finds the overflow store full
// -----------------------------------------------------------------------------
function automatic void wrap_build(int book);
  directed.clear(book);
  for (int i = 0; i < 40; i++) directed.add(book, 1, order_id(book, 100 + i), 10_000 + 10 * i, 5);
  directed.add(book, 1, order_id(book, 2), 20_000, 32'hFFFF_FFF0);
  directed.add(book, 1, order_id(book, 3), 20_100, 100);
endfunction

// A touch at 10,000, order 3 inside the window and 256 levels past it
function automatic void full_build(int book);
  directed.clear(book);
  directed.add(book, 1, order_id(book, 1), 10_000, 5);
  directed.add(book, 1, order_id(book, 3), 10_100, 100);
  for (int i = 0; i < OvfEntries; i++) directed.add(book, 1, order_id(book, 1000 + i), 15_000 + 3 * i, 2);
endfunction

task automatic test_modify_wrap_next();
  string       test = "modify_wrap_next";
  int unsigned errors_before;
  int          error_bit;

  slide_test_begin();
  for (int variant = 0; variant < 2; variant++) begin
    error_bit = variant == 0 ? ErrQtyOvf : ErrOvfFull;
    for (int idle = 0; idle <= 3; idle++) begin
      if (variant == 0) wrap_build(0);
      else full_build(0);
      if (variant == 0 && idle == 0) restart(SourceDirected, 0, 0, 0);
      hazard_phase(test, $sformatf("book 0 built for %s", variant == 0 ? "a wrap" : "a full store"));
      if (variant == 1 && sdw_model_ovf_occupancy() != OvfEntries)
        fail($sformatf("overflow store holds %0d levels, not full", sdw_model_ovf_occupancy()));

      errors_before = sdw_model_err_count(error_bit);
      round_start();
      check_stalls = idle != 0;
      directed.modify(0, order_id(0, 3), 20_000, 100);
      spaced_take(1);
      directed.add(0, 1, order_id(0, 5), 10_001, 1);
      spaced_take(idle);
      spaced_play();
      if (sdw_model_err_count(error_bit) - errors_before != 1 || sdw_model_stale(0) == 0)
        fail($sformatf("the model did not raise error bit %0d once and make book 0 stale", error_bit));
      round_end(test, $sformatf("modify of order 3 raised error bit %0d, add %0d idle cycles behind", error_bit,
                                idle));
      round_reset();
      check_stalls = 1'b1;
    end
  end
  directed.clear(0);
  hazard_phase(test, "book 0 cleared");
  slide_test_end();
endtask

// -----------------------------------------------------------------------------
// Next event behind a modify past the window
// -----------------------------------------------------------------------------
// Book 3 holds 40 asks from 10,000 and 8 lone asks from 20,000, past its
// window end at 13,759 and below its ladder. Each modify moves a lone ask up
// by 7 ticks, so both of its levels stay there. Books 4 to 7 take every start
// slot between the events of book 3.
localparam int DeepModifyNextBook  = 3;
localparam int DeepModifyNextLone  = 8;
localparam int DeepModifyNextKinds = 6;

int     deep_modify_next_price[DeepModifyNextLone];
int     deep_modify_next_fills;
int     deep_modify_next_moves;
int     deep_modify_next_lowest;
longint deep_modify_next_bound;
longint deep_modify_next_slides;
bit     deep_modify_next_watch = 1'b0;
int     deep_modify_next_beats;
longint deep_modify_next_first;
longint deep_modify_next_last;

// Acceptance cycles of the stream under test
always @(posedge clk) begin
  if (deep_modify_next_watch && rst_n && s_axis_tvalid && s_axis_tready) begin
    if (deep_modify_next_beats == 0) deep_modify_next_first = cycle;
    deep_modify_next_last = cycle;
    deep_modify_next_beats++;
  end
end

// Book 3 is empty here, after reset or the clear that ends a stream. A clear
// is left out because the 16th clear within a scrubber pass would wait.
function automatic void deep_modify_next_build();
  int book = DeepModifyNextBook;
  for (int i = 0; i < 40; i++) directed.add(book, 1, order_id(book, 100 + i), 10_000 + 10 * i, 5);
  for (int i = 0; i < DeepModifyNextLone; i++) begin
    deep_modify_next_price[i] = 20_000 + 100 * i;
    directed.add(book, 1, order_id(book, 200 + i), deep_modify_next_price[i], 5);
  end
endfunction

// Adds of books 4 to 7 in turn, one slot each
function automatic void deep_modify_next_fill(int slots);
  int book;
  for (int i = 0; i < slots; i++) begin
    book = 4 + deep_modify_next_fills % 4;
    directed.add(book, 0, order_id(book, 1000 + deep_modify_next_fills), 5_000, 1);
    deep_modify_next_fills++;
  end
endfunction

function automatic void deep_modify_next_modify(int order, int old_price, int new_price, int unsigned qty);
  if (old_price < deep_modify_next_lowest) deep_modify_next_lowest = old_price;
  if (new_price < deep_modify_next_lowest) deep_modify_next_lowest = new_price;
  deep_modify_next_moves++;
  directed.modify(DeepModifyNextBook, order_id(DeepModifyNextBook, order), new_price, qty);
endfunction

function automatic void deep_modify_next_move(int lone);
  deep_modify_next_price[lone] += 7;
  deep_modify_next_modify(200 + lone, deep_modify_next_price[lone] - 7, deep_modify_next_price[lone], 5);
endfunction

// A spare ask at 10,003, a modify past the window, gap slots of other books,
// then the next event of book 3: an add in the window, a delete, an execute,
// a modify in the window, a modify past the window or a clear
function automatic void deep_modify_next_round(int kind, int gap, int round);
  int                book  = DeepModifyNextBook;
  int                spare = 10_000 + 2 * round;
  bit [OrderIdW-1:0] id    = order_id(book, spare);
  directed.add(book, 1, id, 10_003, 4);
  deep_modify_next_fill(1);
  deep_modify_next_move(round % DeepModifyNextLone);
  deep_modify_next_fill(gap);
  case (kind)
    0:       directed.add(book, 1, order_id(book, spare + 1), 10_001, 1);
    1:       directed.delete_order(book, id);
    2:       directed.execute(book, id, 1);
    3:       directed.modify(book, id, 10_006, 3);
    4:       deep_modify_next_move((round + 1) % DeepModifyNextLone);
    default: directed.clear(book);
  endcase
  deep_modify_next_fill(4);
endfunction

// Window end and ladder bottom of book 3 before the stream is queued
function automatic void deep_modify_next_open();
  longint      anchor;
  int          price;
  int unsigned qty;
  int unsigned count;
  round_start();
  if (sdw_model_anchor(DeepModifyNextBook, 1, anchor) == 0) fail("book 3 has no ask anchor in the model");
  sdw_model_level(DeepModifyNextBook, 1, LadderDepth - 1, price, qty, count);
  deep_modify_next_bound = anchor + WindowKeys - 1;
  if (price > deep_modify_next_bound) deep_modify_next_bound = price;
  deep_modify_next_slides = scoreboard.model_slides;
  deep_modify_next_moves  = 0;
  deep_modify_next_lowest = 32'h7FFF_FFFF;
  deep_modify_next_beats  = 0;
  deep_modify_next_watch  = 1'b1;
endfunction

// Reach of the stream, then the error the model raised for it
task automatic deep_modify_next_close(string test, string name, int error_bit);
  int queued = directed.beats.size();
  round_end(test, name);
  deep_modify_next_watch = 1'b0;
  if (deep_modify_next_beats != queued || deep_modify_next_last - deep_modify_next_first != 2 * (queued - 1))
    fail($sformatf("%s: %0d of %0d beats accepted over %0d cycles, not one every 2 cycles", name,
                   deep_modify_next_beats, queued, deep_modify_next_last - deep_modify_next_first));
  if (deep_modify_next_moves == 0 || deep_modify_next_lowest <= deep_modify_next_bound)
    fail($sformatf("%s: a modify level at %0d lies within the window or the ladder, which end at %0d", name,
                   deep_modify_next_lowest, deep_modify_next_bound));
  if (scoreboard.model_slides != deep_modify_next_slides)
    fail($sformatf("%s: the model slid %0d times, never intended", name,
                   scoreboard.model_slides - deep_modify_next_slides));
  if (error_bit == 0 && (sdw_model_err_status() != 0 || model_stale_bits() != 0))
    fail($sformatf("%s: the model shows ERR_STATUS 0x%03h and stale books 0x%04h, none intended", name,
                   sdw_model_err_status(), model_stale_bits()));
  if (error_bit != 0 && (sdw_model_err_status() != 32'h1 << error_bit || sdw_model_err_count(error_bit) != 1 ||
                         model_stale_bits() != 32'h1 << DeepModifyNextBook))
    fail($sformatf("%s: the model shows ERR_STATUS 0x%03h and stale books 0x%04h, not error bit %0d in book 3", name,
                   sdw_model_err_status(), model_stale_bits(), error_bit));
endtask

task automatic test_deep_modify_next();
  string test  = "deep_modify_next";
  int    book  = DeepModifyNextBook;
  int    round = 0;
  int    error_bit;

  slide_test_begin();
  deep_modify_next_fills = 0;
  for (int b = 4; b < 8; b++) directed.add(b, 0, order_id(b, 1), 5_000, 5);
  deep_modify_next_build();
  restart(SourceDirected, 0, 0, 0);
  hazard_phase(test, "book 3 with 8 lone asks past its window, books 4 to 7 with one bid");
  if (sdw_model_ovf_levels(book, 1) != DeepModifyNextLone)
    fail($sformatf("book 3 holds %0d overflow asks, %0d intended", sdw_model_ovf_levels(book, 1), DeepModifyNextLone));

  // Modify, add of book 3, one add each of books 4 to 7
  deep_modify_next_open();
  for (int i = 0; i < 2 * DeepModifyNextLone; i++) begin
    deep_modify_next_move(i % DeepModifyNextLone);
    directed.add(book, 1, order_id(book, 5_000 + i), 10_001, 1);
    deep_modify_next_fill(4);
  end
  deep_modify_next_close(test, "16 modifies past the window, each with an add of book 3 in the next slot", 0);

  // Every kind of next event, 0 to 3 slots behind
  for (int gap = 0; gap <= 3; gap++) begin
    deep_modify_next_open();
    for (int kind = 0; kind < DeepModifyNextKinds; kind++) begin
      deep_modify_next_round(kind, gap, round);
      round++;
    end
    deep_modify_next_close(test, $sformatf("every kind of next event of book 3, %0d slots behind", gap), 0);
    deep_modify_next_build();
    hazard_phase(test, "book 3 built again");
  end

  // The second change wraps, or finds the store full while the old level stays
  for (int variant = 0; variant < 2; variant++) begin
    error_bit = variant == 0 ? ErrQtyOvf : ErrOvfFull;
    for (int gap = 0; gap <= 3; gap++) begin
      if (variant == 0) begin
        wrap_build(book);
      end else begin
        full_build(book);
        directed.add(book, 1, order_id(book, 4), 15_600, 2);
      end
      hazard_phase(test, $sformatf("book 3 built for %s", variant == 0 ? "a wrap" : "a full store"));
      if (variant == 1 && sdw_model_ovf_occupancy() != OvfEntries)
        fail($sformatf("overflow store holds %0d levels, not full", sdw_model_ovf_occupancy()));

      deep_modify_next_open();
      deep_modify_next_fill(1);
      if (variant == 0) deep_modify_next_modify(3, 20_100, 20_000, 100);
      else deep_modify_next_modify(4, 15_600, 20_000, 100);
      deep_modify_next_fill(gap);
      directed.add(book, 1, order_id(book, 5), 10_001, 1);
      deep_modify_next_fill(4);
      deep_modify_next_close(test, $sformatf("modify past the window raised error bit %0d, add %0d slots behind",
                                             error_bit, gap), error_bit);
      round_reset();
    end
  end

  // In a full store the second change takes the entry that the first frees,
  // moving the lone order at 15,600 to 20,000 and back
  full_build(book);
  hazard_phase(test, "book 3 built for a full store");
  if (sdw_model_ovf_occupancy() != OvfEntries)
    fail($sformatf("overflow store holds %0d levels, not full", sdw_model_ovf_occupancy()));
  for (int gap = 0; gap <= 3; gap++) begin
    deep_modify_next_open();
    deep_modify_next_fill(1);
    if (gap % 2 == 0) deep_modify_next_modify(1200, 15_600, 20_000, 2);
    else deep_modify_next_modify(1200, 20_000, 15_600, 2);
    deep_modify_next_fill(gap);
    directed.add(book, 1, order_id(book, 600 + gap), 10_001, 1);
    deep_modify_next_fill(4);
    deep_modify_next_close(test, $sformatf("modify past the window moved a lone level of a full store, add %0d slots behind",
                                           gap), 0);
    if (sdw_model_ovf_occupancy() != OvfEntries)
      fail($sformatf("overflow store holds %0d levels after the move, not full", sdw_model_ovf_occupancy()));
  end
  directed.clear(book);
  hazard_phase(test, "book 3 cleared");
  slide_test_end();
  $display("INFO %s: %0d records, %0d differ from the model, max latency %0d cycles (book 3 %0d), %0d late, %0d cycles with s_axis_tready low and a beat offered",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.max_latency, scoreboard.book_max[book],
           scoreboard.late_count, input_stalls);
endtask

// -----------------------------------------------------------------------------
// Slide that loses levels, with and without a clear behind it
// -----------------------------------------------------------------------------
// The ask at 10,000 sets the anchor to 9,664, and 254 asks from 14,000 lie past
// the window end at 13,759. The add at 9,800 slides the anchor to 9,472, which
// moves the 4 asks from 13,700 out into the 2 free entries.
localparam int LossBook = 9;

function automatic void loss_build();
  directed.clear(LossBook);
  directed.add(LossBook, 1, order_id(LossBook, 1), 10_000, 5);
  for (int i = 0; i < OvfEntries - 2; i++) directed.add(LossBook, 1, order_id(LossBook, 1000 + i), 14_000 + i, 3);
  for (int i = 0; i < 4; i++) directed.add(LossBook, 1, order_id(LossBook, 2000 + i), 13_700 + i, 4 + i);
endfunction

task automatic test_slide_loss_clear();
  string       test = "slide_loss_clear";
  string       ending;
  int unsigned errors_before;

  slide_test_begin();
  for (int variant = 0; variant < 3; variant++) begin
    loss_build();
    if (variant == 0) restart(SourceDirected, 0, 0, 0);
    hazard_phase(test, "book 9 built with 254 overflow levels");
    if (sdw_model_ovf_occupancy() != OvfEntries - 2)
      fail($sformatf("overflow store holds %0d levels, 254 intended", sdw_model_ovf_occupancy()));

    errors_before = sdw_model_err_count(ErrOvfFull);
    round_start();
    directed.add(LossBook, 1, order_id(LossBook, 2), 9_800, 6);
    case (variant)
      0: begin
        directed.clear(LossBook);
        ending = "a clear in the next slot";
      end
      1: ending = "no later event";
      default: begin
        directed.add(LossBook, 1, order_id(LossBook, 3), 9_810, 2);
        ending = "an add in the next slot";
      end
    endcase
    spaced_take(1);
    spaced_play();
    if (sdw_model_err_count(ErrOvfFull) - errors_before != 1)
      fail($sformatf("the model counted ERR_OVF_FULL %0d times for one losing slide",
                     sdw_model_err_count(ErrOvfFull) - errors_before));
    if ((sdw_model_stale(LossBook) != 0) != (variant != 0))
      fail($sformatf("model shows book 9 stale=%0d after %s", sdw_model_stale(LossBook), ending));
    round_end(test, $sformatf("slide to 9,472 lost 2 levels, then %s", ending));
    round_reset();
  end
  directed.clear(LossBook);
  hazard_phase(test, "book 9 cleared");
  slide_test_end();
endtask

// -----------------------------------------------------------------------------
// High water read in the cycles after the last change
// -----------------------------------------------------------------------------
localparam int WaterFirst = 2;
localparam int WaterLast  = 10;

// Books 11 and 1 each fill both candidate sets of one ID with 8 orders. The
// ninth ID of each book needs the stash.
function automatic void water_stash_ids(int book, ref bit [OrderIdW-1:0] ids[$]);
  colliding_ids(book, 9, 300, ids);
  foreach (ids[i])
    if (hash_set0(4'(book), ids[i]) != hash_set0(4'(book), ids[0]) ||
        hash_set1(4'(book), ids[i]) != hash_set1(4'(book), ids[0]))
      fail($sformatf("ID %h of book %0d misses the set pair", ids[i], book));
endfunction

function automatic void water_build(bit stash, ref bit [OrderIdW-1:0] first[$], ref bit [OrderIdW-1:0] second[$]);
  if (stash) begin
    for (int i = 0; i < 8; i++) begin
      directed.add(11, 0, first[i], 500 - i, 1 + i);
      directed.add(1, 0, second[i], 500 - i, 1 + i);
    end
  end else begin
    directed.add(11, 1, order_id(11, 1), 10_000, 5);
    directed.add(1, 1, order_id(1, 1), 10_000, 5);
    for (int i = 0; i < 7; i++) begin
      directed.add(11, 1, order_id(11, 10 + i), 15_000 + i, 1 + i);
      directed.add(1, 1, order_id(1, 10 + i), 15_000 + i, 1 + i);
    end
  end
endfunction

function automatic void water_changes(bit stash, ref bit [OrderIdW-1:0] first[$], ref bit [OrderIdW-1:0] second[$]);
  if (stash) directed.add(11, 0, first[8], 400, 9);
  else directed.add(11, 1, order_id(11, 40), 16_000, 9);
  directed.add(0, 0, order_id(0, 1), 300, 3);
  if (stash) directed.add(1, 0, second[8], 400, 9);
  else directed.add(1, 1, order_id(1, 40), 16_000, 9);
  spaced_take(1);
endfunction

task automatic test_stash_high_water();
  string               test = "stash_high_water";
  bit [OrderIdW-1:0]   first[$];
  bit [OrderIdW-1:0]   second[$];
  logic [ApbDataW-1:0] data;
  logic [ApbAddrW-1:0] address;
  bit                  error;
  int                  live;
  int                  high;
  int                  floor_high;
  int                  final_live;
  int                  final_high;
  int                  low_live;

  slide_test_begin();
  water_stash_ids(11, first);
  water_stash_ids(1, second);
  if (hash_set0(4'd11, first[0]) == hash_set0(4'd1, second[0]) ||
      hash_set1(4'd11, first[0]) == hash_set1(4'd1, second[0]))
    fail("books 11 and 1 share a candidate set");

  for (int stash = 1; stash >= 0; stash--) begin
    address = stash != 0 ? 12'h02C : 12'h028;
    for (int offset = WaterFirst; offset <= WaterLast; offset++) begin
      water_build(stash != 0, first, second);
      restart(SourceDirected, 0, 0, 0);
      hazard_phase(test, $sformatf("books 11 and 1 built for %s", stash != 0 ? "the stash" : "the overflow store"));
      low_live = stash != 0 ? 0 : sdw_model_ovf_occupancy();

      // Read sampled at the edge that ends the access phase, offset cycles
      // after the edge of the last acceptance
      water_changes(stash != 0, first, second);
      spaced_play();
      repeat (offset - 2) @(posedge clk);
      floor_high = scoreboard.ovf_high;
      apb_read(address, data, error);
      if (stash != 0) begin
        live = int'(data[4:0]);
        high = int'(data[20:16]);
      end else begin
        live = int'(data[8:0]);
        high = int'(data[24:16]);
      end
      hazard_phase(test, $sformatf("%s read %0d cycles after the last acceptance",
                                   stash != 0 ? "STASH_LEVEL" : "OVF_LEVEL", offset));
      final_live = stash != 0 ? int'(sdw_model_counter('h02C) & 32'h1F) : sdw_model_ovf_occupancy();
      final_high = stash != 0 ? int'(sdw_model_counter('h02C) >> 16) : scoreboard.ovf_high;
      $display("INFO %s: %s 0x%08h at offset %0d, live %0d, high water %0d, at the end %0d and %0d",
               test, stash != 0 ? "STASH_LEVEL" : "OVF_LEVEL", data, offset, live, high, final_live, final_high);
      if (error || live < low_live || live > final_live || high > final_high)
        fail($sformatf("%s 0x%08h at offset %0d outside the values before and after the adds (%0d to %0d live, high water at most %0d)",
                       stash != 0 ? "STASH_LEVEL" : "OVF_LEVEL", data, offset, low_live, final_live, final_high));
      if (stash != 0 && high < live)
        fail($sformatf("STASH_LEVEL 0x%08h at offset %0d: high water %0d below the live count %0d", data, offset,
                       high, live));
      if (stash == 0 && high < floor_high)
        fail($sformatf("OVF_LEVEL 0x%08h at offset %0d: high water %0d below %0d, taken by records already sent",
                       data, offset, high, floor_high));
      if (stash != 0 && (final_live != 2 || final_high != 2))
        fail($sformatf("model shows %0d stash entries and high water %0d, 2 intended", final_live, final_high));
    end
  end
  slide_test_end();
endtask

// -----------------------------------------------------------------------------
// Undefined types between deletes of the best ask
// -----------------------------------------------------------------------------
task automatic test_undefined_side_refill();
  string test = "undefined_side_refill";

  slide_test_begin();
  for (int i = 1; i <= 120; i++) directed.add(1, 1, order_id(1, i), 10_000 + 3 * i, 5 + i % 7);
  restart(SourceDirected, 0, 0, 0);
  hazard_phase(test, "120 asks in book 1");

  for (int i = 1; i <= 90; i++) begin
    directed.delete_order(1, order_id(1, i));
    directed.push(6, 1, 1, '0, 0, 0);
  end
  hazard_phase(test, "90 deletes of the best ask, each followed by type 6 with side 1");
  slide_test_end();
  $display("INFO %s: %0d records, %0d differ from the model, max latency %0d cycles, %0d late, %0d cycles with s_axis_tready low and a beat offered, refill max %0d cycles",
           test, scoreboard.records, scoreboard.mismatches, scoreboard.max_latency, scoreboard.late_count,
           input_stalls, fill_remove_max());
endtask

// -----------------------------------------------------------------------------
// Price-changing modifies of every book in turn
// -----------------------------------------------------------------------------
// Each book holds 120 lone-order levels on one side. A round moves the best
// order, or in every third round the order of the 10th level, to a new level
// one step past the deepest. The touch stays inside its guard band.
int bank_orders[NumBooks][$];
int bank_prices[NumBooks][$];
int bank_quantity[NumBooks][int];

function automatic void bank_build(int step);
  int side;
  for (int b = 0; b < NumBooks; b++) begin
    bank_orders[b].delete();
    bank_prices[b].delete();
    bank_quantity[b].delete();
  end
  for (int i = 0; i < 120; i++) begin
    for (int b = 0; b < NumBooks; b++) begin
      side = b % 2;
      bank_orders[b].push_back(i + 1);
      bank_prices[b].push_back(side != 0 ? 100_000 + step * i : 99_990 - step * i);
      bank_quantity[b][i + 1] = 1 + i % 4;
      directed.add(b, side, order_id(b, i + 1), bank_prices[b][i], 1 + i % 4);
    end
  end
endfunction

function automatic void bank_rounds(int step, int rounds);
  int position;
  int order;
  int price;
  for (int r = 0; r < rounds; r++) begin
    for (int b = 0; b < NumBooks; b++) begin
      position = r % 3 == 2 ? 9 : 0;
      order    = bank_orders[b][position];
      price    = b % 2 != 0 ? bank_prices[b][$] + step : bank_prices[b][$] - step;
      bank_orders[b].delete(position);
      bank_prices[b].delete(position);
      bank_orders[b].push_back(order);
      bank_prices[b].push_back(price);
      directed.modify(b, order_id(b, order), price, bank_quantity[b][order]);
    end
  end
endfunction

// Every level becomes the touch once, so the records show the whole side
function automatic void bank_drain();
  for (int i = 0; i < 120; i++)
    for (int b = 0; b < NumBooks; b++) directed.delete_order(b, order_id(b, bank_orders[b][i]));
endfunction

task automatic test_bank_modify_rounds();
  string  test = "bank_modify_rounds";
  int     control_move;
  int     step;
  longint slides;

  slide_test_begin();
  for (int phase = 0; phase < 2; phase++) begin
    step = phase == 0 ? 3 : 2;
    bank_build(step);
    restart(SourceDirected, 0, 0, 0);
    hazard_phase(test, $sformatf("16 books with 120 levels %0d ticks apart", step));
    slides = scoreboard.model_slides;
    bank_rounds(step, 60);
    hazard_phase(test, $sformatf("60 rounds of modifies to the deepest level, %0d ticks apart", step));
    if (step == 2 && scoreboard.model_slides != slides)
      fail($sformatf("%0d model slides, none intended", scoreboard.model_slides - slides));
    $display("INFO %s: levels %0d ticks apart, price-changing modifies refilled within max %0d cycles so far (limit %0d), max latency %0d cycles so far, %0d cycles with s_axis_tready low so far",
             test, step, fill_max[FillMove], FillLimit, scoreboard.max_latency, input_stalls);
    if (phase == 0) control_move = fill_max[FillMove];
    bank_drain();
    hazard_phase(test, $sformatf("every book drained best first, %0d ticks apart", step));
  end
  if (fill_max[FillMove] > FillLimit)
    fail_figure($sformatf("a price-changing modify left level 32 empty for %0d cycles (limit %0d, %0d in the 3-tick phase)",
                          fill_max[FillMove], FillLimit, control_move));
  slide_test_end();
endtask

// -----------------------------------------------------------------------------
// Beats of another book behind a held-back book
// -----------------------------------------------------------------------------
// Phase 1 follows the stream that first showed the fault, which reaches
// hold-back through late records after undefined types. Phase 2 keeps most
// bids of book 0 in the overflow store, far past the window or right past its
// end, so the ladder runs dry under deletes at the full rate while its refill
// searches the store. Phase 3 deletes the best bid of book 0 in 7 of every 8
// slots from 200 window levels, close together or one leaf word apart. Book 2
// is never held back and is held to the latency limit.
task automatic test_hold_release_order();
  string test = "hold_release_order";
  int    serial;
  int    window_levels;
  int    deep_price;
  int    spacing;

  slide_test_begin();
  check_stalls             = 1'b0;
  scoreboard.check_latency = 1'b0;
  watch_mask               = '0;
  watch_mask[2]            = 1'b1;

  for (int i = 1; i <= 200; i++) directed.add(0, 0, order_id(0, i), 9990 - 2 * i, 5);
  directed.add(2, 0, order_id(2, 1), 300, 5);
  restart(SourceDirected, 0, 0, 0);
  hazard_phase(test, "book 0 with 200 bids, book 2 with one");
  serial = 1000;
  for (int pair = 1; pair <= 120; pair++) begin
    directed.delete_order(0, order_id(0, pair));
    directed.push(6, 0, 0, '0, 0, 0);
    if (pair < 70) continue;
    for (int j = 0; j < 3; j++) begin
      directed.add(0, 0, order_id(0, serial), 9590 - (serial - 1000), 2);
      serial++;
    end
    directed.add(2, 0, order_id(2, 100 + pair), 300 - pair, 1);
  end
  hazard_phase(test, "deletes and undefined types of book 0, adds of book 0 and 2 from the 70th pair");
  $display("INFO %s: phase 1, book 0 max latency %0d cycles, book 2 max latency %0d cycles", test,
           scoreboard.book_max[0], watch_max[2]);

  // Bids from 60,000 set the anchor key to -60,352, so the window ends at
  // price 56,257
  for (int round = 0; round < 6; round++) begin
    window_levels = round < 3 ? 40 : 34;
    deep_price    = round < 3 ? 30_000 : 56_200;
    spacing       = round % 3;
    directed.clear(0);
    directed.clear(2);
    for (int i = 0; i < window_levels; i++) directed.add(0, 0, order_id(0, 3000 + i), 60_000 - i, 4);
    for (int i = 0; i < 150; i++) directed.add(0, 0, order_id(0, 4000 + i), deep_price - 2 * i, 3);
    directed.add(2, 0, order_id(2, 1), 300, 5);
    hazard_phase(test, $sformatf("round %0d: book 0 with %0d bids in its window and 150 from %0d", round,
                                 window_levels, deep_price));
    for (int i = 0; i < window_levels; i++) begin
      directed.delete_order(0, order_id(0, 3000 + i));
      if (i % (spacing + 1) == spacing) directed.add(2, 0, order_id(2, 10 + i), 299 - i, 1 + i % 3);
    end
    for (int i = 0; i < 6; i++) directed.add(2, 0, order_id(2, 60 + i), 250 - i, 2);
    hazard_phase(test, $sformatf("round %0d: window bids of book 0 deleted at the full rate, book 2 in every %0d slots",
                                 round, spacing + 2));
    $display("INFO %s: round %0d, book 0 max latency %0d cycles so far, book 2 %0d cycles so far", test, round,
             scoreboard.book_max[0], watch_max[2]);
  end

  for (int round = 0; round < 2; round++) begin
    spacing = round == 0 ? 2 : 15;
    directed.clear(0);
    directed.clear(2);
    for (int i = 0; i < 200; i++) directed.add(0, 0, order_id(0, 5000 + i), 60_000 - spacing * i, 4);
    directed.add(2, 0, order_id(2, 1), 300, 5);
    hazard_phase(test, $sformatf("book 0 with 200 bids %0d ticks apart", spacing));
    for (int i = 0; i < 180; i++) begin
      directed.delete_order(0, order_id(0, 5000 + i));
      if (i % 7 == 6) directed.add(2, 0, order_id(2, 10 + i), 299 - i, 1 + i % 3);
    end
    hazard_phase(test, $sformatf("180 deletes of book 0 with levels %0d ticks apart, book 2 in every 8 slots",
                                 spacing));
    $display("INFO %s: deletes %0d ticks apart, book 0 max latency %0d cycles so far, book 2 %0d cycles so far", test,
             spacing, scoreboard.book_max[0], watch_max[2]);
  end
  $display("INFO %s: book 0 max latency %0d cycles, book 2 max latency %0d cycles (%0d over %0d), %0d cycles with s_axis_tready low and a beat offered",
           test, scoreboard.book_max[0], watch_max[2], watch_late, LatencyLimit, input_stalls);
  watch_mask = '0;
  slide_test_end();
endtask
