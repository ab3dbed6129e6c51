// =============================================================================
// sdw_tb_pkg.sv : testbench model imports, scoreboard and sequences
// =============================================================================

package sdw_tb_pkg;

  import sdw_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model and generator
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sdw_model_reset();
  import "DPI-C" function int sdw_model_apply(
    input  bit [BeatW-1:0] beat,
    output bit [BeatW-1:0] rec0,
    output bit [BeatW-1:0] rec1
  );
  import "DPI-C" function int sdw_model_stale(input int book);
  import "DPI-C" function int sdw_model_epoch(input int book);
  import "DPI-C" function int unsigned sdw_model_err_count(input int bit_index);
  import "DPI-C" function int unsigned sdw_model_err_status();
  import "DPI-C" function int unsigned sdw_model_counter(input int offset);
  import "DPI-C" function int sdw_model_live_orders();
  import "DPI-C" function void sdw_model_err_clear(input int unsigned mask);
  import "DPI-C" function void sdw_model_counter_clear();
  import "DPI-C" function int sdw_model_audit();
  import "DPI-C" function void sdw_model_set_sliding(input int on);
  import "DPI-C" function void sdw_model_hash(
    input  int              book,
    input  longint unsigned order_id,
    output int unsigned     set0,
    output int unsigned     set1
  );
  import "DPI-C" function int sdw_model_last_slide(
    input  int     side,
    output int     levels,
    output longint from_anchor,
    output longint to_anchor
  );
  import "DPI-C" function int sdw_model_ovf_occupancy();
  import "DPI-C" function int sdw_model_ovf_high_water();
  import "DPI-C" function int sdw_model_record_ovf();
  import "DPI-C" function int sdw_model_record_levels(input int side);
  import "DPI-C" function int sdw_model_order_top(output bit [BeatW-1:0] rec0);
  import "DPI-C" function void sdw_gen_init(input int unsigned seed, input int profile);
  import "DPI-C" function void sdw_gen_next(output bit [BeatW-1:0] beat);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int GenMixed        = 0;
  localparam int GenDrain        = 1;
  localparam int GenModifyStream = 2;
  localparam int GenErrors       = 3;
  localparam int GenCrossed      = 4;
  localparam int GenFill         = 5;

  localparam int GenJump         = 20;
  localparam int GenBandWalk     = 21;
  localparam int GenOvfBook      = 22;

  localparam int LatencyLimit    = 10;
  localparam int SlideLimit      = 24;
  localparam int JumpTicks       = 1500;
  localparam int SlideSmallMoves = 4;
  localparam int LateReportLimit = 1000;
  localparam int MaxLiveOrders   = 32768;
  localparam int CaseReportLimit = 8;
  localparam int SlideLineLimit  = 2000;
  localparam int SlideDrainLimit = 4000;

  localparam logic [ApbAddrW-1:0] RegId           = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion      = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus       = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStale        = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegErrStatus    = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqEnable    = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqStatus    = 12'h018;
  localparam logic [ApbAddrW-1:0] RegCounterClear = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegEpochLo      = 12'h034;
  localparam logic [ApbAddrW-1:0] RegEpochHi      = 12'h038;
  localparam logic [ApbAddrW-1:0] RegCntEvents    = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCntErrBase   = 12'h060;
  localparam logic [ApbAddrW-1:0] RegUnmapped     = 12'h0FC;

  localparam int unsigned         Unmodeled       = 32'hFFFF_FFFF;

  localparam logic [ApbDataW-1:0] IdValue         = 32'h5344_5742;
  localparam logic [ApbDataW-1:0] VersionValue    = 32'h0001_0000;

  // Error rows that exist today; the snapshot is not built and ERR_WINDOW is
  // never raised once the overflow store is connected
  localparam logic [NumErrors-1:0] BuiltErrors    = 12'b0011_1111_1110;

  // ---------------------------------------------------------------------------
  // Field views
  // ---------------------------------------------------------------------------
  function automatic string describe_event(bit [BeatW-1:0] beat);
    in_beat_t ev;
    ev = in_beat_t'(beat);
    return $sformatf("type=%0d book=%0d side=%0d id=%h price=%0d qty=%0d seq=%0d",
                     ev.event_type[2:0], ev.book[3:0], ev.side[0], ev.order_id,
                     $signed(ev.price), ev.quantity, ev.seq_num);
  endfunction

  function automatic string describe_beat(bit [BeatW-1:0] beat);
    top_record_t   top;
    delta_record_t delta;
    case (beat[2:0])
      RecTop: begin
        top = top_record_t'(beat);
        return $sformatf("top book=%0d type=%0d side=%0d stale=%0d crossed=%0d rejected=%0d count=%0d seq=%0d bid=%0d:%0d@%0d ask=%0d:%0d@%0d",
                         top.book, top.event_type, top.side, top.stale, top.crossed,
                         top.rejected, top.best_count, top.seq_num, top.bid_valid,
                         top.bid_qty, $signed(top.bid_price), top.ask_valid, top.ask_qty,
                         $signed(top.ask_price));
      end
      RecDelta: begin
        delta = delta_record_t'(beat);
        return $sformatf("delta book=%0d side=%0d levels=%0d seq=%0d l0=%0d:%0d@%0d l1=%0d:%0d@%0d",
                         delta.book, delta.side, delta.num_levels, delta.seq_num,
                         delta.level0.count, delta.level0.qty, $signed(delta.level0.price),
                         delta.level1.count, delta.level1.qty, $signed(delta.level1.price));
      end
      default: return $sformatf("kind=%0d", beat[2:0]);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Order table hashes
  // ---------------------------------------------------------------------------
  // Written out again from the hash definition so that crafted collisions do
  // not depend on the package helpers under test.
  function automatic bit [OrdSetW-1:0] hash_fold(bit [OrderIdW-1:0] value);
    return value[12:0] ^ value[25:13] ^ value[38:26] ^ value[51:39] ^ {1'b0, value[63:52]};
  endfunction

  function automatic bit [OrderIdW-1:0] hash_mix(bit [OrderIdW-1:0] value);
    return value ^ (value << 23) ^ (value >> 17);
  endfunction

  function automatic bit [OrdSetW-1:0] hash_set0(bit [BookW-1:0] book, bit [OrderIdW-1:0] id);
    return hash_fold(id) ^ {book, 9'd0};
  endfunction

  function automatic bit [OrdSetW-1:0] hash_set1(bit [BookW-1:0] book, bit [OrderIdW-1:0] id);
    return hash_fold(hash_mix(id)) ^ {book[0], book[1], book[2], book[3], 9'd0} ^ 13'h1A5B;
  endfunction

  // Both hashes are linear over GF(2), so IDs that differ by a null-space
  // vector share h0 and h1. Gaussian elimination finds that null space.
  function automatic void hash_null_space(ref bit [OrderIdW-1:0] basis[$]);
    bit [2*OrdSetW-1:0] pivot_image[$];
    bit [OrderIdW-1:0]  pivot_combo[$];
    int                 pivot_bit[$];
    bit [2*OrdSetW-1:0] image;
    bit [OrderIdW-1:0]  combo;
    int                 top;
    basis.delete();
    for (int i = 0; i < OrderIdW; i++) begin
      combo = 64'd1 << i;
      image = {hash_fold(combo), hash_fold(hash_mix(combo))};
      foreach (pivot_image[j]) begin
        if (image[pivot_bit[j]]) begin
          image ^= pivot_image[j];
          combo ^= pivot_combo[j];
        end
      end
      if (image == '0) begin
        basis.push_back(combo);
      end else begin
        top = 0;
        for (int b = 0; b < 2 * OrdSetW; b++) if (image[b]) top = b;
        pivot_image.push_back(image);
        pivot_combo.push_back(combo);
        pivot_bit.push_back(top);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected record
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [BeatW-1:0] event_beat;
    bit [BeatW-1:0] beat0;
    bit [BeatW-1:0] beat1;
    int             beats;
    bit             order_valid;    // order_beat0 is also allowed
    bit [BeatW-1:0] order_beat0;    // beat 0 with the order's side and best count
    longint         accept_cycle;
    longint         index;
    bit [1:0]       slid;           // sides whose anchor the model moved
    longint         behind_slide;   // pending slide of its book, or -1
    int             slides_pending; // pending slides of all books
    bit             stopped;        // accepted while its book was stopped
    int             record_ovf;     // overflow levels of its book at its record
  } expect_t;

  // Anchor move predicted by the model, waiting for its pulse
  typedef struct {
    longint accept_cycle;
    longint index;
    int     levels;
    longint from_anchor;
    longint to_anchor;
    bit     stopped;       // trigger was itself stopped
    bit     moves;         // taken, or possibly taken, as moving levels
  } slide_t;

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class sdw_scoreboard;

    expect_t     pending[NumBooks][$];
    int unsigned seed;
    bit          check_latency;
    bit          print_latency;
    int          report_limit;
    int          failures;
    int          figure_failures;
    int          check_failures;
    int          max_latency;
    longint      records;
    longint      mismatches;
    longint      order_side_records;

    // Slides: model moves against pulses of the design's slide counter. The
    // testbench turns this off when sdw_top has no slide counter nets, and no
    // slide can then stop a book.
    bit          check_slides;
    slide_t      slides_due[NumBookSides][$];
    longint      slide_count[NumBookSides];
    longint      slide_small[NumBookSides];
    longint      slide_sum[NumBookSides];
    int          slide_max[NumBookSides];
    int          slide_small_max[NumBookSides];
    longint      slide_over;
    longint      slide_extra;
    longint      model_slide_count[NumBookSides];
    int          max_slide_record_latency;
    longint      model_slides;
    longint      model_small_moves;
    longint      model_large_moves;
    longint      jumps_worse;
    longint      jumps_better;
    bit [BeatW-1:0] last_top[NumBooks];
    longint      ovf_full_events;
    int          ovf_full_book;
    longint      ovf_full_index;
    bit          ovf_full_slid;
    longint      late_count;
    longint      late_behind;
    longint      late_other;
    longint      late_quiet;

    // Per book: latency of events not stopped and of stopped events
    longint      book_events[NumBooks];
    int          book_max[NumBooks];
    longint      book_late[NumBooks];
    longint      stopped_count[NumBooks];
    longint      stopped_sum[NumBooks];
    int          stopped_max[NumBooks];
    longint      stall_cycles[NumBooks];

    // Per book: slides of at most SlideSmallMoves levels against SlideLimit,
    // slides triggered by a stopped event, and longer slides
    longint      slide_checked[NumBooks];
    longint      slide_checked_sum[NumBooks];
    int          slide_checked_max[NumBooks];
    longint      slide_checked_over[NumBooks];
    longint      slide_stopped[NumBooks];
    int          slide_stopped_max[NumBooks];
    longint      slide_large[NumBooks];
    int          slide_large_max[NumBooks];
    int          slide_lines;

    // OVF_LEVEL high water from the per-book counts, in output order
    int          logical_ovf[NumBooks];
    int          ovf_high;

    // Book has held an overflow level since its last clear
    bit          ovf_seen[NumBooks];

    function new(int unsigned seed_value);
      seed          = seed_value;
      check_latency = 1'b1;
      print_latency = 1'b0;
      check_slides  = 1'b1;
      if (!$value$plusargs("report_limit=%d", report_limit)) report_limit = CaseReportLimit;
      flush();
      failures      = 0;
      figure_failures = 0;
      check_failures  = 0;
      max_latency   = 0;
      records       = 0;
      mismatches    = 0;
      order_side_records = 0;
      max_slide_record_latency = 0;
      late_count    = 0;
      late_behind   = 0;
      late_other    = 0;
      late_quiet    = 0;
      slide_over    = 0;
      slide_extra   = 0;
      model_slides      = 0;
      model_small_moves = 0;
      model_large_moves = 0;
      jumps_worse       = 0;
      jumps_better      = 0;
      ovf_full_events   = 0;
      ovf_full_book     = -1;
      ovf_full_index    = -1;
      ovf_full_slid     = 1'b0;
      slide_lines       = 0;
      for (int b = 0; b < NumBooks; b++) begin
        book_events[b]        = 0;
        book_max[b]           = 0;
        book_late[b]          = 0;
        stopped_count[b]      = 0;
        stopped_sum[b]        = 0;
        stopped_max[b]        = 0;
        stall_cycles[b]       = 0;
        slide_checked[b]      = 0;
        slide_checked_sum[b]  = 0;
        slide_checked_max[b]  = 0;
        slide_checked_over[b] = 0;
        slide_stopped[b]      = 0;
        slide_stopped_max[b]  = 0;
        slide_large[b]        = 0;
        slide_large_max[b]    = 0;
      end
      for (int i = 0; i < NumBookSides; i++) begin
        slide_count[i]       = 0;
        slide_small[i]       = 0;
        slide_sum[i]         = 0;
        slide_max[i]         = 0;
        slide_small_max[i]   = 0;
        model_slide_count[i] = 0;
      end
    endfunction

    // Called with every block reset, which also clears the high water
    function void flush();
      for (int b = 0; b < NumBooks; b++) pending[b].delete();
      for (int i = 0; i < NumBookSides; i++) slides_due[i].delete();
      for (int b = 0; b < NumBooks; b++) last_top[b] = '0;
      for (int b = 0; b < NumBooks; b++) logical_ovf[b] = 0;
      for (int b = 0; b < NumBooks; b++) ovf_seen[b] = 1'b0;
      ovf_high = 0;
    endfunction

    // A book is stopped while a slide of it that moves levels has not ended,
    // and while an earlier stopped event of it has not produced its record
    function bit book_stopped(int book);
      for (int side = 0; side < 2; side++)
        foreach (slides_due[2*book+side][i]) if (slides_due[2*book+side][i].moves) return 1'b1;
      foreach (pending[book][i]) if (pending[book][i].stopped) return 1'b1;
      return 1'b0;
    endfunction

    function void stall(int book);
      stall_cycles[book]++;
    endfunction

    function int slides_outstanding();
      int total = 0;
      for (int i = 0; i < NumBookSides; i++) total += slides_due[i].size();
      return total;
    endfunction

    function int outstanding();
      int total = 0;
      for (int b = 0; b < NumBooks; b++) total += pending[b].size();
      return total;
    endfunction

    // Figure misses are counted apart from every other failed check, so a
    // known failure can be admitted by its class. A figure miss is a late
    // record, a slide over budget, a late refill or held-off input.
    function void fail(string reason);
      failures++;
      check_failures++;
      if (check_failures <= report_limit) $display("FAIL seed=%0d %s", seed, reason);
    endfunction

    function void fail_figure(string reason);
      failures++;
      figure_failures++;
      if (figure_failures <= report_limit) $display("FAIL seed=%0d figure: %s", seed, reason);
    endfunction

    // Model step on every accepted input beat
    function void accept(bit [BeatW-1:0] beat, longint cycle, longint index);
      expect_t     entry;
      int          book = int'(beat[11:8]);
      int unsigned ovf_full_before = sdw_model_err_count(ErrOvfFull);
      bit          stale_before = sdw_model_stale(book) != 0;
      bit          spill_loss;
      bit          own_loss;
      entry.event_beat   = beat;
      entry.stopped      = book_stopped(book);
      entry.beats        = sdw_model_apply(beat, entry.beat0, entry.beat1);
      entry.order_valid  = sdw_model_order_top(entry.order_beat0) != 0;
      entry.record_ovf   = sdw_model_record_ovf();
      entry.accept_cycle = cycle;
      entry.index        = index;
      if (entry.beats != 1 && entry.beats != 2) begin
        fail($sformatf("event=%0d model returned %0d beats", index, entry.beats));
        entry.beats = 1;
      end
      if (beat[2:0] == EvClear) ovf_seen[book] = 1'b0;
      if (entry.record_ovf > 0) ovf_seen[book] = 1'b1;
      note_slides(entry, book);
      note_jumps(entry.beat0, book);

      // A level lost by the event's own change raises the error on its own
      // record. One lost by its slide leaves the record valid, and the slide
      // raises the error and makes the book stale.
      spill_loss = entry.slid != 0 && sdw_model_stale(book) != 0 && !entry.beat0[11];
      own_loss   = sdw_model_err_count(ErrOvfFull) != ovf_full_before && !stale_before;
      if (spill_loss || own_loss) begin
        ovf_full_events++;
        ovf_full_book  = book;
        ovf_full_index = index;
        ovf_full_slid  = spill_loss;
      end
      pending[book].push_back(entry);
    endfunction

    // Touch moves of exactly JumpTicks, from the expected records
    function void note_jumps(bit [BeatW-1:0] top_beat, int book);
      top_record_t previous = top_record_t'(last_top[book]);
      top_record_t current  = top_record_t'(top_beat);
      longint      step;
      if (previous.bid_valid && current.bid_valid) begin
        step = longint'($signed(previous.bid_price)) - longint'($signed(current.bid_price));
        if (step == JumpTicks) jumps_worse++;
        if (step == -JumpTicks) jumps_better++;
      end
      if (previous.ask_valid && current.ask_valid) begin
        step = longint'($signed(current.ask_price)) - longint'($signed(previous.ask_price));
        if (step == JumpTicks) jumps_worse++;
        if (step == -JumpTicks) jumps_better++;
      end
      last_top[book] = top_beat;
    endfunction

    // Slides of the event just applied, and what was sliding when it came.
    // The block takes a slide as moving levels by a rule of its own, which
    // differs from the levels the model moves in two cases. A better slide
    // whose trigger creates a level better than the old anchor moves no
    // level in the model. A worse slide can be taken as moving on a stale
    // bound of the best overflow key, so it counts as moving whenever its
    // book has held an overflow level since its last clear.
    function void note_slides(ref expect_t entry, input int book);
      slide_t      move;
      int          slot;
      top_record_t top = top_record_t'(entry.beat0);
      longint      touch;
      bit          touch_valid;
      entry.slid           = '0;
      entry.behind_slide   = -1;
      entry.slides_pending = slides_outstanding();
      for (int side = 0; side < 2; side++) begin
        slot = 2 * book + side;
        if (slides_due[slot].size() != 0 &&
            (entry.behind_slide < 0 || slides_due[slot][0].index < entry.behind_slide))
          entry.behind_slide = slides_due[slot][0].index;
      end
      for (int side = 0; side < 2; side++) begin
        if (sdw_model_last_slide(side, move.levels, move.from_anchor, move.to_anchor) == 0)
          continue;
        slot                = 2 * book + side;
        move.accept_cycle   = entry.accept_cycle;
        move.index          = entry.index;
        move.stopped        = entry.stopped;
        touch_valid         = side != 0 ? top.ask_valid : top.bid_valid;
        touch               = side != 0 ? longint'($signed(top.ask_price)) : -longint'($signed(top.bid_price));
        if (move.to_anchor < move.from_anchor)
          move.moves = move.levels > 0 || (touch_valid && touch < move.from_anchor);
        else
          move.moves = move.levels > 0 || ovf_seen[book];
        entry.slid[side]    = 1'b1;
        model_slide_count[slot]++;
        model_slides++;
        if (move.levels > SlideSmallMoves) model_large_moves++;
        else if (move.levels > 0) model_small_moves++;
        if (check_slides) slides_due[slot].push_back(move);
      end
    endfunction

    // One pulse of the design's slide counter, named by its book side
    function void slide_pulse(int slot, longint cycle);
      slide_t move;
      int     latency;
      int     book;
      if (!check_slides) return;
      if (slides_due[slot].size() == 0) begin
        slide_extra++;
        fail($sformatf("slide pulse of book=%0d side=%0d at cycle %0d with no slide due", slot / 2,
                       slot % 2, cycle));
        return;
      end
      move    = slides_due[slot].pop_front();
      latency = int'(cycle - move.accept_cycle);
      book    = slot / 2;
      slide_count[slot]++;
      slide_sum[slot] += latency;
      if (latency > slide_max[slot]) slide_max[slot] = latency;
      if (slide_lines < SlideLineLimit) begin
        slide_lines++;
        $display("SLIDE event=%0d book=%0d side=%0d levels=%0d anchor %0d to %0d trigger_stopped=%0d time=%0d",
                 move.index, book, slot % 2, move.levels, move.from_anchor, move.to_anchor, move.stopped,
                 latency);
      end

      // A stopped trigger reaches the level pipeline only after its book's
      // earlier slide, so its slide time is printed apart
      if (move.stopped) begin
        slide_stopped[book]++;
        if (latency > slide_stopped_max[book]) slide_stopped_max[book] = latency;
      end else if (move.levels > SlideSmallMoves) begin
        slide_large[book]++;
        if (latency > slide_large_max[book]) slide_large_max[book] = latency;
      end else begin
        slide_small[slot]++;
        slide_checked[book]++;
        slide_checked_sum[book] += latency;
        if (latency > slide_small_max[slot]) slide_small_max[slot] = latency;
        if (latency > slide_checked_max[book]) slide_checked_max[book] = latency;
        if (latency > SlideLimit) begin
          slide_checked_over[book]++;
          slide_over++;
          if (slide_over <= LateReportLimit)
            $display("SLOW seed=%0d event=%0d book=%0d side=%0d levels=%0d anchor %0d to %0d latency=%0d",
                     seed, move.index, slot / 2, slot % 2, move.levels, move.from_anchor,
                     move.to_anchor, latency);
          fail_figure($sformatf("slide of book=%0d side=%0d after event=%0d moved %0d levels, anchor %0d to %0d, took %0d cycles",
                                slot / 2, slot % 2, move.index, move.levels, move.from_anchor,
                                move.to_anchor, latency));
        end
      end
    endfunction

    function void slide_summary();
      longint total = 0;
      longint checked = 0;
      longint due = 0;
      int     worst = 0;
      int     stopped_worst = 0;
      int     large_worst = 0;
      longint stopped_total = 0;
      longint large_total = 0;
      $display("INFO slides: book  model  ended  <=%0d lvl   mean   max  over %0d  stopped trigger max  >%0d lvl   max",
               SlideSmallMoves, SlideLimit, SlideSmallMoves);
      for (int b = 0; b < NumBooks; b++) begin
        for (int side = 0; side < 2; side++) begin
          total += slide_count[2*b+side];
          due   += slides_due[2*b+side].size();
        end
        checked       += slide_checked[b];
        stopped_total += slide_stopped[b];
        large_total   += slide_large[b];
        if (slide_checked_max[b] > worst) worst = slide_checked_max[b];
        if (slide_stopped_max[b] > stopped_worst) stopped_worst = slide_stopped_max[b];
        if (slide_large_max[b] > large_worst) large_worst = slide_large_max[b];
        if (model_slide_count[2*b] + model_slide_count[2*b+1] == 0) continue;
        $display("INFO slides: %4d %6d %6d %8d %6.1f %5d %7d %8d %5d %8d %5d", b,
                 model_slide_count[2*b] + model_slide_count[2*b+1],
                 slide_count[2*b] + slide_count[2*b+1], slide_checked[b],
                 slide_checked[b] != 0 ? real'(slide_checked_sum[b]) / real'(slide_checked[b]) : 0.0,
                 slide_checked_max[b], slide_checked_over[b], slide_stopped[b], slide_stopped_max[b],
                 slide_large[b], slide_large_max[b]);
      end
      $display("INFO slides: %0d ended, %0d of at most %0d levels with max %0d cycles and %0d over %0d, %0d with a stopped trigger (max %0d), %0d of more levels (max %0d), %0d never ended, %0d unexpected ends",
               total, checked, SlideSmallMoves, worst, slide_over, SlideLimit, stopped_total,
               stopped_worst, large_total, large_worst, due, slide_extra);
      if (due != 0) begin
        for (int i = 0; i < NumBookSides; i++)
          if (slides_due[i].size() != 0)
            fail($sformatf("slide of book=%0d side=%0d after event=%0d never pulsed (%0d due)",
                           i / 2, i % 2, slides_due[i][0].index, slides_due[i].size()));
      end
    endfunction

    // Latency per book, events not stopped against LatencyLimit and stopped
    // events apart, with the cycles a beat of the book was held off
    function void latency_summary();
      longint stopped_total = 0;
      int     stopped_worst = 0;
      longint stalls = 0;
      $display("INFO latency: book  events  max  over %0d  stopped   mean   max  held off", LatencyLimit);
      for (int b = 0; b < NumBooks; b++) begin
        stopped_total += stopped_count[b];
        stalls        += stall_cycles[b];
        if (stopped_max[b] > stopped_worst) stopped_worst = stopped_max[b];
        if (book_events[b] == 0 && stopped_count[b] == 0 && stall_cycles[b] == 0) continue;
        $display("INFO latency: %4d %7d %4d %7d %8d %6.1f %5d %9d", b, book_events[b], book_max[b],
                 book_late[b], stopped_count[b],
                 stopped_count[b] != 0 ? real'(stopped_sum[b]) / real'(stopped_count[b]) : 0.0,
                 stopped_max[b], stall_cycles[b]);
      end
      $display("INFO latency: max %0d cycles over events of books not stopped, %0d over %0d (%0d behind a slide of their book, %0d while another book slid, %0d with no slide pending), %0d stopped events with max %0d cycles, max %0d over slide triggers, %0d cycles with a beat held off",
               max_latency, late_count, LatencyLimit, late_behind, late_other, late_quiet,
               stopped_total, stopped_worst, max_slide_record_latency, stalls);
    endfunction

    function int count_stopped();
      longint total = 0;
      for (int b = 0; b < NumBooks; b++) total += stopped_count[b];
      return int'(total);
    endfunction

    function int worst_stopped_latency();
      int worst = 0;
      for (int b = 0; b < NumBooks; b++) if (stopped_max[b] > worst) worst = stopped_max[b];
      return worst;
    endfunction

    function int worst_slide_time();
      int worst = 0;
      for (int b = 0; b < NumBooks; b++) if (slide_checked_max[b] > worst) worst = slide_checked_max[b];
      return worst;
    endfunction

    function void report_case(string reason, expect_t entry, bit [BeatW-1:0] actual[$], bit figure);
      string label = "";
      failures++;
      if (figure) begin
        figure_failures++;
        label = "figure: ";
        if (figure_failures > report_limit) return;
      end else begin
        check_failures++;
        if (check_failures > report_limit) return;
      end
      $display("FAIL seed=%0d event=%0d book=%0d %s%s", seed, entry.index,
               entry.event_beat[11:8], label, reason);
      $display("  event    %h  %s", entry.event_beat, describe_event(entry.event_beat));
      $display("  expect 0 %h  %s", entry.beat0, describe_beat(entry.beat0));
      if (entry.beats == 2) $display("  expect 1 %h  %s", entry.beat1, describe_beat(entry.beat1));
      if (entry.order_valid)
        $display("  or     0 %h  %s", order_side_beat(entry), describe_beat(order_side_beat(entry)));
      foreach (actual[i]) $display("  actual %0d %h  %s", i, actual[i], describe_beat(actual[i]));
    endfunction

    // A modify, delete or execute dropped by the stale or sequence check may
    // show the order's side and its best count. Only those two fields are
    // taken from the model's order-side beat.
    function bit [BeatW-1:0] order_side_beat(expect_t entry);
      top_record_t expected = top_record_t'(entry.beat0);
      top_record_t order    = top_record_t'(entry.order_beat0);
      expected.side       = order.side;
      expected.best_count = order.best_count;
      return BeatW'(expected);
    endfunction

    // Output side: one whole record with the cycle its first beat was valid
    function void record(bit [BeatW-1:0] beats[$], longint first_valid_cycle);
      expect_t entry;
      int      book;
      int      latency;
      int      total_ovf;
      bit      same;
      records++;
      if (beats[0][2:0] != RecTop) begin
        fail($sformatf("record kind %0d where an event record was due: %h", beats[0][2:0],
                       beats[0]));
        return;
      end
      book = int'(beats[0][10:7]);
      if (pending[book].size() == 0) begin
        fail($sformatf("book=%0d unexpected record: %s", book, describe_beat(beats[0])));
        return;
      end
      entry = pending[book].pop_front();

      // OVF_LEVEL high water, taken as each event record is queued
      logical_ovf[book] = entry.record_ovf;
      total_ovf = 0;
      for (int b = 0; b < NumBooks; b++) total_ovf += logical_ovf[b];
      if (total_ovf > ovf_high) ovf_high = total_ovf;

      same = beats.size() == entry.beats && beats[0] == entry.beat0;
      if (same && entry.beats == 2) same = beats[1] == entry.beat1;
      if (!same && entry.order_valid && entry.beats == 1 && beats.size() == 1 &&
          beats[0] == order_side_beat(entry)) begin
        same = 1'b1;
        order_side_records++;
      end
      latency = int'(first_valid_cycle - entry.accept_cycle);
      if (!same) begin
        mismatches++;
        report_case("record mismatch", entry, beats, 1'b0);
        if (check_failures <= report_limit)
          $display("  accepted at cycle %0d, beat 0 valid at cycle %0d", entry.accept_cycle,
                   first_valid_cycle);
      end
      if (print_latency)
        $display("LATENCY event=%0d book=%0d type=%0d seq=%0d slid=%0d stopped=%0d accepted=%0d latency=%0d",
                 entry.index, book, entry.event_beat[2:0], entry.event_beat[191:160], entry.slid != 0,
                 entry.stopped, entry.accept_cycle, latency);

      // A stopped event waits for its book's slide and has no fixed bound.
      // Every other event, a slide trigger included, has LatencyLimit.
      if (entry.stopped) begin
        stopped_count[book]++;
        stopped_sum[book] += latency;
        if (latency > stopped_max[book]) stopped_max[book] = latency;
      end else begin
        book_events[book]++;
        if (latency > book_max[book]) book_max[book] = latency;
        if (entry.slid != 0 && latency > max_slide_record_latency) max_slide_record_latency = latency;
        if (latency > max_latency) max_latency = latency;
        if (check_latency && latency > LatencyLimit) begin
          book_late[book]++;
          late(entry, latency, beats);
        end
      end
    endfunction

    // Every late record is listed with what was sliding when it was accepted
    function void late(expect_t entry, int latency, bit [BeatW-1:0] beats[$]);
      string cause;
      late_count++;
      if (entry.behind_slide >= 0) begin
        late_behind++;
        cause = $sformatf("behind the slide of its book after event=%0d", entry.behind_slide);
      end else if (entry.slides_pending != 0) begin
        late_other++;
        cause = $sformatf("no slide of its book pending, %0d slides of other books pending",
                          entry.slides_pending);
      end else begin
        late_quiet++;
        cause = "no slide pending";
      end
      if (late_count <= LateReportLimit)
        $display("LATE seed=%0d event=%0d book=%0d type=%0d latency=%0d cause: %s", seed,
                 entry.index, entry.event_beat[11:8], entry.event_beat[2:0], latency, cause);
      report_case($sformatf("latency %0d cycles, %s", latency, cause), entry, beats, 1'b1);
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Directed event builder
  // ---------------------------------------------------------------------------
  class sdw_sequence;

    bit [BeatW-1:0] beats[$];
    bit [SeqW-1:0]  next_seq[NumBooks];
    longint         stamp;

    function new();
      for (int b = 0; b < NumBooks; b++) next_seq[b] = 32'd1000 * (b + 1);
      stamp = 64'd1;
    endfunction

    function void push(int kind, int book, int side, bit [OrderIdW-1:0] id, int price,
                       int unsigned qty);
      in_beat_t ev;
      ev            = '0;
      ev.event_type = 8'(kind);
      ev.book       = 8'(book);
      ev.side       = 8'(side);
      ev.order_id   = id;
      ev.price      = price;
      ev.quantity   = qty;
      ev.seq_num    = next_seq[book];
      ev.timestamp  = stamp;
      next_seq[book]++;
      stamp += 3;
      beats.push_back(BeatW'(ev));
    endfunction

    function void add(int book, int side, bit [OrderIdW-1:0] id, int price, int unsigned qty);
      push(EvAdd, book, side, id, price, qty);
    endfunction

    function void modify(int book, bit [OrderIdW-1:0] id, int price, int unsigned qty);
      push(EvModify, book, 0, id, price, qty);
    endfunction

    function void delete_order(int book, bit [OrderIdW-1:0] id);
      push(EvDelete, book, 0, id, 0, 0);
    endfunction

    function void execute(int book, bit [OrderIdW-1:0] id, int unsigned qty);
      push(EvExecute, book, 0, id, 0, qty);
    endfunction

    function void clear(int book);
      push(EvClear, book, 0, '0, 0, 0);
    endfunction

    function void skip_sequence(int book, int amount);
      next_seq[book] += amount;
    endfunction

  endclass

endpackage
