// =============================================================================
// move_cases.svh : slide engine directed and random cases
// =============================================================================

  localparam longint Word = 64;
  localparam longint Window = WindowKeys;

  // ---------------------------------------------------------------------------
  // Case helpers
  // ---------------------------------------------------------------------------
  function automatic int draw_qty();
    return int'($urandom_range(1, 1_000_000));
  endfunction

  function automatic int draw_count();
    return int'($urandom_range(1, 40));
  endfunction

  // Levels at distinct random bits of one word
  task automatic put_word_levels(int side, longint word_key, int levels);
    bit used[int];
    int placed = 0;
    while (placed < levels) begin
      int bit_index = int'($urandom_range(0, 63));
      if (used.exists(bit_index) || window_model[side].exists(word_key + bit_index)) continue;
      used[bit_index] = 1;
      put_level(side, word_key + bit_index, draw_qty(), draw_count());
      placed++;
    end
  endtask

  task automatic put_overflow_levels(int side, longint low, longint span, int levels);
    int placed = 0;
    while (placed < levels) begin
      longint key = low + longint'($urandom_range(0, int'(span) - 1));
      if (overflow_model[side].exists(key)) continue;
      put_overflow(side, key, draw_qty(), draw_count());
      placed++;
    end
  endtask

  task automatic run_slides(bit timed, string label);
    foreach (slides[i]) begin
      start_slide(i);
      next_cycle();
    end
    wait_idle(20000);
    report_times(timed, label);
  endtask

  // Kept levels and deeper overflow levels around a spill of one side
  task automatic surround_spill(int side, longint anchor, longint target);
    put_level(side, anchor + 333, draw_qty(), draw_count());
    put_level(side, target + Window - 1 - 64, draw_qty(), draw_count());
    put_overflow_levels(side, anchor + Window + 200, 400, 3);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic case_spill_one_word(int levels);
    longint anchor = 64_000;
    longint target = anchor - 2 * Word;
    begin_case($sformatf("spill1w_%0d", levels));
    surround_spill(4, anchor, target);
    put_word_levels(4, anchor + Window - Word, levels);
    slides.push_back(new_slide(4, anchor, target));
    run_slides(1'b1, "");
    end_case();
  endtask

  task automatic case_spill_words(int levels, int words);
    longint anchor = -64 * 700;
    longint target = anchor - 8 * Word;
    begin_case($sformatf("spill%0dw_%0d", words, levels));
    surround_spill(9, anchor, target);
    for (int w = 0; w < words; w++) begin
      put_word_levels(9, anchor + Window - (2 * w + 1) * Word, levels / words +
                      ((w < levels % words) ? 1 : 0));
    end
    slides.push_back(new_slide(9, anchor, target));
    run_slides(1'b1, "");
    end_case();
  endtask

  task automatic case_restore(int levels, int words);
    longint anchor = 128_000;
    longint target = anchor + 4 * Word;
    begin_case($sformatf("restore%0dw_%0d", words, levels));
    put_level(12, anchor + 4 * Word + 17, draw_qty(), draw_count());
    put_level(12, anchor + 2_000, draw_qty(), draw_count());
    put_overflow_levels(12, target + Window, 300, 3);
    for (int w = 0; w < words; w++) begin
      int count = levels / words + ((w < levels % words) ? 1 : 0);
      put_overflow_levels(12, anchor + Window + w * Word, Word, count);
    end
    slides.push_back(new_slide(12, anchor, target));
    run_slides(1'b1, "");
    end_case();
  endtask

  // The trigger's level shares its slot with a leaving level
  task automatic case_spill_write();
    longint anchor = 64_000;
    longint target = anchor - 2 * Word;
    slide_t slide;
    begin_case("spill_write");
    surround_spill(6, anchor, target);
    put_level(6, anchor + Window - 100, 555, 5);
    put_word_levels(6, anchor + Window - Word, 2);
    slide = new_slide(6, anchor, target);
    slide.write_valid = 1'b1;
    slide.write = '{key: key_t'(anchor - 100), qty: 777, count: 7};
    slides.push_back(slide);
    run_slides(1'b1, "");
    end_case();
  endtask

  // The trigger removes two leaving levels in S+4, through both slots
  task automatic case_trigger_removal();
    longint anchor = 64_000;
    longint target = anchor - 2 * Word;
    slide_t slide;
    begin_case("trigger_writes");
    surround_spill(8, anchor, target);
    put_level(8, anchor + Window - 3, 11, 1);
    put_level(8, anchor + Window - 70, 22, 2);
    put_word_levels(8, anchor + Window - Word, 2);
    slide = new_slide(8, anchor, target);
    slide.remove_a = anchor + Window - 3;
    slide.remove_b = anchor + Window - 70;
    slides.push_back(slide);
    run_slides(1'b1, "");
    end_case();
  endtask

  // The event before the trigger creates a level in an empty leaving word,
  // and its write lands in S+5
  task automatic case_late_level();
    longint anchor = 64_000;
    longint target = anchor - 3 * Word;
    slide_t slide;
    begin_case("late_level");
    surround_spill(10, anchor, target);
    put_word_levels(10, anchor + Window - Word, 2);
    slide = new_slide(10, anchor, target);
    slide.add_valid = 1'b1;
    slide.add = '{key: key_t'(anchor + Window - 2 * Word + 5), qty: 4321, count: 3};
    slides.push_back(slide);
    run_slides(1'b1, "");
    end_case();
  endtask

  // A spill of one side and a restore of the other side of one book
  task automatic case_both_sides();
    longint bid_anchor = -64 * 900;
    longint ask_anchor = 64 * 800;
    begin_case("both_sides");
    surround_spill(4, bid_anchor, bid_anchor - 3 * Word);
    put_word_levels(4, bid_anchor + Window - Word, 2);
    put_word_levels(4, bid_anchor + Window - 3 * Word, 2);
    put_overflow_levels(5, ask_anchor + Window, 3 * Word, 4);
    slides.push_back(new_slide(4, bid_anchor, bid_anchor - 3 * Word));
    slides.push_back(new_slide(5, ask_anchor, ask_anchor + 3 * Word));
    run_slides(1'b1, "");
    end_case();
  endtask

  // Four sides at once share the ports
  task automatic case_four_sides();
    begin_case("four_sides");
    for (int s = 0; s < 4; s++) begin
      longint anchor = 64 * (300 + 100 * s);
      if (s % 2 == 0) begin
        put_word_levels(16 + s, anchor + Window - Word, 4);
        slides.push_back(new_slide(16 + s, anchor, anchor - 2 * Word));
      end else begin
        put_overflow_levels(16 + s, anchor + Window, 2 * Word, 4);
        slides.push_back(new_slide(16 + s, anchor, anchor + 2 * Word));
      end
    end
    run_slides(1'b1, " shared");
    end_case();
  endtask

  // Another book fills the store to its last entries, and the spill keeps
  // its deepest levels
  task automatic case_full_store(int free_entries, int levels);
    longint anchor = 64_000;
    longint target = anchor - 4 * Word;
    begin_case($sformatf("full_%0dfree_%0d", free_entries, levels));
    put_overflow_levels(30, 1_000_000, 10_000, OvfEntries - free_entries);
    put_word_levels(4, anchor + Window - Word, levels / 2);
    put_word_levels(4, anchor + Window - 3 * Word, levels - levels / 2);
    slides.push_back(new_slide(4, anchor, target));
    run_slides(1'b0, "");
    end_case();
  endtask

  // Two slides of one book that both lose levels are reported once each
  task automatic case_full_two_slides();
    longint anchor = 64_000;
    longint target = anchor - 4 * Word;
    begin_case("full_two_slides");
    put_overflow_levels(30, 1_000_000, 10_000, OvfEntries);
    put_word_levels(4, anchor + Window - Word, 2);
    put_word_levels(5, anchor + Window - Word, 3);
    slides.push_back(new_slide(4, anchor, target));
    slides.push_back(new_slide(5, anchor, target));
    run_slides(1'b0, "");
    end_case();
  endtask

  // Slides past a whole window
  task automatic case_far(bit better);
    longint anchor = 64 * 2_000;
    longint target = better ? anchor - 70 * Word : anchor + 70 * Word;
    begin_case(better ? "far_spill" : "far_restore");
    if (better) begin
      for (int w = 0; w < 8; w++) put_word_levels(20, anchor + w * 8 * Word, 3);
    end else begin
      put_overflow_levels(20, target, Window, 12);
      put_overflow_levels(20, target + Window, 500, 2);
    end
    slides.push_back(new_slide(20, anchor, target));
    run_slides(1'b0, "");
    end_case();
  endtask

  // Other books change levels below their ladders in every even cycle, so
  // every slot A read takes a bank from the engine's level reads
  task automatic case_under_events();
    begin_case("under_events");
    for (int s = 0; s < 4; s++) begin
      anchor_model[24 + s] = 64 * (100 + 50 * s);
      traffic_sides.push_back(24 + s);
    end
    put_word_levels(4, 64_000 + Window - Word, 2);
    put_word_levels(4, 64_000 + Window - 2 * Word, 2);
    put_overflow_levels(7, 64 * 900 + Window, 2 * Word, 4);
    slides.push_back(new_slide(4, 64_000, 64_000 - 2 * Word));
    slides.push_back(new_slide(7, 64 * 900, 64 * 900 + 2 * Word));
    traffic_percent = 100;
    run_slides(1'b1, " under events");
    traffic_percent = 0;
    end_case();
  endtask

  // ---------------------------------------------------------------------------
  // Random cases
  // ---------------------------------------------------------------------------
  task automatic case_random(int index);
    int sides[$];
    begin_case($sformatf("random_%0d", index));
    stall_percent = int'($urandom_range(0, 40));
    while (sides.size() < int'($urandom_range(1, 4))) begin
      int side = int'($urandom_range(0, NumBookSides - 1));
      bit dup = 1'b0;
      foreach (sides[i]) if (sides[i] == side) dup = 1'b1;
      if (!dup) sides.push_back(side);
    end
    foreach (sides[i]) begin
      longint anchor = Word * longint'($signed($urandom_range(0, 4000)) - 2000);
      int words = ($urandom_range(0, 9) == 0) ? int'($urandom_range(9, 70)) :
                                                  int'($urandom_range(1, 8));
      bit better = $urandom_range(0, 1);
      longint target = better ? anchor - words * Word : anchor + words * Word;
      slide_t slide;
      int levels = int'($urandom_range(0, 12));
      for (int l = 0; l < levels; l++) begin
        longint low = better ? ((words >= 64) ? anchor : target + Window) : target;
        longint span = anchor + Window - low;
        longint key;
        if (span <= 0) break;
        if (better && ($urandom_range(0, 2) == 0)) begin
          low = anchor;
          span = Window;
        end
        key = low + longint'($urandom_range(0, int'(span) - 1));
        if (!window_model[sides[i]].exists(key)) put_level(sides[i], key, draw_qty(), draw_count());
      end
      // No level can be better than the new window, because the touch is
      put_overflow_levels(sides[i], (!better && (target > anchor + Window)) ? target :
                          anchor + Window, (words + 4) * Word, int'($urandom_range(0, 10)));
      slide = new_slide(sides[i], anchor, target);
      if (better && ($urandom_range(0, 1) == 1)) begin
        longint reach = (words * Word < Window) ? words * Word : Window;
        slide.write_valid = 1'b1;
        slide.write = '{key: key_t'(target + longint'($urandom_range(0, int'(reach) - 1))),
                        qty: qty_t'(draw_qty()), count: count_t'(draw_count())};
      end
      if (better && ($urandom_range(0, 2) == 0)) begin
        level_t window[longint];
        window = window_model[sides[i]];
        foreach (window[key]) begin
          if ((key >= target + Window) && (slide.remove_a == 0)) slide.remove_a = key;
          else if ((key >= target + Window) && (slide.remove_b == 0)) slide.remove_b = key;
        end
      end
      slides.push_back(slide);
    end
    for (int s = 0; s < NumBookSides; s++) begin
      bit sliding = 1'b0;
      foreach (sides[i]) if (sides[i] == s) sliding = 1'b1;
      if (!sliding && ($urandom_range(0, 7) == 0)) begin
        anchor_model[s] = Word * longint'($signed($urandom_range(0, 4000)) - 2000);
        traffic_sides.push_back(s);
      end
    end
    traffic_percent = int'($urandom_range(0, 100));
    run_slides(1'b0, (stall_percent != 0) ? $sformatf(" stalls %0d%%", stall_percent) : "");
    traffic_percent = 0;
    stall_percent = 0;
    end_case();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int randoms;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("randoms=%d", randoms)) randoms = 40;
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");

    for (int n = 1; n <= 8; n++) case_spill_one_word(n);
    case_spill_words(4, 2);
    case_spill_words(4, 3);
    case_spill_words(4, 4);
    case_spill_words(8, 4);
    for (int n = 1; n <= 8; n++) case_restore(n, (n + 1) / 2);
    case_restore(4, 4);
    case_spill_write();
    case_trigger_removal();
    case_late_level();
    case_both_sides();
    case_four_sides();
    case_full_store(2, 6);
    case_full_store(0, 3);
    case_full_two_slides();
    case_far(1'b1);
    case_far(1'b0);
    case_under_events();
    for (int i = 0; i < randoms; i++) case_random(i);

    $display("move: seed %0d done", seed);
    $display("move: %0d passed, %0d failed", passed, failed);
    $finish;
  end
