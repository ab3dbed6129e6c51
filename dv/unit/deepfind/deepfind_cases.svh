// =============================================================================
// deepfind_cases.svh : directed and random find-next cases
// =============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
function automatic longint word_key(longint anchor, int rel_word, int bit_index);
  return anchor + longint'(rel_word * LeafBits + bit_index);
endfunction

task automatic add_keys(int side, longint anchor, longint keys[$]);
  foreach (keys[i]) add_key(side, anchor, keys[i]);
endtask

// Keys around every level of a list, with the window edges
function automatic void around(longint anchor, longint keys[$], ref longint starts[$]);
  starts.delete();
  starts.push_back(anchor);
  starts.push_back(anchor + 4095);
  foreach (keys[i]) begin
    starts.push_back(keys[i] - 1);
    starts.push_back(keys[i]);
    starts.push_back(keys[i] + 1);
  end
endfunction

// ---------------------------------------------------------------------------
// Directed cases
// ---------------------------------------------------------------------------
task automatic case_empty_side();
  longint anchor;
  longint starts[$];
  begin_case("empty_side");
  anchor = 64 * 1000;
  empty_side(3);
  starts = '{anchor, anchor + 1, anchor + 63, anchor + 64, anchor + 2000, anchor + 4095};
  search_each(3, anchor, starts);
endtask

task automatic case_one_level();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("one_level");
  anchor = -64 * 5000;
  keys   = '{anchor + 700};
  add_keys(4, anchor, keys);
  around(anchor, keys, starts);
  starts.push_back(anchor + 600);
  starts.push_back(anchor + 4000);
  search_each(4, anchor, starts);
endtask

task automatic case_start_word_only();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("start_word_only");
  anchor = 0;
  keys   = '{anchor + 130, anchor + 131, anchor + 140, anchor + 191};
  add_keys(5, anchor, keys);
  around(anchor, keys, starts);
  starts.push_back(anchor + 128);
  search_each(5, anchor, starts);
endtask

task automatic case_start_and_next_word();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("start_and_next_word");
  anchor = 64 * 77;
  keys = '{anchor + 650, anchor + 660, anchor + 832, anchor + 840, anchor + 850, anchor + 895,
           anchor + 1300};
  add_keys(6, anchor, keys);
  around(anchor, keys, starts);
  starts.push_back(anchor + 640);
  starts.push_back(anchor + 700);
  search_each(6, anchor, starts);
endtask

task automatic case_dense_word();
  longint anchor;
  longint starts[$];
  begin_case("dense_word");
  anchor = 64 * 3;
  set_word(7, 8, '1);
  set_word(7, 9, 64'h8000_0000_0000_0001);
  set_word(7, 10, 64'h0101_0101_0101_0101);
  for (int i = 0; i < 64; i += 3) starts.push_back(word_key(anchor, 5, i));
  starts.push_back(word_key(anchor, 6, 0));
  starts.push_back(word_key(anchor, 6, 63));
  starts.push_back(word_key(anchor, 7, 20));
  search_each(7, anchor, starts);
endtask

task automatic case_far_words();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("far_words");
  anchor = 64 * 64 * 50;
  keys = '{word_key(anchor, 0, 3), word_key(anchor, 1, 10), word_key(anchor, 62, 7),
           word_key(anchor, 63, 60)};
  add_keys(8, anchor, keys);
  around(anchor, keys, starts);
  starts.push_back(word_key(anchor, 2, 0));
  starts.push_back(word_key(anchor, 40, 5));
  search_each(8, anchor, starts);
endtask

// Even words hold bits 0, 1 and 63, every fourth word bit 31
task automatic case_word_boundaries();
  longint anchor;
  longint starts[$];
  begin_case("word_boundaries");
  anchor = 64 * 123456;
  for (int word = 0; word < LeafWords; word++) begin
    leaf_bits_t value;
    value = '0;
    if (word % 2 == 0) value = 64'h8000_0000_0000_0003;
    if (word % 4 == 1) value = 64'h0000_0000_8000_0000;
    set_word(9, deepfind_model::physical_word(anchor, word), value);
  end
  for (int word = 0; word < LeafWords; word++) begin
    starts.push_back(word_key(anchor, word, 0) - 1);
    starts.push_back(word_key(anchor, word, 0));
    starts.push_back(word_key(anchor, word, 1));
    starts.push_back(word_key(anchor, word, 62));
    starts.push_back(word_key(anchor, word, 63));
  end
  search_each(9, anchor, starts);
endtask

// One store content searched against anchors whose windows wrap the store
task automatic case_wrapping_window();
  longint base;
  longint starts[$];
  begin_case("wrapping_window");
  base = 64 * 64 * 7;
  for (int word = 56; word < 64; word++) set_word(10, word, leaf_bits_t'(word) << (word % 50));
  for (int word = 0; word < 3; word++) set_word(10, word, 64'h0000_0010_0000_0001 << word);
  for (int anchor_word = 54; anchor_word < 64 + 3; anchor_word++) begin
    longint anchor;
    anchor = base + 64 * anchor_word;
    starts.delete();
    for (int word = 0; word < 12; word++) begin
      starts.push_back(word_key(anchor, word, 0));
      starts.push_back(word_key(anchor, word, 33));
    end
    for (int word = 52; word < LeafWords; word++) starts.push_back(word_key(anchor, word, 5));
    search_each(10, anchor, starts);
  end
endtask

task automatic case_below_window();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("below_window");
  anchor = 64 * 900;
  keys   = '{anchor, anchor + 5, anchor + 70, anchor + 2000};
  add_keys(11, anchor, keys);
  starts = '{anchor - 1, anchor - 63, anchor - 64, anchor - 5000};
  search_each(11, anchor, starts);
endtask

task automatic case_window_end();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("window_end");
  anchor = -64 * 33;
  keys   = '{anchor + 4032, anchor + 4090, anchor + 4095};
  add_keys(12, anchor, keys);
  starts = '{anchor + 4031, anchor + 4089, anchor + 4094, anchor + 4095, anchor + 4096,
             anchor + 4097, anchor + 4159, anchor + 5000, anchor + 100000};
  search_each(12, anchor, starts);
endtask

// Anchors at the ends of the key range, where a start key less the anchor
// passes the key range. The lowest anchor is floor64(-2^31) - 320 and the
// highest floor64(2^31) - 320.
task automatic case_key_extremes();
  longint anchor;
  longint keys[$];
  longint starts[$];
  begin_case("key_extremes");
  anchor = -(longint'(1) << 31) - 320;
  empty_side(0);
  keys = '{anchor + 320, anchor + 1000, anchor + 4095};
  add_keys(0, anchor, keys);
  around(anchor, keys, starts);
  starts.push_back((longint'(1) << 31) - 1);
  starts.push_back(longint'(1) << 31);
  starts.push_back(-(longint'(1) << 31) + 1);
  search_each(0, anchor, starts);

  anchor = (longint'(1) << 31) - 320;
  empty_side(1);
  keys = '{anchor + 100, anchor + 319, anchor + 320};
  add_keys(1, anchor, keys);
  around(anchor, keys, starts);
  starts.push_back(-(longint'(1) << 31));
  starts.push_back(-(longint'(1) << 31) + 1);
  search_each(1, anchor, starts);
endtask

// Eight sides of different content, one search a cycle, then one every
// other cycle
task automatic case_sides_every_cycle();
  longint anchors[8];
  begin_case("sides_every_cycle");
  for (int i = 0; i < 8; i++) begin
    int side;
    side = 16 + i;
    anchors[i] = 64 * longint'(1000 * i + 17);
    for (int j = 0; j <= i; j++) begin
      add_key(side, anchors[i], anchors[i] + longint'(37 * j * j + 11 * i));
    end
  end
  for (int gap = 1; gap <= 2; gap++) begin
    for (int n = 0; n < 400; n++) begin
      int i;
      i = n % 8;
      next_cycle();
      put_search(16 + i, anchors[i] + longint'((n * 29) % 300), anchors[i], n[0]);
      if (gap == 2) next_cycle();
    end
    drain();
  end
endtask

// A search meets a leaf update placed offset cycles before or after it
task automatic race_one(int offset, int kind, int search_word);
  longint anchor;
  int     side;
  int     target;
  side   = 13;
  anchor = 64 * 64 * 3 + 64 * 40;

  // Words 3, 10 and 20 of the window are occupied
  empty_side(side);
  add_key(side, anchor, word_key(anchor, 3, 17));
  add_key(side, anchor, word_key(anchor, 3, 40));
  add_key(side, anchor, word_key(anchor, 10, 2));
  add_key(side, anchor, word_key(anchor, 10, 9));
  add_key(side, anchor, word_key(anchor, 20, 50));
  add_key(side, anchor, word_key(anchor, 31, 1));
  idle(2);

  for (int step = -2; step <= 2; step++) begin
    next_cycle();
    if (step == offset) begin
      case (kind)
        0: begin
          target = deepfind_model::physical_word(anchor, 3);
          put_write(side, target, model.word_value(side, target) | 64'h0000_0100_0000_0000);
        end
        1: put_write(side, deepfind_model::physical_word(anchor, 6), 64'h0000_0000_0000_1000);
        2: put_write(side, deepfind_model::physical_word(anchor, 15), 64'h0010_0000_0000_0000);
        3: put_write(side, deepfind_model::physical_word(anchor, 10), '0);
        4: put_clear(side, leaf_bits_t'(1) << deepfind_model::physical_word(anchor, 10));
        5: begin
          target = deepfind_model::physical_word(anchor, 10);
          put_write(side, target, 64'h0000_0000_0000_0001);
        end
        6: put_write(side ^ 1, deepfind_model::physical_word(anchor, 6), 64'h0000_0000_0000_1000);
        7: put_clear(side, leaf_bits_t'(1) << deepfind_model::physical_word(anchor, 3));
        default: ;
      endcase
    end
    if (step == 0) put_search(side, word_key(anchor, search_word, 1), anchor, 1'b0);
  end
  drain();
endtask

task automatic case_write_in_search();
  begin_case("write_in_search");
  for (int kind = 0; kind < 8; kind++) begin
    for (int offset = -2; offset <= 2; offset++) begin
      race_one(offset, kind, 3);
      race_one(offset, kind, 2);
    end
  end
endtask

// Reset with searches in flight drops them and empties the summary, while the
// leaf words keep their old bits. A search follows in the first cycle after
// reset.
task automatic case_reset_in_flight();
  longint anchor;
  begin_case("reset_in_flight");
  anchor = 64 * 4321;
  add_key(14, anchor, anchor + 100);
  add_key(14, anchor, anchor + 101);
  add_key(14, anchor, anchor + 900);
  for (int n = 0; n < 3; n++) begin
    next_cycle();
    put_search(14, anchor + longint'(n), anchor, 1'b0);
  end

  next_cycle();
  rst_n = 1'b0;
  pending.delete();
  model.clear_all();
  idle(3);

  next_cycle();
  rst_n = 1'b1;
  put_search(14, anchor, anchor, 1'b1);
  next_cycle();
  put_search(14, anchor + 99, anchor, 1'b0);
  drain();

  add_key(14, anchor, anchor + 900);
  search_one(14, anchor + 99, anchor, 1'b0);
  drain();
endtask

task automatic run_directed();
  case_empty_side();
  case_one_level();
  case_start_word_only();
  case_start_and_next_word();
  case_dense_word();
  case_far_words();
  case_word_boundaries();
  case_wrapping_window();
  case_below_window();
  case_window_end();
  case_key_extremes();
  case_sides_every_cycle();
  case_write_in_search();
  case_reset_in_flight();
endtask

// ---------------------------------------------------------------------------
// Random case
// ---------------------------------------------------------------------------
// A few sides are kept busy so that words fill and empty. Each side has its
// own fill profile and an anchor that moves now and then.
localparam int RandomSides = 6;

int     random_side[RandomSides];
longint random_anchor[RandomSides];
int     random_profile[RandomSides];

function automatic longint random_window_key(int index, int spread);
  longint rel;
  case (random_profile[index])
    0: rel = longint'($urandom_range(0, 4095));
    1: rel = longint'($urandom_range(0, 191));
    2: rel = longint'(64 * $urandom_range(0, 63) + $urandom_range(0, 3));
    default: rel = longint'($urandom_range(3900, 4095));
  endcase
  if (spread != 0) rel = longint'($urandom_range(0, 4095));
  return random_anchor[index] + rel;
endfunction

function automatic void random_update(int index);
  int         side;
  longint     rel;
  int         word;
  leaf_bits_t value;
  int         pick;
  side = random_side[index];
  pick = $urandom_range(0, 99);
  rel  = random_window_key(index, 0) - random_anchor[index];
  word = deepfind_model::physical_word(random_anchor[index], int'(rel >>> LeafBitW));
  value = model.word_value(side, word);
  if (pick < 70) begin
    value[rel&63] = !value[rel&63];
    put_write(side, word, value);
  end else if (pick < 80) begin
    put_write(side, word, '0);
  end else if (pick < 90) begin
    put_write(side, word, {$urandom(), $urandom()} & {$urandom(), $urandom()} &
                              {$urandom(), $urandom()});
  end else begin
    leaf_bits_t mask;
    mask = '0;
    for (int i = 0; i < 3; i++) mask[$urandom_range(0, 63)] = 1'b1;
    put_clear(side, mask);
  end
endfunction

function automatic void random_search(int index);
  int     side;
  longint anchor;
  longint key;
  int     pick;
  side   = random_side[index];
  anchor = random_anchor[index];
  pick   = $urandom_range(0, 99);
  if (pick < 45) begin
    key = random_window_key(index, 0) + longint'($urandom_range(0, 2)) - 1;
  end else if (pick < 65) begin
    key = anchor + longint'(64 * $urandom_range(0, 64)) - longint'($urandom_range(0, 1));
  end else if (pick < 90) begin
    key = random_window_key(index, 1);
  end else if (pick < 95) begin
    key = anchor - longint'($urandom_range(1, 5000));
  end else begin
    key = anchor + 4095 + longint'($urandom_range(0, 3000));
  end
  put_search(side, key, anchor, 1'($urandom_range(0, 1)));
endfunction

function automatic void random_setup(int index);
  random_profile[index] = $urandom_range(0, 3);
  random_anchor[index]  = 64 * (longint'($urandom_range(0, 2 ** 24)) - 2 ** 23);
endfunction

task automatic run_random(int cycles);
  begin_case("random");
  for (int i = 0; i < RandomSides; i++) begin
    bit taken;
    do begin
      random_side[i] = $urandom_range(0, NumBookSides - 1);
      taken = 1'b0;
      for (int j = 0; j < i; j++) if (random_side[j] == random_side[i]) taken = 1'b1;
    end while (taken);
    random_setup(i);
  end

  for (int n = 0; n < cycles; n++) begin
    next_cycle();
    if ($urandom_range(0, 9999) == 0) random_setup($urandom_range(0, RandomSides - 1));
    if ($urandom_range(0, 99) < 40) random_update($urandom_range(0, RandomSides - 1));
    if ($urandom_range(0, 99) < 60) random_search($urandom_range(0, RandomSides - 1));
  end
endtask
