// =============================================================================
// levelpipe_find_cases.svh : directed find-next cases
// =============================================================================

// ---------------------------------------------------------------------------
// Searches per side
// ---------------------------------------------------------------------------
longint side_searches[NumBookSides];

always @(posedge clk) begin
  if (rst_n && find_valid) side_searches[find_side]++;
end

// A side whose levels all fit in the ladder has nothing below its horizon, so
// once it is idle its refill must stop searching.
task automatic check_side_quiet(int book, int side, int cycles);
  int     bs;
  longint start_count;

  bs = 2 * book + side;
  wait_idle(60);
  if (model.level_total(bs) > LadderDepth) begin
    failed++;
    $display("ERROR cycle %0d: side %0d holds %0d levels, too many for the quiet check", cycle, bs,
             model.level_total(bs));
    return;
  end
  start_count = side_searches[bs];
  repeat (cycles) @(posedge clk);
  if (side_searches[bs] == start_count) begin
    passed++;
  end else begin
    failed++;
    $display("ERROR cycle %0d: side %0d holds %0d levels and searched %0d times while idle", cycle,
             bs, model.level_total(bs), side_searches[bs] - start_count);
  end
endtask

// ---------------------------------------------------------------------------
// Levels only in the anchor word
// ---------------------------------------------------------------------------
// The side is anchored by a level in word 5, then filled with more levels
// than the ladder holds inside word 0 of the window. Once the word 5 level is
// deleted, every refill search starts in the anchor word and finds no later
// non-empty word, so the second leaf read must be ignored.
task automatic test_find_anchor_word(int book, int side);
  int     bs;
  longint first;
  longint anchor;

  bs     = 2 * book + side;
  first  = 64 * 1000 + 17;
  anchor = 64 * 1000 - longint'(AnchorOffset);

  gen_add(book, side, first, 5);
  for (int i = 0; i < LadderDepth + 8; i++) begin
    gen_add(book, side, anchor + longint'(i), 10 + i);
  end
  wait_idle(40);

  gen_delete(book, side, first, 0);
  wait_idle(40);

  for (int i = 0; i < 12; i++) begin
    longint key;
    void'(best_key(bs, key));
    wait_for_room();
    gen_delete(book, side, key, 0);
  end
  check_side_quiet(book, side, 200);

  // Fresh levels at the deep end of the same word, after the deletes
  for (int i = 0; i < 6; i++) begin
    gen_add(book, side, anchor + 60 - longint'(i), 3);
  end
  for (int i = 0; i < 12; i++) begin
    longint key;
    void'(best_key(bs, key));
    wait_for_room();
    gen_delete(book, side, key, 0);
  end
  check_side_quiet(book, side, 200);

  gen_clear(book);
  wait_idle(40);
endtask

// ---------------------------------------------------------------------------
// Refill across leaf words left over from a clear
// ---------------------------------------------------------------------------
// A clear empties the side by its summary bits alone, so the leaf words keep
// their old bits. The side is then refilled with a different pattern in the
// same words and drained, so a search that trusts a stale word returns keys
// the model does not hold.
task automatic test_find_after_clear(int book, int side);
  int     bs;
  longint base;

  bs   = 2 * book + side;
  base = 64 * 3000 + 5;

  for (int i = 0; i < LadderDepth + 30; i++) begin
    gen_add(book, side, base + longint'(i * 3), 7);
  end
  wait_idle(40);
  gen_clear(book);
  wait_idle(40);

  for (int i = 0; i < LadderDepth + 10; i++) begin
    gen_add(book, side, base + 1 + longint'(i * 5), 9);
  end
  wait_idle(40);
  for (int i = 0; i < LadderDepth + 10; i++) begin
    longint key;
    void'(best_key(bs, key));
    wait_for_room();
    gen_delete(book, side, key, 0);
  end
  check_side_quiet(book, side, 200);
endtask
