// =============================================================================
// ladder_model.cpp : ladder reference model and pass generator
// =============================================================================

#include <svdpi.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <vector>

namespace {

// -----------------------------------------------------------------------------
// Sizes and encodings
// -----------------------------------------------------------------------------
constexpr int kBooks = 16;
constexpr int kBookSides = 2 * kBooks;
constexpr int kDepth = 34;
constexpr int64_t kKeyMin = -(int64_t(1) << 32);
constexpr int64_t kKeyMax = (int64_t(1) << 32) - 1;
constexpr int64_t kQtyMod = int64_t(1) << 32;
constexpr uint32_t kCountMask = 0xFFFF;

enum Kind { kNone = 0, kEvent = 1, kAppend = 2, kClear = 3 };

struct Level {
  int64_t key;
  uint32_t qty;
  uint32_t count;
};

struct Change {
  bool valid = false;
  int64_t key = 0;
  int64_t dqty = 0;
  int dcount = 0;
};

struct ChangeResult {
  bool valid = false;
  bool in_ladder = false;
  bool created = false;
  bool emptied = false;
  bool qty_wrap = false;
  uint32_t qty = 0;
  uint32_t count = 0;
};

struct Append {
  int64_t search_key = 0;
  int num = 0;
  bool exhausted = false;
  Level level[2] = {{0, 0, 0}, {0, 0, 0}};
};

struct Op {
  int kind = kNone;
  int book = 0;
  int side = 0;
  Change change[2];
  Append append;
};

// -----------------------------------------------------------------------------
// Reference ladder
// -----------------------------------------------------------------------------
struct Ladder {
  std::vector<Level> entries;
  bool horizon_inf = true;
  int64_t horizon = 0;

  void clear() {
    entries.clear();
    horizon_inf = true;
  }

  bool within(int64_t key) const { return horizon_inf || key <= horizon; }

  ChangeResult apply(const Change& change) {
    ChangeResult result;
    if (!change.valid) return result;
    result.valid = true;
    if (!within(change.key)) return result;
    result.in_ladder = true;

    auto it = std::lower_bound(entries.begin(), entries.end(), change.key,
                               [](const Level& level, int64_t key) { return level.key < key; });
    if (it != entries.end() && it->key == change.key) {
      int64_t sum = int64_t(it->qty) + change.dqty;
      result.qty_wrap = sum >= kQtyMod;
      uint32_t qty = uint32_t(uint64_t(sum) & 0xFFFFFFFFu);
      uint32_t count = uint32_t(int64_t(it->count) + change.dcount) & kCountMask;
      if (count == 0) {
        entries.erase(it);
        result.emptied = true;
      } else {
        it->qty = qty;
        it->count = count;
        result.qty = qty;
        result.count = count;
      }
      return result;
    }

    Level level{change.key, uint32_t(uint64_t(change.dqty) & 0xFFFFFFFFu), 1};
    entries.insert(it, level);
    result.created = true;
    result.qty = level.qty;
    result.count = 1;
    if (int(entries.size()) > kDepth) {
      entries.pop_back();
      horizon_inf = false;
      horizon = entries.back().key;
    }
    return result;
  }

  bool append_levels(const Append& append) {
    if (horizon_inf || horizon != append.search_key) return false;
    int room = kDepth - int(entries.size());
    int take = std::min(append.num, room);
    for (int i = 0; i < take; i++) entries.push_back(append.level[i]);
    if (take == append.num && append.exhausted) {
      horizon_inf = true;
    } else if (take > 0) {
      horizon = append.level[take - 1].key;
    }
    return true;
  }
};

// Full side as the level store would hold it, used to make passes
struct BookSide {
  std::map<int64_t, Level> levels;

  void apply(const Change& change) {
    if (!change.valid) return;
    auto it = levels.find(change.key);
    if (it == levels.end()) {
      levels[change.key] = Level{change.key, uint32_t(uint64_t(change.dqty) & 0xFFFFFFFFu), 1};
      return;
    }
    it->second.qty = uint32_t(uint64_t(int64_t(it->second.qty) + change.dqty) & 0xFFFFFFFFu);
    it->second.count = uint32_t(int64_t(it->second.count) + change.dcount) & kCountMask;
    if (it->second.count == 0) levels.erase(it);
  }
};

struct Expect {
  bool valid = false;
  Op op;
  bool committed = false;
  bool append_accepted = false;
  ChangeResult change[2];
  bool top_valid[2] = {false, false};
  Level top[2] = {{0, 0, 0}, {0, 0, 0}};
  int status_count = 0;
  bool status_inf = true;
  int64_t status_horizon = 0;
};

// -----------------------------------------------------------------------------
// Generator state
// -----------------------------------------------------------------------------
enum Mode { kModeSingle, kModeAlternate, kModeRandom, kModes };

struct State {
  std::mt19937_64 rng;
  Ladder ladder[kBookSides];
  BookSide book[kBookSides];
  int64_t center[kBookSides];
  int64_t spread[kBookSides];
  size_t target[kBookSides];
  Expect expect;
  bool next_valid = false;
  int next_book = 0;
  int mode = kModeSingle;
  int mode_left = 0;
  int focus[2] = {0, 1};
  int focus_turn = 0;
  long cycle = 0;
  long passes = 0;
  long invariant_errors = 0;
  long messages = 0;
  long stats[16] = {0};
};

State g;

enum Stat {
  kStatFallOff, kStatAppendTaken, kStatAppendStale, kStatAppendPartial, kStatEmptied,
  kStatWrap, kStatClear, kStatUncommitted, kStatBeyond, kStatModify, kStatFull, kStatExhausted,
  kStatExtremeKey, kStatTwoAtFull, kStats
};

const char* const kStatNames[kStats] = {
  "fall_off", "append_taken", "append_stale", "append_partial", "emptied", "qty_wrap",
  "clear", "uncommitted", "beyond_horizon", "modify", "ladder_full", "exhausted", "extreme_key",
  "two_changes_at_full"
};

uint64_t rand_below(uint64_t bound) { return bound ? g.rng() % bound : 0; }
bool chance(int percent) { return int(rand_below(100)) < percent; }

int64_t clamp_key(int64_t key) { return std::max(kKeyMin, std::min(kKeyMax, key)); }

void pick_region(int bs) {
  static const int64_t kCenters[] = {0, kKeyMin + 20, kKeyMax - 20, int64_t(1) << 31,
                                     -(int64_t(1) << 31), 1000, -1000};
  int pick = int(rand_below(sizeof(kCenters) / sizeof(kCenters[0]) + 1));
  g.center[bs] = pick < int(sizeof(kCenters) / sizeof(kCenters[0]))
                     ? kCenters[pick]
                     : int64_t(rand_below(uint64_t(1) << 33)) + kKeyMin;
  static const int64_t kSpreads[] = {40, 64, 120, 300};
  g.spread[bs] = kSpreads[rand_below(4)];
  g.target[bs] = size_t(8 + rand_below(uint64_t(g.spread[bs]) / 2));
}

int64_t near_key(int bs) {
  int64_t offset = int64_t(rand_below(uint64_t(g.spread[bs]))) - g.spread[bs] / 4;
  return clamp_key(g.center[bs] + offset);
}

uint32_t random_qty() {
  switch (rand_below(8)) {
    case 0: return uint32_t(0xFFFFFFFFu - rand_below(4));
    case 1: return uint32_t(0x80000000u + rand_below(1000));
    case 2: return uint32_t(rand_below(uint64_t(1) << 32));
    default: return uint32_t(1 + rand_below(1000));
  }
}

// A held or stored level of the side, biased towards the best keys
bool pick_level(int bs, Level* level) {
  const auto& levels = g.book[bs].levels;
  if (levels.empty()) return false;
  size_t index = chance(60) ? rand_below(std::min<size_t>(levels.size(), 4))
                            : rand_below(levels.size());
  auto it = levels.begin();
  std::advance(it, index);
  *level = it->second;
  return true;
}

void reset_all() {
  for (int bs = 0; bs < kBookSides; bs++) {
    g.ladder[bs].clear();
    g.book[bs].levels.clear();
    pick_region(bs);
  }
  g.expect = Expect();
  g.next_valid = false;
}

// -----------------------------------------------------------------------------
// Pass generation
// -----------------------------------------------------------------------------
Change add_change(int64_t key) {
  Change change;
  change.valid = true;
  change.key = key;
  change.dqty = int64_t(random_qty());
  change.dcount = 1;
  return change;
}

Change remove_change(const Level& level, bool whole) {
  Change change;
  change.valid = true;
  change.key = level.key;
  if (whole) {
    change.dqty = -int64_t(chance(80) ? level.qty : uint32_t(1 + rand_below(level.qty + 1u)));
    change.dcount = -1;
  } else {
    change.dqty = -int64_t(rand_below(uint64_t(level.qty) + 1));
    change.dcount = 0;
  }
  return change;
}

void make_event(Op* op, int bs) {
  op->kind = kEvent;
  Level level;
  int draw = int(rand_below(100));
  int adds = g.book[bs].levels.size() < g.target[bs] ? 60 : 30;
  draw = draw < adds ? 0 : 38 + (draw - adds) * 62 / (100 - adds);
  if (draw < 38 || !pick_level(bs, &level)) {
    op->change[0] = add_change(near_key(bs));
  } else if (draw < 63) {
    op->change[0] = remove_change(level, true);
  } else if (draw < 71) {
    op->change[0] = remove_change(level, false);
  } else if (draw < 88) {
    // Price-changing modify, either change order
    int64_t key = near_key(bs);
    if (key == level.key) key = clamp_key(level.key + (level.key < kKeyMax ? 1 : -1));
    Change removal = remove_change(level, true);
    Change insertion = add_change(key);
    bool swap = chance(30);
    op->change[0] = swap ? insertion : removal;
    op->change[1] = swap ? removal : insertion;
    g.stats[kStatModify]++;
  } else if (draw < 93) {
    Change change;
    change.valid = true;
    change.key = level.key;
    change.dqty = chance(50) ? int64_t(random_qty()) : -int64_t(rand_below(uint64_t(level.qty) + 1));
    change.dcount = 0;
    op->change[0] = change;
  } else {
    // Arbitrary deltas, in either slot
    for (int c = 0; c < 2; c++) {
      Change change;
      change.valid = chance(60);
      change.key = chance(50) ? level.key : near_key(bs);
      change.dqty = int64_t(rand_below(uint64_t(1) << 33)) - (int64_t(1) << 32);
      change.dcount = int(rand_below(3)) - 1;
      op->change[c] = change;
    }
    if (op->change[0].valid && op->change[1].valid && op->change[0].key == op->change[1].key) {
      op->change[1].valid = false;
    }
  }
}

void make_append(Op* op, int bs) {
  op->kind = kAppend;
  const Ladder& ladder = g.ladder[bs];
  const auto& levels = g.book[bs].levels;
  Append& append = op->append;
  bool stale = ladder.horizon_inf || chance(20);
  append.search_key = ladder.horizon_inf ? near_key(bs) : ladder.horizon;
  if (stale && !ladder.horizon_inf) {
    append.search_key = clamp_key(ladder.horizon + (chance(50) ? 1 : -1) * int64_t(1 + rand_below(40)));
    if (append.search_key == ladder.horizon) append.search_key = ladder.horizon - 1;
  }

  auto it = levels.upper_bound(append.search_key);
  int found = 0;
  while (found < 2 && it != levels.end()) {
    append.level[found++] = it->second;
    ++it;
  }
  append.num = int(rand_below(uint64_t(found) + 1));
  if (chance(70)) append.num = found;
  bool more = int(found) > append.num || it != levels.end();
  append.exhausted = !more;
  if (append.num < 2) append.level[1] = Level{clamp_key(append.level[0].key + 1), random_qty(), 7};
  if (append.num < 1) append.level[0] = Level{clamp_key(append.search_key + 1), random_qty(), 3};
}

void make_op(Op* op, int book) {
  *op = Op();
  op->book = book;
  op->side = int(rand_below(2));
  int bs = 2 * book + op->side;
  int draw = int(rand_below(1000));
  if (draw < 2) {
    op->kind = kClear;
  } else if (draw < 5) {
    op->kind = kNone;
  } else if ((!g.ladder[bs].horizon_inf && draw < 300) || draw < 40) {
    make_append(op, bs);
  } else {
    make_event(op, bs);
  }
}

// Levels beyond the horizon that only the store holds, with extreme counts
void seed_store(int bs) {
  const Ladder& ladder = g.ladder[bs];
  if (ladder.horizon_inf) return;
  int64_t key = clamp_key(ladder.horizon + 1 + int64_t(rand_below(uint64_t(g.spread[bs]))));
  if (key <= ladder.horizon || g.book[bs].levels.count(key)) return;
  uint32_t count = chance(50) ? kCountMask : uint32_t(1 + rand_below(kCountMask));
  g.book[bs].levels[key] = Level{key, random_qty(), count};
}

// -----------------------------------------------------------------------------
// Model step
// -----------------------------------------------------------------------------
void check_invariant(int bs) {
  const Ladder& ladder = g.ladder[bs];
  std::vector<Level> expected;
  for (const auto& item : g.book[bs].levels) {
    if (!ladder.within(item.first)) break;
    expected.push_back(item.second);
  }
  bool same = expected.size() == ladder.entries.size();
  for (size_t i = 0; same && i < expected.size(); i++) {
    same = expected[i].key == ladder.entries[i].key && expected[i].qty == ladder.entries[i].qty &&
           expected[i].count == ladder.entries[i].count;
  }
  if (!same) {
    g.invariant_errors++;
    if (g.messages++ < 20) {
      std::printf("cycle %ld: model ladder of book-side %d is not the store up to its horizon\n",
                  g.cycle, bs);
    }
  }
}

void run_pass(const Op& op, bool commit) {
  Expect& expect = g.expect;
  expect = Expect();
  expect.valid = true;
  expect.op = op;
  expect.committed = commit;
  int bs = 2 * op.book + op.side;

  // The pass runs on a copy that is kept only when committed
  Ladder ladder[2] = {g.ladder[2 * op.book], g.ladder[2 * op.book + 1]};
  BookSide book = g.book[bs];
  if (op.kind == kEvent) {
    if (op.change[0].valid && op.change[1].valid &&
        ladder[op.side].entries.size() == size_t(kDepth)) {
      g.stats[kStatTwoAtFull]++;
    }
    for (int c = 0; c < 2; c++) {
      if (op.change[c].valid && (op.change[c].key == kKeyMin || op.change[c].key == kKeyMax)) {
        g.stats[kStatExtremeKey]++;
      }
      size_t before = ladder[op.side].entries.size();
      expect.change[c] = ladder[op.side].apply(op.change[c]);
      book.apply(op.change[c]);
      if (expect.change[c].created && before == size_t(kDepth)) g.stats[kStatFallOff]++;
      if (expect.change[c].emptied) g.stats[kStatEmptied]++;
      if (expect.change[c].qty_wrap) g.stats[kStatWrap]++;
      if (expect.change[c].valid && !expect.change[c].in_ladder) g.stats[kStatBeyond]++;
    }
  } else if (op.kind == kAppend) {
    size_t before = ladder[op.side].entries.size();
    expect.append_accepted = ladder[op.side].append_levels(op.append);
    if (expect.append_accepted) {
      g.stats[kStatAppendTaken]++;
      if (ladder[op.side].entries.size() - before < size_t(op.append.num)) {
        g.stats[kStatAppendPartial]++;
      }
      if (ladder[op.side].horizon_inf) g.stats[kStatExhausted]++;
    } else {
      g.stats[kStatAppendStale]++;
    }
  } else if (op.kind == kClear) {
    ladder[0].clear();
    ladder[1].clear();
    book.levels.clear();
    g.stats[kStatClear]++;
  }

  if (commit) {
    g.ladder[2 * op.book] = ladder[0];
    g.ladder[2 * op.book + 1] = ladder[1];
    if (op.kind == kClear) {
      g.book[2 * op.book].levels.clear();
      g.book[2 * op.book + 1].levels.clear();
      pick_region(2 * op.book);
      pick_region(2 * op.book + 1);
    } else {
      g.book[bs] = book;
    }
    if (g.ladder[bs].entries.size() == size_t(kDepth)) g.stats[kStatFull]++;
  } else {
    // An uncommitted pass reports no change
    expect.change[0] = ChangeResult();
    expect.change[1] = ChangeResult();
    expect.append_accepted = false;
    g.stats[kStatUncommitted]++;
  }

  for (int s = 0; s < 2; s++) {
    const Ladder& view = g.ladder[2 * op.book + s];
    expect.top_valid[s] = !view.entries.empty();
    if (expect.top_valid[s]) expect.top[s] = view.entries.front();
  }
  const Ladder& own = g.ladder[bs];
  expect.status_count = int(own.entries.size());
  expect.status_inf = own.horizon_inf;
  expect.status_horizon = own.horizon;
  check_invariant(2 * op.book);
  check_invariant(2 * op.book + 1);
}

void report(const char* field, long long got, long long want) {
  if (g.messages++ < 40) {
    std::printf("cycle %ld: %s is %lld, model has %lld\n", g.cycle, field, got, want);
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI entry points
// -----------------------------------------------------------------------------
extern "C" void lm_init(int seed) {
  g.rng.seed(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 1);
  reset_all();
  g.mode_left = 0;
}

extern "C" void lm_cycle(
    svBit* sel_valid, int* sel_book, svBit* op_valid, int* kind, int* book, int* side,
    svBit* commit, svBit* c0_valid, long long* c0_key, long long* c0_dqty, int* c0_dcount,
    svBit* c1_valid, long long* c1_key, long long* c1_dqty, int* c1_dcount,
    long long* search_key, int* num_levels, svBit* exhausted, long long* l0_key, int* l0_qty,
    int* l0_count, long long* l1_key, int* l1_qty, int* l1_count) {
  g.cycle++;

  // Pass of this cycle, on the book selected in the previous one
  Op op;
  bool pass = g.next_valid;
  bool committed = false;
  g.expect = Expect();
  if (pass) {
    make_op(&op, g.next_book);
    committed = chance(92);
    run_pass(op, committed);
    g.passes++;
    if (chance(2)) seed_store(2 * op.book + int(rand_below(2)));
  }

  // Book for the next cycle
  if (g.mode_left-- <= 0) {
    g.mode = int(rand_below(kModes));
    g.mode_left = 500 + int(rand_below(3000));
    g.focus[0] = int(rand_below(kBooks));
    g.focus[1] = (g.focus[0] + 1 + int(rand_below(kBooks - 1))) % kBooks;
  }
  bool select = true;
  bool next = true;
  int book_next = g.focus[0];
  switch (g.mode) {
    case kModeSingle:
      break;
    case kModeAlternate:
      g.focus_turn ^= 1;
      book_next = g.focus[g.focus_turn];
      break;
    default:
      book_next = int(rand_below(kBooks));
      next = !chance(15);
      select = next || chance(50);
      break;
  }
  g.next_valid = next;
  g.next_book = book_next;

  *sel_valid = select;
  *sel_book = book_next;
  *op_valid = pass;
  *kind = op.kind;
  *book = op.book;
  *side = op.side;
  *commit = pass ? committed : chance(50);
  *c0_valid = op.change[0].valid;
  *c0_key = op.change[0].key;
  *c0_dqty = op.change[0].dqty;
  *c0_dcount = op.change[0].dcount;
  *c1_valid = op.change[1].valid;
  *c1_key = op.change[1].key;
  *c1_dqty = op.change[1].dqty;
  *c1_dcount = op.change[1].dcount;
  *search_key = op.append.search_key;
  *num_levels = op.append.num;
  *exhausted = op.append.exhausted;
  *l0_key = op.append.level[0].key;
  *l0_qty = int(op.append.level[0].qty);
  *l0_count = int(op.append.level[0].count);
  *l1_key = op.append.level[1].key;
  *l1_qty = int(op.append.level[1].qty);
  *l1_count = int(op.append.level[1].count);
}

// Compares the registered result of the previous cycle, returns the mismatches
extern "C" int lm_check_result(
    svBit valid, int kind, int book, int side, svBit committed, svBit append_accepted,
    int change_flags, int c0_qty, int c0_count, int c1_qty, int c1_count,
    svBit bid_valid, long long bid_key, int bid_qty, int bid_count, svBit ask_valid,
    long long ask_key, int ask_qty, int ask_count, int status_count, svBit status_inf,
    long long status_horizon) {
  const Expect& expect = g.expect;
  int errors = 0;
  auto field = [&](const char* name, long long got, long long want) {
    if (got != want) {
      errors++;
      report(name, got, want);
    }
  };

  field("result valid", valid, expect.valid);
  if (!expect.valid || !valid) return errors;

  field("result kind", kind, expect.op.kind);
  field("result book", book, expect.op.book);
  field("result side", side, expect.op.side);
  field("result committed", committed, expect.committed);
  field("result append_accepted", append_accepted, expect.append_accepted);

  const uint32_t change_qty[2] = {uint32_t(c0_qty), uint32_t(c1_qty)};
  const int change_count[2] = {c0_count, c1_count};
  static const char* const kFlagNames[5] = {"valid", "in_ladder", "created", "emptied", "qty_wrap"};
  for (int c = 0; c < 2; c++) {
    const ChangeResult& want = expect.change[c];
    bool flags[5] = {want.valid, want.in_ladder, want.created, want.emptied, want.qty_wrap};
    for (int f = 0; f < 5; f++) {
      char name[48];
      std::snprintf(name, sizeof(name), "change%d %s", c, kFlagNames[f]);
      field(name, (change_flags >> (5 * c + f)) & 1, flags[f]);
    }
    char name[48];
    std::snprintf(name, sizeof(name), "change%d qty", c);
    field(name, change_qty[c], want.qty);
    std::snprintf(name, sizeof(name), "change%d count", c);
    field(name, change_count[c], want.count);
  }

  field("bid_top valid", bid_valid, expect.top_valid[0]);
  if (expect.top_valid[0] && bid_valid) {
    field("bid_top key", bid_key, expect.top[0].key);
    field("bid_top qty", uint32_t(bid_qty), expect.top[0].qty);
    field("bid_top count", bid_count, expect.top[0].count);
  }
  field("ask_top valid", ask_valid, expect.top_valid[1]);
  if (expect.top_valid[1] && ask_valid) {
    field("ask_top key", ask_key, expect.top[1].key);
    field("ask_top qty", uint32_t(ask_qty), expect.top[1].qty);
    field("ask_top count", ask_count, expect.top[1].count);
  }

  field("status count", status_count, expect.status_count);
  field("status horizon_inf", status_inf, expect.status_inf);
  if (!expect.status_inf) field("status horizon", status_horizon, expect.status_horizon);
  return errors;
}

extern "C" int lm_check_status(int bs, int count, svBit horizon_inf, long long horizon) {
  const Ladder& ladder = g.ladder[bs];
  int errors = 0;
  char name[64];
  if (count != int(ladder.entries.size())) {
    std::snprintf(name, sizeof(name), "book-side %d count", bs);
    report(name, count, long(ladder.entries.size()));
    errors++;
  }
  if (bool(horizon_inf) != ladder.horizon_inf) {
    std::snprintf(name, sizeof(name), "book-side %d horizon_inf", bs);
    report(name, horizon_inf, ladder.horizon_inf);
    errors++;
  } else if (!ladder.horizon_inf && horizon != ladder.horizon) {
    std::snprintf(name, sizeof(name), "book-side %d horizon", bs);
    report(name, horizon, ladder.horizon);
    errors++;
  }
  return errors;
}

extern "C" int lm_entry_count(int bs) { return int(g.ladder[bs].entries.size()); }

extern "C" int lm_check_entry(int bs, int index, long long key, int qty, int count) {
  const Ladder& ladder = g.ladder[bs];
  if (index >= int(ladder.entries.size())) return 0;
  const Level& want = ladder.entries[index];
  if (key == want.key && uint32_t(qty) == want.qty && uint32_t(count) == want.count) return 0;
  if (g.messages++ < 40) {
    std::printf("cycle %ld: book-side %d entry %d is {%lld, %u, %u}, model has {%lld, %u, %u}\n",
                g.cycle, bs, index, key, uint32_t(qty), uint32_t(count), (long long)want.key,
                want.qty, want.count);
  }
  return 1;
}

extern "C" int lm_invariant_errors() { return int(g.invariant_errors); }

extern "C" void lm_print_stats() {
  std::printf("ladder: %ld passes;", g.passes);
  for (int s = 0; s < kStats; s++) std::printf(" %s %ld", kStatNames[s], g.stats[s]);
  std::printf("\n");
}
