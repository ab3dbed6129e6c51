// =============================================================================
// ovf_model.cpp : overflow store reference model and stimulus
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <iterator>
#include <map>
#include <random>
#include <set>
#include <utility>
#include <vector>

#include "svdpi.h"

namespace {

// -----------------------------------------------------------------------------
// Sizes and encodings
// -----------------------------------------------------------------------------
constexpr int     kEntries    = 256;
constexpr int     kBookSides  = 32;
constexpr int     kLatency    = 2;
constexpr int64_t kKeyMin     = -(int64_t(1) << 32);
constexpr int64_t kKeyMax     = (int64_t(1) << 32) - 1;
constexpr int64_t kDeltaMin   = -(int64_t(1) << 32);
constexpr int64_t kDeltaMax   = (int64_t(1) << 32) - 1;

enum Kind : int {
  kNone   = 0,
  kUpdate = 1,
  kInsert = 2,
  kFind   = 3,
  kTake   = 4,
  kClear  = 5,
};

struct Op {
  bool     valid  = false;
  int      kind   = kNone;
  int      side   = 0;  // book-side, book in bits 4:1
  int64_t  key    = 0;
  int64_t  limit  = 0;
  int64_t  dqty   = 0;
  int      dcount = 0;  // two-bit field as driven
  uint32_t qty    = 0;
  uint32_t count  = 0;

  // Stimulus tags and the early error sampled in stage 1
  bool     directed    = false;
  int      pair_case   = -1;
  bool     pair_second = false;
  bool     early_seen  = false;
};

struct Level {
  int64_t  key   = 0;
  uint32_t qty   = 0;
  uint32_t count = 0;
  bool operator==(const Level& other) const {
    return key == other.key && qty == other.qty && count == other.count;
  }
};

struct Result {
  bool  valid      = false;
  int   kind       = 0;
  int   side       = 0;
  bool  found      = false;
  bool  created    = false;
  bool  emptied    = false;
  bool  qty_wrap   = false;
  bool  full       = false;
  int   num_levels = 0;
  bool  exhausted  = false;
  Level level0;
  Level level1;
};

struct Amount {
  uint32_t qty   = 0;
  uint32_t count = 0;
};

// -----------------------------------------------------------------------------
// Reference store: one ordered map per book-side
// -----------------------------------------------------------------------------
class Store {
 public:
  void clear() {
    for (auto& side : sides_) side.clear();
    size_ = 0;
  }

  int size() const { return size_; }

  bool contains(int side, int64_t key) const { return sides_[side].count(key) != 0; }

  const std::map<int64_t, Amount>& side(int s) const { return sides_[s]; }

  Result apply(const Op& op) {
    Result r;
    r.valid = true;
    r.kind  = op.kind;
    r.side  = op.side;
    auto& levels = sides_[op.side];
    switch (op.kind) {
      case kUpdate: {
        const int delta_count = (op.dcount & 2) ? op.dcount - 4 : op.dcount;
        r.level0.key = op.key;
        auto it = levels.find(op.key);
        if (it != levels.end()) {
          const int64_t sum = int64_t(it->second.qty) + op.dqty;
          r.found    = true;
          r.qty_wrap = sum > int64_t(UINT32_MAX);
          it->second.qty   = uint32_t(uint64_t(sum));
          it->second.count = uint32_t(it->second.count + delta_count) & 0xFFFFu;
          r.level0.qty   = it->second.qty;
          r.level0.count = it->second.count;
          if (it->second.count == 0) {
            r.emptied = true;
            levels.erase(it);
            size_--;
          }
        } else if (delta_count == 1) {
          if (size_ == kEntries) {
            r.full = true;
          } else {
            Amount fresh{uint32_t(uint64_t(op.dqty)), 1};
            levels[op.key] = fresh;
            size_++;
            r.created      = true;
            r.level0.qty   = fresh.qty;
            r.level0.count = fresh.count;
          }
        }
        break;
      }
      case kInsert: {
        if (size_ == kEntries) {
          r.full = true;
        } else {
          levels[op.key] = Amount{op.qty, op.count};
          size_++;
          r.created = true;
        }
        break;
      }
      case kFind:
      case kTake: {
        std::vector<std::map<int64_t, Amount>::iterator> hits;
        for (auto it = levels.upper_bound(op.key); it != levels.end() && it->first < op.limit;
             ++it) {
          hits.push_back(it);
          if (hits.size() == 3) break;
        }
        const size_t wanted = op.kind == kFind ? 2 : 1;
        const size_t given  = hits.size() < wanted ? hits.size() : wanted;
        r.found      = given > 0;
        r.num_levels = int(given);
        r.exhausted  = hits.size() <= wanted;
        if (given > 0) r.level0 = Level{hits[0]->first, hits[0]->second.qty, hits[0]->second.count};
        if (given > 1) r.level1 = Level{hits[1]->first, hits[1]->second.qty, hits[1]->second.count};
        if (op.kind == kTake && given > 0) {
          levels.erase(hits[0]);
          size_--;
        }
        break;
      }
      case kClear: {
        const int base = op.side & ~1;
        size_ -= int(sides_[base].size() + sides_[base + 1].size());
        sides_[base].clear();
        sides_[base + 1].clear();
        break;
      }
      default:
        break;
    }
    return r;
  }

 private:
  std::map<int64_t, Amount> sides_[kBookSides];
  int size_ = 0;
};

// -----------------------------------------------------------------------------
// Directed early error cases
// -----------------------------------------------------------------------------
// Each case is a removal (dcount -1) followed at once by an update of another
// key with dcount +1, in every placement of the two keys.
enum EarlyCase { kFullEmptied, kFullKept, kOneHole, kWrap, kNoWrap, kNumEarlyCases };

constexpr int kPlacements    = 4;  // bit 0: removed key after, bit 1: other book-side
constexpr int kDirectedCases = kNumEarlyCases * kPlacements;

const char* early_case_name(int kind) {
  static const char* names[] = {"full, level emptied", "full, level kept", "one hole",
                                "existing level wraps", "existing level fits"};
  return names[kind];
}

const char* placement_name(int placement) {
  static const char* names[] = {"before/same", "after/same", "before/other", "after/other"};
  return names[placement];
}

bool early_case_flag(int kind) { return kind == kFullKept || kind == kWrap; }

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------
enum Phase { kMixed, kFill, kSpill, kRestore, kClears, kExtremes, kNumPhases };

const char* phase_name(int phase) {
  static const char* names[] = {"mixed", "fill", "spill", "restore", "clears", "extremes"};
  return names[phase];
}

class Generator {
 public:
  void seed(uint64_t value) { rng_.seed(value); }

  // The generator keeps its own copy of the store, applied at issue, so it
  // can pick keys that are present or absent when the op reaches the store.
  Store& shadow() { return shadow_; }

  // The directed cases run first, each from an empty store
  void start_directed() {
    script_.clear();
    next_case_ = 0;
  }

  void abandon_directed() {
    script_.clear();
    next_case_ = kDirectedCases;
  }

  Op next() {
    if (script_.empty() && next_case_ < kDirectedCases) build_case(next_case_++);
    Op op;
    if (!script_.empty()) {
      op = script_.front();
      script_.pop_front();
      directed_ops++;
    } else if (modify_pending_) {
      modify_pending_ = false;
      op = make_update(modify_side_, modify_key_);
      op.dcount = 1;
      random_ops++;
    } else {
      if (left_ == 0) start_phase();
      left_--;
      op = make();
      random_ops++;
    }
    if (op.valid) shadow_.apply(op);
    return op;
  }

  std::vector<uint64_t> phase_ops = std::vector<uint64_t>(kNumPhases, 0);
  uint64_t fulls_issued = 0;
  uint64_t directed_ops = 0;
  uint64_t random_ops = 0;

 private:
  std::mt19937_64 rng_;
  Store shadow_;
  std::deque<Op> script_;
  int next_case_ = kDirectedCases;
  int phase_ = kMixed;
  int left_  = 0;
  int sides_[4] = {0, 1, 2, 3};
  int64_t base_ = 0;
  int64_t span_ = 64;
  int64_t run_key_ = 0;
  int run_side_ = 0;
  bool modify_pending_ = false;
  int modify_side_ = 0;
  int64_t modify_key_ = 0;

  uint64_t draw(uint64_t bound) { return bound == 0 ? 0 : rng_() % bound; }
  bool chance(int percent) { return int(draw(100)) < percent; }
  int64_t draw_range(int64_t low, int64_t high) {
    return low + int64_t(draw(uint64_t(high - low) + 1));
  }

  int64_t clamp_key(int64_t key) const {
    return key < kKeyMin ? kKeyMin : (key > kKeyMax ? kKeyMax : key);
  }

  void pick_area() {
    const int book = int(draw(16));
    sides_[0] = 2 * book;
    sides_[1] = 2 * book + 1;
    sides_[2] = int(draw(kBookSides));
    sides_[3] = int(draw(kBookSides));
    switch (draw(5)) {
      case 0:  base_ = kKeyMin; break;
      case 1:  base_ = kKeyMax - 200; break;
      case 2:  base_ = -200; break;
      default: base_ = draw_range(-(int64_t(1) << 31), int64_t(1) << 31); break;
    }
    span_ = chance(50) ? 24 : 200;
  }

  void start_phase() {
    phase_ = int(draw(100));
    if (phase_ < 40) phase_ = kMixed;
    else if (phase_ < 52) phase_ = kFill;
    else if (phase_ < 67) phase_ = kSpill;
    else if (phase_ < 80) phase_ = kRestore;
    else if (phase_ < 90) phase_ = kClears;
    else phase_ = kExtremes;
    pick_area();
    run_side_ = sides_[draw(2)];
    switch (phase_) {
      case kMixed:    left_ = 200 + int(draw(400)); break;
      case kFill:     left_ = 300 + int(draw(100)); break;
      case kSpill:
        left_    = chance(20) ? 256 + int(draw(64)) : 4 + int(draw(60));
        run_key_ = clamp_key(base_ + 5000);
        break;
      case kRestore:  left_ = 4 + int(draw(60)); run_key_ = kKeyMin; break;
      case kClears:   left_ = 100 + int(draw(100)); break;
      case kExtremes: left_ = 100 + int(draw(100)); break;
    }
  }

  int64_t area_key() { return clamp_key(base_ + draw_range(0, span_)); }

  int64_t present_key(int side, bool* ok) {
    const auto& levels = shadow_.side(side);
    *ok = !levels.empty();
    if (!*ok) return 0;
    auto it = levels.begin();
    std::advance(it, draw(levels.size()));
    return it->first;
  }

  int64_t wide_delta() {
    switch (draw(6)) {
      case 0:  return draw_range(kDeltaMin, kDeltaMax);
      case 1:  return kDeltaMax - int64_t(draw(4));
      case 2:  return -int64_t(draw(1000));
      default: return int64_t(draw(100000));
    }
  }

  uint32_t wide_qty() {
    return chance(10) ? uint32_t(0xFFFFFFFFu - draw(8)) : uint32_t(1 + draw(1000000));
  }

  // Unused fields are filled with noise so that the store must ignore them
  void fill_noise(Op& op) {
    op.limit  = int64_t(rng_() & 0x1FFFFFFFFull) - (int64_t(1) << 32);
    op.dqty   = int64_t(rng_() & 0x1FFFFFFFFull) - (int64_t(1) << 32);
    op.dcount = int(draw(4));
    op.qty    = uint32_t(rng_());
    op.count  = uint32_t(rng_() & 0xFFFF);
  }

  Op make_update(int side, int64_t key) {
    key = clamp_key(key);
    Op op;
    fill_noise(op);
    op.valid = true;
    op.kind  = kUpdate;
    op.side  = side;
    op.key   = key;
    op.dqty  = wide_delta();
    const bool present = shadow_.contains(side, key);
    const uint64_t pick = draw(10);
    if (present) op.dcount = pick < 4 ? 1 : (pick < 7 ? 0 : 3);
    else op.dcount = pick < 8 ? 1 : (pick < 9 ? 0 : 3);
    if (op.dcount == 1 && !present && shadow_.size() == kEntries) fulls_issued++;
    return op;
  }

  // Insert of an absent key, or an update when every key tried is present
  Op make_insert(int side, int64_t key) {
    key = clamp_key(key);
    for (int tries = 0; tries < 8 && shadow_.contains(side, key); tries++) {
      key = clamp_key(key + 1 + int64_t(draw(3)));
    }
    if (shadow_.contains(side, key)) return make_update(side, key);
    Op op;
    fill_noise(op);
    op.valid = true;
    op.kind  = kInsert;
    op.side  = side;
    op.key   = key;
    op.qty   = wide_qty();
    op.count = chance(5) ? 0xFFFFu : uint32_t(1 + draw(50));
    if (shadow_.size() == kEntries) fulls_issued++;
    return op;
  }

  Op make_search(int kind, int side, int64_t key) {
    key = clamp_key(key);
    Op op;
    fill_noise(op);
    op.valid = true;
    op.kind  = kind;
    op.side  = side;
    op.key   = key;
    switch (draw(5)) {
      case 0:  op.limit = kKeyMax; break;
      case 1:  op.limit = clamp_key(key - int64_t(draw(4))); break;
      case 2:  op.limit = kKeyMin; break;
      default: op.limit = clamp_key(key + int64_t(draw(uint64_t(span_) + 1))); break;
    }
    return op;
  }

  Op make_clear(int side) {
    Op op;
    fill_noise(op);
    op.valid = true;
    op.kind  = kClear;
    op.side  = side;
    op.key   = int64_t(rng_() & 0x1FFFFFFFFull) - (int64_t(1) << 32);
    return op;
  }

  Op make_level(int kind, int side, int64_t key) {
    Op op;
    fill_noise(op);
    op.valid    = true;
    op.directed = true;
    op.kind     = kind;
    op.side     = side;
    op.key      = key;
    return op;
  }

  // Clear every book, fill the store, then issue the pair back to back
  void build_case(int index) {
    const int  kind          = index / kPlacements;
    const bool removed_after = (index & 1) != 0;
    const bool other_side    = (index & 2) != 0;

    for (int book = 0; book < kBookSides / 2; book++) {
      Op op = make_clear(2 * book);
      op.directed = true;
      script_.push_back(op);
    }

    // Pair keys
    const int     insert_side = 1 + int(draw(kBookSides - 2));
    const int64_t insert_key  = draw_range(-(int64_t(1) << 31), int64_t(1) << 31);
    int           remove_side = insert_side;
    int64_t       remove_key;
    if (other_side) {
      remove_side += removed_after ? 1 : -1;
      remove_key = insert_key + draw_range(-3, 3);
    } else {
      const int64_t gap = 1 + int64_t(draw(chance(50) ? 2 : 300));
      remove_key = removed_after ? insert_key + gap : insert_key - gap;
    }

    // Levels of the fill
    std::set<std::pair<int, int64_t>> used;
    std::vector<Op> fill;
    used.insert({insert_side, insert_key});
    used.insert({remove_side, remove_key});

    Op removed = make_level(kInsert, remove_side, remove_key);
    removed.qty   = wide_qty();
    removed.count = kind == kFullEmptied ? 1 : 2 + uint32_t(draw(40));
    fill.push_back(removed);

    uint32_t margin = 0;
    if (kind == kWrap || kind == kNoWrap) {
      margin = chance(30) ? 0 : uint32_t(draw(100000));
      Op amended = make_level(kInsert, insert_side, insert_key);
      amended.qty   = 0xFFFFFFFFu - margin;
      amended.count = 1 + uint32_t(draw(40));
      fill.push_back(amended);
    }

    std::vector<Op> fillers;
    const size_t wanted = size_t(kEntries) - fill.size();
    while (fillers.size() < wanted) {
      int     side;
      int64_t key;
      if (chance(40)) {
        side = chance(50) ? insert_side : remove_side;
        key  = insert_key + draw_range(-300, 300);
      } else {
        side = int(draw(kBookSides));
        key  = draw_range(kKeyMin + 1, kKeyMax - 1);
      }
      if (!used.insert({side, key}).second) continue;
      Op op = make_level(kInsert, side, key);
      op.qty   = wide_qty();
      op.count = 1 + uint32_t(draw(50));
      fillers.push_back(op);
    }
    fill.insert(fill.end(), fillers.begin(), fillers.end());
    std::shuffle(fill.begin(), fill.end(), rng_);
    script_.insert(script_.end(), fill.begin(), fill.end());

    // Take exactly one filler to leave a hole where it stood
    if (kind == kOneHole) {
      const Op& victim = fillers[draw(fillers.size())];
      Op take = make_level(kTake, victim.side, victim.key - 1);
      take.limit = victim.key + 1;
      script_.push_back(take);
    }

    // The pair
    Op removal = make_level(kUpdate, remove_side, remove_key);
    removal.dcount    = 3;
    removal.dqty      = -1 - int64_t(draw(1000));
    removal.pair_case = index;
    script_.push_back(removal);

    Op insertion = make_level(kUpdate, insert_side, insert_key);
    insertion.dcount      = 1;
    insertion.pair_case   = index;
    insertion.pair_second = true;
    if (kind == kWrap) {
      insertion.dqty = int64_t(margin) + 1 + (chance(50) ? 0 : int64_t(draw(1000)));
    } else if (kind == kNoWrap) {
      insertion.dqty = int64_t(margin) - (chance(50) ? 0 : int64_t(draw(uint64_t(margin) + 1)));
    } else {
      insertion.dqty = wide_delta();
    }
    script_.push_back(insertion);
  }

  Op make_random(int64_t key, int side) {
    const uint64_t pick = draw(100);
    bool ok = false;
    if (pick < 8) return Op{};
    if (pick < 10) {
      Op op;
      fill_noise(op);
      op.valid = true;
      op.kind  = chance(50) ? kNone : int(6 + draw(2));
      op.side  = side;
      return op;
    }
    if (pick < 40) {
      int64_t target = present_key(side, &ok);

      // Price-changing modify: its removal, then at once its insertion
      if (ok && chance(25)) {
        Op op = make_update(side, target);
        op.dcount       = 3;
        modify_pending_ = true;
        modify_side_    = chance(80) ? side : sides_[draw(4)];
        modify_key_     = key;
        return op;
      }
      return make_update(side, ok && chance(70) ? target : key);
    }
    if (pick < 60) return make_insert(side, key);
    if (pick < 75) return make_search(kFind, side, chance(20) ? kKeyMin : key - int64_t(draw(8)));
    if (pick < 92) return make_search(kTake, side, chance(20) ? kKeyMin : key - int64_t(draw(8)));
    if (pick < 94) return make_clear(side);
    return make_search(kFind, int(draw(kBookSides)), kKeyMin);
  }

  Op make() {
    phase_ops[phase_]++;
    const int side = sides_[draw(4)];
    switch (phase_) {
      case kMixed:
        return make_random(area_key(), chance(70) ? sides_[0] : side);

      case kFill: {
        // Fill to full and past it, then free and reuse holes
        if (shadow_.size() < kEntries || chance(60)) {
          if (chance(80)) return make_insert(int(draw(kBookSides)), area_key());
          return make_update(int(draw(kBookSides)), area_key());
        }
        if (chance(50)) return make_search(kTake, side, kKeyMin);
        return make_random(area_key(), side);
      }

      case kSpill: {
        // Deepest first, one insert per cycle, on one book-side
        run_key_ = clamp_key(run_key_ - 1 - int64_t(draw(40)));
        return make_insert(run_side_, run_key_);
      }

      case kRestore: {
        // Back-to-back takes from a moving start key
        Op op = make_search(kTake, run_side_, run_key_);
        if (chance(70)) op.limit = kKeyMax;
        const auto& levels = shadow_.side(run_side_);
        auto it = levels.upper_bound(run_key_);
        if (it != levels.end() && chance(50)) run_key_ = it->first - 1;
        return op;
      }

      case kClears: {
        if (chance(15)) return make_clear(int(draw(kBookSides)));
        if (chance(50)) return make_insert(int(draw(kBookSides)), area_key());
        return make_random(area_key(), side);
      }

      case kExtremes: {
        const int64_t key = chance(50) ? clamp_key(kKeyMin + int64_t(draw(6)))
                                       : clamp_key(kKeyMax - int64_t(draw(6)));
        return make_random(key, sides_[draw(2)]);
      }
    }
    return Op{};
  }
};

// -----------------------------------------------------------------------------
// Checker state
// -----------------------------------------------------------------------------
Generator gen;
Store model;
std::deque<Op> in_flight;
std::vector<int> occupancy_after;  // model size after each checked cycle
int expected_high_water = 0;
std::vector<Level> dut_content;
std::vector<int> dut_sides;

uint64_t passed = 0;
uint64_t failed = 0;
uint64_t reported = 0;
uint64_t cycle = 0;
bool cycle_ok = true;
bool cycle_has_op = false;
uint64_t kind_count[8] = {};
uint64_t outcome_full = 0;
uint64_t outcome_wrap = 0;
uint64_t outcome_emptied = 0;
uint64_t outcome_created = 0;
uint64_t outcome_two = 0;
uint64_t outcome_max_size = 0;

// Early error
Op       ahead;          // op issued one cycle before the one now checked
Result   ahead_result;
int      ahead_size = 0;  // model size before the op ahead
uint64_t early_checked = 0;
uint64_t early_high = 0;
uint64_t random_checked = 0;
uint64_t random_wrap = 0;
uint64_t random_full = 0;
uint64_t random_freed = 0;
uint64_t directed_checked[kDirectedCases] = {};

// Least reach of the random part, per 1,000 random ops
struct Reach {
  const char*     name;
  const uint64_t* hits;
  uint64_t        per_thousand;
};

const Reach reach_minimum[] = {
    {"high early errors from a wrap",       &random_wrap,  3},
    {"high early errors from a full store", &random_full,  3},
    {"entries freed by the op ahead",       &random_freed, 1},
};

void fail(const char* what) {
  cycle_ok = false;
  if (reported++ < 20) printf("ovf: MISMATCH cycle %llu: %s\n", (unsigned long long)cycle, what);
}

void print_result(const char* tag, const Result& r) {
  if (reported > 20) return;
  printf("  %s v%d k%d bs%d f%d c%d e%d w%d full%d n%d x%d l0 %lld/%u/%u l1 %lld/%u/%u\n", tag,
         r.valid, r.kind, r.side, r.found, r.created, r.emptied, r.qty_wrap, r.full, r.num_levels,
         r.exhausted, (long long)r.level0.key, r.level0.qty, r.level0.count,
         (long long)r.level1.key, r.level1.qty, r.level1.count);
}

// The flag is exact when the op ahead creates no level and leaves the op's own
// level alone
bool early_exact(const Op& before, const Op& op) {
  if (!op.valid || op.kind != kUpdate) return false;
  if (!before.valid || before.kind == kNone || before.kind == kFind) return true;
  return before.kind == kUpdate && before.dcount != 1 &&
         (before.side != op.side || before.key != op.key);
}

int64_t sign_extend33(int64_t value) {
  value &= 0x1FFFFFFFFll;
  return (value & 0x100000000ll) ? value - 0x200000000ll : value;
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------
extern "C" void ovf_model_init(int seed) {
  gen.seed(0x5d3a0000ull + uint64_t(seed));
  gen.shadow().clear();
  model.clear();
  in_flight.assign(kLatency - 1, Op{});
  occupancy_after.assign(kLatency + 1, 0);
  expected_high_water = 0;
  ahead = Op{};
  gen.start_directed();
}

// Reset drops every op in flight and empties the store
extern "C" void ovf_model_reset() {
  gen.shadow().clear();
  gen.abandon_directed();
  model.clear();
  in_flight.assign(kLatency - 1, Op{});
  occupancy_after.assign(kLatency + 1, 0);
  expected_high_water = 0;
  ahead = Op{};
}

extern "C" void ovf_model_next(svBit* valid, int* kind, int* side, long long* key, long long* limit,
                               long long* dqty, int* dcount, int* qty, int* count) {
  Op op = gen.next();
  *valid  = op.valid;
  *kind   = op.kind;
  *side   = op.side;
  *key    = op.key;
  *limit  = op.limit;
  *dqty   = op.dqty;
  *dcount = op.dcount;
  *qty    = int(op.qty);
  *count  = int(op.count);
  in_flight.push_back(op);
}

extern "C" void ovf_content_begin() {
  dut_content.clear();
  dut_sides.clear();
}

extern "C" void ovf_content_entry(int side, long long key, int qty, int count) {
  dut_sides.push_back(side);
  dut_content.push_back(Level{sign_extend33(key), uint32_t(qty), uint32_t(count) & 0xFFFFu});
}

// Called once a cycle with the result and registers as they stand after the
// clock edge, after the content of the array has been passed in. The early
// error belongs to the op now in stage 1 and is compared a cycle later, when
// the model applies that op.
extern "C" void ovf_model_check(svBit valid, int kind, int side, svBit found, svBit created,
                                svBit emptied, svBit qty_wrap, svBit full, int num_levels,
                                svBit exhausted, long long key0, int qty0, int count0,
                                long long key1, int qty1, int count1, int occupancy,
                                int high_water, svBit early_error) {
  cycle++;
  cycle_ok = true;
  Op op = in_flight.front();
  in_flight.pop_front();
  if (!in_flight.empty()) in_flight.front().early_seen = early_error;
  cycle_has_op = op.valid;

  // Result
  Result want;
  const int size_before = model.size();
  if (op.valid) want = model.apply(op);
  Result got;
  got.valid      = valid;
  got.kind       = kind;
  got.side       = side;
  got.found      = found;
  got.created    = created;
  got.emptied    = emptied;
  got.qty_wrap   = qty_wrap;
  got.full       = full;
  got.num_levels = num_levels;
  got.exhausted  = exhausted;
  got.level0     = Level{sign_extend33(key0), uint32_t(qty0), uint32_t(count0) & 0xFFFFu};
  got.level1     = Level{sign_extend33(key1), uint32_t(qty1), uint32_t(count1) & 0xFFFFu};
  if (!op.valid) {
    if (got.valid) fail("result without an op");
  } else {
    const bool same = got.valid == want.valid && got.kind == want.kind &&
                      got.side == want.side && got.found == want.found &&
                      got.created == want.created && got.emptied == want.emptied &&
                      got.qty_wrap == want.qty_wrap && got.full == want.full &&
                      got.num_levels == want.num_levels && got.exhausted == want.exhausted &&
                      got.level0 == want.level0 && got.level1 == want.level1;
    if (!same) {
      fail("result");
      print_result("op  ", Result{true, op.kind, op.side});
      if (reported <= 20)
        printf("  op key %lld limit %lld dqty %lld dcount %d qty %u count %u\n",
               (long long)op.key, (long long)op.limit, (long long)op.dqty, op.dcount, op.qty,
               op.count);
      print_result("want", want);
      print_result("got ", got);
    }
    kind_count[op.kind & 7]++;
    outcome_full += want.full;
    outcome_wrap += want.qty_wrap;
    outcome_emptied += want.emptied;
    outcome_created += want.created;
    outcome_two += want.num_levels == 2;
  }

  // Early error against the model's own result
  if (early_exact(ahead, op)) {
    const bool expected = want.qty_wrap || want.full;
    early_checked++;
    early_high += expected;
    if (!op.directed) {
      random_checked++;
      random_wrap += want.qty_wrap;
      random_full += want.full;
      random_freed += ahead_result.emptied && ahead_size == kEntries && want.created;
    }
    if (op.pair_second) directed_checked[op.pair_case]++;
    if (op.early_seen != expected) {
      fail(expected ? "early error low in stage 1" : "early error high in stage 1");
      if (reported <= 20)
        printf("  op bs%d key %lld dqty %lld dcount %d, ahead v%d k%d bs%d key %lld dcount %d\n",
               op.side, (long long)op.key, (long long)op.dqty, op.dcount, ahead.valid, ahead.kind,
               ahead.side, (long long)ahead.key, ahead.dcount);
      print_result("want", want);
    }
  } else if (op.pair_second) {
    fail("directed pair not checked");
  }

  // Directed pair set-up
  if (op.pair_case >= 0) {
    const int  early_case = op.pair_case / kPlacements;
    const bool full_before = early_case != kOneHole;
    bool       set_up;
    if (!op.pair_second) {
      set_up = size_before == (full_before ? kEntries : kEntries - 1) &&
               want.emptied == (early_case == kFullEmptied);
    } else {
      switch (early_case) {
        case kFullKept: set_up = want.full; break;
        case kWrap:     set_up = want.found && want.qty_wrap; break;
        case kNoWrap:   set_up = want.found && !want.qty_wrap; break;
        default:        set_up = want.created; break;
      }
      set_up = set_up && (want.qty_wrap || want.full) == early_case_flag(early_case);
    }
    if (!set_up) fail("directed case not set up");
  }

  ahead        = op;
  ahead_result = want;
  ahead_size   = size_before;

  // Whole content in store order
  std::vector<Level> expect;
  std::vector<int> expect_sides;
  for (int s = 0; s < kBookSides; s++) {
    for (const auto& [k, amount] : model.side(s)) {
      expect.push_back(Level{k, amount.qty, amount.count});
      expect_sides.push_back(s);
    }
  }
  if (expect != dut_content || expect_sides != dut_sides) {
    char text[96];
    snprintf(text, sizeof text, "content (model %zu levels, store %zu)", expect.size(),
             dut_content.size());
    fail(text);
  }
  if (uint64_t(model.size()) > outcome_max_size) outcome_max_size = model.size();

  // Registers lag the array by one cycle
  occupancy_after.push_back(model.size());
  occupancy_after.erase(occupancy_after.begin());
  const int expected_occupancy = occupancy_after[kLatency - 1];
  if (expected_occupancy > expected_high_water) expected_high_water = expected_occupancy;
  if (occupancy != expected_occupancy) fail("occupancy");
  if (high_water != expected_high_water) fail("high water");

  if (cycle_has_op || !cycle_ok) {
    if (cycle_ok) passed++;
    else failed++;
  }
}

extern "C" void ovf_model_report(long long* pass_count, long long* fail_count) {
  printf("ovf: ops update %llu insert %llu find %llu take %llu clear %llu other %llu\n",
         (unsigned long long)kind_count[kUpdate], (unsigned long long)kind_count[kInsert],
         (unsigned long long)kind_count[kFind], (unsigned long long)kind_count[kTake],
         (unsigned long long)kind_count[kClear],
         (unsigned long long)(kind_count[kNone] + kind_count[6] + kind_count[7]));
  printf("ovf: outcomes full %llu wrap %llu emptied %llu created %llu two-level finds %llu, "
         "peak occupancy %llu\n",
         (unsigned long long)outcome_full, (unsigned long long)outcome_wrap,
         (unsigned long long)outcome_emptied, (unsigned long long)outcome_created,
         (unsigned long long)outcome_two, (unsigned long long)outcome_max_size);
  printf("ovf: phase cycles directed %llu", (unsigned long long)gen.directed_ops);
  for (int p = 0; p < kNumPhases; p++)
    printf(" %s %llu", phase_name(p), (unsigned long long)gen.phase_ops[p]);
  printf("\n");

  // Early error
  printf("ovf: early checked %llu high %llu, random checked %llu wrap %llu full %llu, "
         "entry freed ahead %llu\n",
         (unsigned long long)early_checked, (unsigned long long)early_high,
         (unsigned long long)random_checked, (unsigned long long)random_wrap,
         (unsigned long long)random_full, (unsigned long long)random_freed);
  for (int c = 0; c < kNumEarlyCases; c++) {
    printf("ovf: directed %-21s flag %d:", early_case_name(c), int(early_case_flag(c)));
    for (int p = 0; p < kPlacements; p++)
      printf(" %s %llu", placement_name(p),
             (unsigned long long)directed_checked[c * kPlacements + p]);
    printf("\n");
  }
  for (int i = 0; i < kDirectedCases; i++) {
    if (directed_checked[i] != 1) {
      printf("ovf: MISMATCH directed %s %s checked %llu times\n",
             early_case_name(i / kPlacements), placement_name(i % kPlacements),
             (unsigned long long)directed_checked[i]);
      failed++;
    }
  }
  for (const Reach& reach : reach_minimum) {
    const uint64_t least = reach.per_thousand * gen.random_ops / 1000;
    if (*reach.hits < least) {
      printf("ovf: MISMATCH random traffic gave %llu %s, below %llu\n",
             (unsigned long long)*reach.hits, reach.name, (unsigned long long)least);
      failed++;
    }
  }
  *pass_count = (long long)passed;
  *fail_count = (long long)failed;
}
