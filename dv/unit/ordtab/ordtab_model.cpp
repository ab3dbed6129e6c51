// =============================================================================
// ordtab_model.cpp : order table reference model and stimulus
// =============================================================================

#include <svdpi.h>

#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace {

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
constexpr int kBooks = 16;
constexpr int kSets = 8192;
constexpr int kWays = 4;
constexpr int kStash = 16;
constexpr int kMaxClears = 40;
constexpr int kSetMask = kSets - 1;

// Pass time with no events: two cycles per set, plus the start and settle
// cycles and the completion cycle.
constexpr int64_t kIdlePassMax = 2 * kSets + 3;
constexpr uint64_t kMask33 = (uint64_t{1} << 33) - 1;

enum EventType { kNone = 0, kAdd = 1, kModify = 2, kDelete = 3, kExecute = 4, kClear = 5 };

enum Error {
  kErrNone = 0,
  kErrSeqGap = 1,
  kErrType = 2,
  kErrDupAdd = 3,
  kErrUnknown = 4,
  kErrZeroQty = 5,
  kErrOverExec = 6,
  kErrStashFull = 7,
};

// -----------------------------------------------------------------------------
// Set hashes
// -----------------------------------------------------------------------------
uint32_t fold(uint64_t v) {
  uint64_t r = (v & 0x1fff) ^ ((v >> 13) & 0x1fff) ^ ((v >> 26) & 0x1fff) ^
               ((v >> 39) & 0x1fff) ^ ((v >> 52) & 0x0fff);
  return static_cast<uint32_t>(r);
}

uint32_t hash0(int book, uint64_t id) {
  return fold(id) ^ (static_cast<uint32_t>(book & 0xf) << 9);
}

uint32_t hash1(int book, uint64_t id) {
  uint64_t m = id ^ (id << 23) ^ (id >> 17);
  uint32_t reversed = ((book & 1) << 3) | ((book & 2) << 1) | ((book & 4) >> 1) | ((book & 8) >> 3);
  return fold(m) ^ (reversed << 9) ^ 0x1a5b;
}

// Linear part of both hashes as one 26-bit word
uint32_t hash_linear(uint64_t id) {
  uint64_t m = id ^ (id << 23) ^ (id >> 17);
  return fold(id) | (fold(m) << 13);
}

// -----------------------------------------------------------------------------
// Records
// -----------------------------------------------------------------------------
struct Event {
  int type = 0;
  int type_valid = 0;
  int book = 0;
  int side = 0;
  uint64_t id = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  uint32_t seq = 0;
  uint64_t stamp = 0;
  int epoch = 0;
  int drop = 0;
  int stale = 0;
  int error = 0;
  int mark = -1;  // book whose ingress stale flag rises just before this event
};

struct Change {
  int valid = 0;
  uint64_t key = 0;
  uint64_t dqty = 0;
  int dcount = 0;
};

struct Expect {
  int64_t start = 0;
  Event ev;
  int side = 0;
  Change change0;
  Change change1;
  int stale_req = 0;
  int stale_book = 0;
  int stale_epoch = 0;
};

struct Slot {
  int valid = 0;
  int book = 0;
  int epoch = 0;
  uint64_t id = 0;
};

struct Order {
  int side = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  int half = 0;  // 0 or 1 for a set, 2 for the stash
  int set = 0;
  int way = 0;
};

uint64_t key_of(int side, uint32_t price) {
  int64_t p = static_cast<int32_t>(price);
  int64_t k = side ? p : -p;
  return static_cast<uint64_t>(k) & kMask33;
}

uint64_t delta(int64_t d) { return static_cast<uint64_t>(d) & kMask33; }

Change make_change(uint64_t key, int64_t dqty, int dcount) {
  Change c;
  c.valid = 1;
  c.key = key;
  c.dqty = delta(dqty);
  c.dcount = dcount & 3;
  return c;
}

// -----------------------------------------------------------------------------
// Reference model
// -----------------------------------------------------------------------------
class Model {
 public:
  Model() : sets_(2 * kSets * kWays) { reset(); }

  void reset() {
    for (auto &s : sets_) s = Slot();
    for (auto &s : stash_) s = Slot();
    for (int b = 0; b < kBooks; b++) {
      epoch_[b] = 0;
      stale_[b] = false;
      late_stale_[b] = false;
      clears_[b] = 0;
      orders_[b].clear();
      ids_[b].clear();
      where_[b].clear();
    }
  }

  int epoch(int book) const { return epoch_[book]; }
  bool stale(int book) const { return stale_[book] || late_stale_[book]; }
  void mark_stale(int book) { late_stale_[book] = true; }
  int clears(int book) const { return clears_[book]; }
  size_t live(int book) const { return ids_[book].size(); }
  bool has(int book, uint64_t id) const { return orders_[book].count(id) != 0; }
  const Order &order(int book, uint64_t id) const { return orders_[book].at(id); }
  const std::vector<uint64_t> &ids(int book) const { return ids_[book]; }

  size_t total_live() const {
    size_t n = 0;
    for (int b = 0; b < kBooks; b++) n += ids_[b].size();
    return n;
  }

  int stash_live() const {
    int n = 0;
    for (const auto &s : stash_) n += is_live(s) ? 1 : 0;
    return n;
  }

  // Expected result of one event, applied to the model state
  int written_half = -1;
  int written_set = -1;
  bool used_stash = false;
  int reused_ways = 0;
  int reused_stash = 0;

  Expect apply(const Event &ev) {
    written_half = -1;
    written_set = -1;
    used_stash = false;
    Expect x;
    x.ev = ev;
    x.side = ev.side;

    // Ingress hears of an error here late, so an event it dropped for its
    // sequence or type may still reach a book that this table made stale
    if (ev.drop && ev.type != kClear && stale_[ev.book]) {
      x.ev.stale = 1;
      x.ev.error = kErrNone;
      return x;
    }
    if (ev.drop) return x;
    const int b = ev.book;

    if (ev.type == kClear) {
      epoch_[b] = ev.epoch;
      stale_[b] = false;
      late_stale_[b] = false;
      clears_[b]++;
      orders_[b].clear();
      ids_[b].clear();
      where_[b].clear();
      for (auto &s : stash_) {
        if (s.valid && s.book == b) s.valid = 0;
      }
      // A clear starts only once no way of the book can hold its new epoch
      for (auto &s : sets_) {
        if (s.valid && s.book == b && s.epoch == ev.epoch) s.valid = 0;
      }
      return x;
    }
    if (ev.type < kAdd || ev.type > kExecute) return x;

    if (stale(b)) {
      x.ev.drop = 1;
      x.ev.stale = 1;
      x.ev.error = kErrNone;
      return x;
    }

    int error = kErrNone;
    auto it = orders_[b].find(ev.id);
    const bool found = it != orders_[b].end();

    switch (ev.type) {
      case kAdd:
        if (found) {
          error = kErrDupAdd;
        } else if (ev.qty == 0) {
          error = kErrZeroQty;
        } else if (!place(ev)) {
          error = kErrStashFull;
        } else {
          x.change0 = make_change(key_of(ev.side, ev.price), ev.qty, 1);
        }
        break;

      case kModify:
        if (!found) {
          error = kErrUnknown;
        } else {
          Order &o = it->second;
          x.side = o.side;
          if (ev.qty == 0) {
            error = kErrZeroQty;
          } else if (o.price == ev.price) {
            x.change0 = make_change(key_of(o.side, o.price),
                                    static_cast<int64_t>(ev.qty) - static_cast<int64_t>(o.qty), 0);
            o.qty = ev.qty;
          } else {
            x.change0 = make_change(key_of(o.side, o.price), -static_cast<int64_t>(o.qty), -1);
            x.change1 = make_change(key_of(o.side, ev.price), ev.qty, 1);
            o.price = ev.price;
            o.qty = ev.qty;
          }
          if (ev.qty != 0) touch_set(o);
        }
        break;

      case kDelete:
        if (!found) {
          error = kErrUnknown;
        } else {
          const Order &o = it->second;
          x.side = o.side;
          x.change0 = make_change(key_of(o.side, o.price), -static_cast<int64_t>(o.qty), -1);
          remove(b, ev.id);
        }
        break;

      default:  // execute
        if (!found) {
          error = kErrUnknown;
        } else {
          Order &o = it->second;
          x.side = o.side;
          if (ev.qty == 0) {
            error = kErrZeroQty;
          } else if (ev.qty < o.qty) {
            x.change0 = make_change(key_of(o.side, o.price), -static_cast<int64_t>(ev.qty), 0);
            o.qty -= ev.qty;
            touch_set(o);
          } else {
            x.change0 = make_change(key_of(o.side, o.price), -static_cast<int64_t>(o.qty), -1);
            if (ev.qty > o.qty) error = kErrOverExec;
            remove(b, ev.id);
          }
        }
        break;
    }

    if (error != kErrNone) {
      x.ev.error = error;
      x.ev.stale = 1;
      x.ev.drop = error == kErrOverExec ? 0 : 1;
      x.stale_req = 1;
      x.stale_book = b;
      x.stale_epoch = ev.epoch;
      stale_[b] = true;
    }
    return x;
  }

 private:
  Slot &slot(int half, int set, int way) { return sets_[(half * kSets + set) * kWays + way]; }

  // Entries of a stale book count as free, as those of an old epoch do
  bool is_live(const Slot &s) const {
    return s.valid && s.epoch == epoch_[s.book] && !stale(s.book);
  }

  bool held_by_stale(const Slot &s) const {
    return s.valid && s.epoch == epoch_[s.book] && stale(s.book);
  }

  // A set write drops the ways of dead epochs
  void touch_set(const Order &o) {
    used_stash = o.half == 2;
    if (o.half == 2) return;
    written_half = o.half;
    written_set = o.set;
    for (int w = 0; w < kWays; w++) {
      Slot &s = slot(o.half, o.set, w);
      if (!is_live(s)) s.valid = 0;
    }
  }

  bool place(const Event &ev) {
    const int b = ev.book;
    const int set[2] = {static_cast<int>(hash0(b, ev.id)), static_cast<int>(hash1(b, ev.id))};
    int count[2] = {0, 0};
    for (int h = 0; h < 2; h++) {
      for (int w = 0; w < kWays; w++) count[h] += is_live(slot(h, set[h], w)) ? 1 : 0;
    }
    Order o;
    o.side = ev.side;
    o.price = ev.price;
    o.qty = ev.qty;
    Slot fresh;
    fresh.valid = 1;
    fresh.book = b;
    fresh.epoch = ev.epoch;
    fresh.id = ev.id;

    if (count[0] < kWays || count[1] < kWays) {
      const int h = count[1] < count[0] ? 1 : 0;
      int way = 0;
      while (is_live(slot(h, set[h], way))) way++;
      o.half = h;
      o.set = set[h];
      o.way = way;
      if (held_by_stale(slot(h, set[h], way))) reused_ways++;
      touch_set(o);
      slot(h, set[h], way) = fresh;
    } else {
      int entry = 0;
      while (entry < kStash && is_live(stash_[entry])) entry++;
      if (entry == kStash) return false;
      if (held_by_stale(stash_[entry])) reused_stash++;
      o.half = 2;
      o.way = entry;
      stash_[entry] = fresh;
      used_stash = true;
    }
    orders_[b][ev.id] = o;
    where_[b][ev.id] = ids_[b].size();
    ids_[b].push_back(ev.id);
    return true;
  }

  void remove(int book, uint64_t id) {
    Order o = orders_[book].at(id);
    if (o.half == 2) {
      stash_[o.way].valid = 0;
      used_stash = true;
    } else {
      slot(o.half, o.set, o.way).valid = 0;
      touch_set(o);
    }
    orders_[book].erase(id);
    size_t pos = where_[book].at(id);
    uint64_t last = ids_[book].back();
    ids_[book][pos] = last;
    where_[book][last] = pos;
    ids_[book].pop_back();
    where_[book].erase(id);
  }

  std::vector<Slot> sets_;
  Slot stash_[kStash];
  int epoch_[kBooks];
  bool stale_[kBooks];
  bool late_stale_[kBooks];
  int clears_[kBooks];
  std::unordered_map<uint64_t, Order> orders_[kBooks];
  std::unordered_map<uint64_t, size_t> where_[kBooks];
  std::vector<uint64_t> ids_[kBooks];
};

// -----------------------------------------------------------------------------
// ID solver for chosen candidate sets
// -----------------------------------------------------------------------------
// Both hashes are affine over GF(2), so an ID that lands in chosen sets is a
// solution of a 26-row linear system. Free bits are filled at random.
bool solve_id(int book, int set0, int set1, bool use_half1, std::mt19937_64 &rng, uint64_t &id) {
  uint32_t target = (static_cast<uint32_t>(set0) ^ hash0(book, 0)) |
                    ((static_cast<uint32_t>(set1) ^ hash1(book, 0)) << 13);
  int rows = use_half1 ? 26 : 13;
  std::vector<uint64_t> mask(rows, 0);
  std::vector<int> rhs(rows, 0);
  for (int i = 0; i < rows; i++) {
    for (int j = 0; j < 64; j++) {
      if ((hash_linear(uint64_t{1} << j) >> i) & 1) mask[i] |= uint64_t{1} << j;
    }
    rhs[i] = (target >> i) & 1;
  }
  std::vector<int> pivot(rows, -1);
  int rank = 0;
  for (int col = 0; col < 64 && rank < rows; col++) {
    int r = rank;
    while (r < rows && !((mask[r] >> col) & 1)) r++;
    if (r == rows) continue;
    std::swap(mask[r], mask[rank]);
    std::swap(rhs[r], rhs[rank]);
    for (int k = 0; k < rows; k++) {
      if (k != rank && ((mask[k] >> col) & 1)) {
        mask[k] ^= mask[rank];
        rhs[k] ^= rhs[rank];
      }
    }
    pivot[rank] = col;
    rank++;
  }
  for (int r = rank; r < rows; r++) {
    if (rhs[r]) return false;
  }
  uint64_t x = rng();
  for (int r = 0; r < rank; r++) {
    uint64_t bit = uint64_t{1} << pivot[r];
    int parity = __builtin_parityll(mask[r] & x & ~bit);
    x = (x & ~bit) | (static_cast<uint64_t>(parity ^ rhs[r]) << pivot[r]);
  }
  id = x;
  return hash0(book, x) == static_cast<uint32_t>(set0) &&
         (!use_half1 || hash1(book, x) == static_cast<uint32_t>(set1));
}

// -----------------------------------------------------------------------------
// Stimulus and scoreboard
// -----------------------------------------------------------------------------
enum Action {
  kIdle = 0,
  kSend = 1,
  kReset = 2,
  kDone = 3,
  kArmRace = 4,
  kRaceWait = 5,
  kMarkPass = 6,
  kWaitPasses = 7,
  kWaitEnd = 8
};

struct Item {
  Action action = kIdle;
  Event ev;
  int half = 0;
  int target = 0;
};

enum Phase { kDirected, kCollide, kStale, kSameSet, kWrap, kRace, kWrapRace, kRate, kRandom, kFill, kFinished };

// Scrubber engine states as seen through the testbench
enum HalfState { kHalfDone = 0, kHalfRead = 1, kHalfFresh = 2, kHalfHeld = 3 };

struct ScrubView {
  int64_t cycle = -1;
  uint32_t block = 0;
  int passes = 0;
  int pointer[2] = {0, 0};
  int state[2] = {0, 0};
  int cancel[2] = {0, 0};
};

struct PassStats {
  int count = 0;
  int64_t total = 0;
  int64_t low = 0;
  int64_t high = 0;
  int64_t events = 0;
  void add(int64_t cycles, int64_t n) {
    if (count == 0 || cycles < low) low = cycles;
    if (count == 0 || cycles > high) high = cycles;
    total += cycles;
    events += n;
    count++;
  }
};

const char *phase_name(Phase p) {
  switch (p) {
    case kDirected: return "directed";
    case kCollide: return "stash";
    case kStale: return "stale";
    case kSameSet: return "same-set";
    case kWrap: return "wrap";
    case kRace: return "race";
    case kWrapRace: return "race-wrap";
    case kRate: return "rate";
    case kRandom: return "random";
    case kFill: return "fill";
    default: return "end";
  }
}

class Bench {
 public:
  explicit Bench(int seed) : rng_(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 1) {}

  int random_events = 200000;
  int reset_every = 10000;

  // ---------------------------------------------------------------------------
  // Next action for one even-cycle slot
  // ---------------------------------------------------------------------------
  int next(int64_t cycle, Event &out) {
    if (aborted_) return kDone;
    for (;;) {
      while (script_.empty()) {
        if (!advance()) return kDone;
      }
      Item &front = script_.front();
      if (front.action == kArmRace) {
        Item arm = front;
        script_.pop_front();
        arm_race(arm.half);
        continue;
      }
      if (front.action == kMarkPass) {
        pass_mark_ = passes_total_;
        script_.pop_front();
        continue;
      }
      if (front.action == kWaitPasses || front.action == kWaitEnd) {
        int step = pass_wait(front);
        if (step == kRaceGo) {
          script_.pop_front();
          continue;
        }
        return idle_slot();
      }
      if (front.action == kRaceWait) {
        int step = race_wait(front);
        if (step == kRaceGo) {
          script_.pop_front();
          continue;
        }
        if (step == kRaceIdle) return idle_slot();
        return send_now(cycle, race_dummy(), out);
      }
      break;
    }

    // A blocked clear waits at the head with everything behind it
    Item &head = script_.front();
    if (head.action == kSend && head.ev.type == kClear && !head.ev.drop &&
        ((view_.block >> head.ev.book) & 1)) {
      if (wait_start_ < 0) {
        wait_start_ = cycle;
        waits_++;
      } else if (cycle - wait_start_ > 3 * kIdlePassMax) {
        fail(cycle, "clear still blocked after three idle passes");
        aborted_ = true;
        return kDone;
      }
      return idle_slot();
    }
    if (head.action == kSend && head.ev.type == kClear && wait_start_ >= 0) {
      int64_t waited = cycle - wait_start_;
      if (waited > longest_wait_) longest_wait_ = waited;
      wait_start_ = -1;
    }

    Item item = script_.front();
    script_.pop_front();
    if (item.action == kReset) {
      model_.reset();
      expect_.clear();
      last_cycle_ = -100;
      resets_++;
      reset_scrub();
      return kReset;
    }
    if (item.action == kIdle) return idle_slot();
    return send_now(cycle, item.ev, out);
  }

  int idle_slot() {
    pass_idle_++;
    return kIdle;
  }

  int send_now(int64_t cycle, const Event &item_ev, Event &out) {
    pass_events_++;
    Event ev = finish(item_ev);
    const bool same_id = cycle == last_cycle_ + 2 && ev.book == last_ev_.book && ev.id == last_ev_.id &&
                         !ev.drop && !last_ev_.drop;
    const bool same_set = cycle == last_cycle_ + 2 && !ev.drop && last_half_ >= 0 &&
                          static_cast<int>(last_half_ == 0 ? hash0(ev.book, ev.id) : hash1(ev.book, ev.id)) == last_set_;
    if (ev.mark >= 0) {
      model_.mark_stale(ev.mark);
      stale_marks_++;
    }
    Expect x = model_.apply(ev);
    x.start = cycle;
    if (race_probe_) {
      race_probe_ = false;
      if (model_.written_half == race_half_ && model_.written_set == race_target_) {
        pass();
      } else {
        fail(cycle, "race probe add was not placed in the target set");
      }
    }
    if (same_id) cover_same_id_++;
    if (same_set && !same_id && ev.type >= kAdd && ev.type <= kExecute) cover_same_set_++;
    if (model_.used_stash) cover_stash_[ev.type & 7]++;
    last_cycle_ = cycle;
    last_ev_ = ev;
    last_half_ = model_.written_half;
    last_set_ = model_.written_set;
    if (!ev.drop) raised_[x.ev.error & 0xf]++;
    expect_.push_back(x);
    if (phase_ == kFill && ev.type == kAdd && x.ev.error == kErrStashFull) fill_stash_full_++;
    events_++;
    out = ev;
    return kSend;
  }

  // ---------------------------------------------------------------------------
  // Output compare
  // ---------------------------------------------------------------------------
  void check(int64_t cycle, const Event &got, int side, const Change &c0, const Change &c1,
             int stale_valid, int stale_book, int stale_epoch) {
    if (expect_.empty()) {
      fail(cycle, "output with no event in flight");
      return;
    }
    Expect x = expect_.front();
    expect_.pop_front();
    std::string why;
    if (cycle != x.start + 3) why += " latency";
    const Event &e = x.ev;
    if (got.type != e.type) why += " event_type";
    if (got.type_valid != e.type_valid) why += " type_valid";
    if (got.book != e.book) why += " book";
    if (got.side != e.side) why += " ev.side";
    if (got.id != e.id) why += " order_id";
    if (got.price != e.price) why += " price";
    if (got.qty != e.qty) why += " qty";
    if (got.seq != e.seq) why += " seq_num";
    if (got.stamp != e.stamp) why += " timestamp";
    if (got.epoch != e.epoch) why += " epoch";
    if (got.drop != e.drop) why += " drop";
    if (got.stale != e.stale) why += " stale";
    if (got.error != e.error) why += " error";
    if (side != x.side) why += " side";
    compare_change(c0, x.change0, "change0", why);
    compare_change(c1, x.change1, "change1", why);
    if (stale_valid != x.stale_req) why += " stale_req";
    if (x.stale_req && (stale_book != x.stale_book || stale_epoch != x.stale_epoch)) {
      why += " stale_req_fields";
    }
    if (why.empty()) {
      pass();
    } else {
      char text[512];
      std::snprintf(text, sizeof(text),
                    "event type %d book %d id %016llx started %lld:%s (exp drop %d err %d c0 %d/%09llx/%09llx/%d"
                    " got drop %d err %d c0 %d/%09llx/%09llx/%d)",
                    e.type, e.book, static_cast<unsigned long long>(e.id),
                    static_cast<long long>(x.start), why.c_str(), e.drop, e.error, x.change0.valid,
                    static_cast<unsigned long long>(x.change0.key),
                    static_cast<unsigned long long>(x.change0.dqty), x.change0.dcount, got.drop,
                    got.error, c0.valid, static_cast<unsigned long long>(c0.key),
                    static_cast<unsigned long long>(c0.dqty), c0.dcount);
      fail(cycle, text);
    }
  }

  void check_select(int64_t cycle, int book) {
    // The selected book belongs to the oldest event still waiting for S+2
    for (const auto &x : expect_) {
      if (x.start + 2 == cycle) {
        if (x.ev.book == book) {
          pass();
        } else {
          fail(cycle, "sel_book_s2");
        }
        return;
      }
    }
    fail(cycle, "sel_valid_s2 with no event at S+2");
  }

  void check_missing(int64_t cycle) {
    if (!expect_.empty() && cycle > expect_.front().start + 3) {
      fail(cycle, "event output missing at S+3");
      expect_.pop_front();
    }
  }

  void check_idle(int64_t cycle, int stash_count) {
    if (!expect_.empty()) return;
    if (stash_count == model_.stash_live()) {
      pass();
    } else {
      char text[128];
      std::snprintf(text, sizeof(text), "stash count %d, model %d", stash_count, model_.stash_live());
      fail(cycle, text);
    }
  }

  // ---------------------------------------------------------------------------
  // Scrubber: pass tracking and clear block
  // ---------------------------------------------------------------------------
  // Called once a cycle with the epochs the order table sees in that cycle.
  // A pass starts in the cycle in which the previous one is first counted, so
  // the epochs of that cycle become the oldest ones at its own completion.
  void scrub_view(const ScrubView &v) {
    if (v.passes != passes_seen_) {
      if (v.passes != ((passes_seen_ + 1) & 0xffff)) {
        fail(v.cycle, "scrub pass counter skipped");
      }
      for (int b = 0; b < kBooks; b++) {
        oldest_[b] = pass_start_[b];
        pass_start_[b] = model_.epoch(b);
      }
      if (last_pass_cycle_ >= 0) {
        int64_t cycles = v.cycle - last_pass_cycle_;
        if (pass_events_ == 0) {
          idle_stats_.add(cycles, 0);
          if (cycles <= kIdlePassMax) {
            pass();
          } else {
            char text[128];
            std::snprintf(text, sizeof(text), "idle pass took %lld cycles",
                          static_cast<long long>(cycles));
            fail(v.cycle, text);
          }
        } else if (pass_idle_ == 0 && phase_ == kRate) {
          rate_stats_[rate_mix_].add(cycles, pass_events_);
        }
      }
      passes_total_++;
      passes_seen_ = v.passes;
      if (edge_send_ >= 0) {
        const int64_t gap = v.cycle - edge_send_;
        if (gap >= 0 && gap < 16) {
          edge_hist_[gap / 2]++;
        } else {
          edge_far_++;
        }
        edge_send_ = -1;
      }
      last_pass_cycle_ = v.cycle;
      pass_events_ = 0;
      pass_idle_ = 0;
    }
    for (int h = 0; h < 2; h++) {
      if (v.cancel[h] && !view_.cancel[h]) cancels_[phase_ == kRace ? 1 : (phase_ == kWrapRace ? 2 : 0)]++;
    }

    // The block is registered, so it follows the previous cycle's state
    uint32_t expect = block_next_;
    block_next_ = 0;
    for (int b = 0; b < kBooks; b++) {
      if (((model_.epoch(b) + 1) & 0xf) == oldest_[b]) block_next_ |= 1u << b;
    }
    if (expect != v.block) {
      block_errors_++;
      if (block_errors_ <= 5) {
        char text[128];
        std::snprintf(text, sizeof(text), "clear_block %04x, expected %04x", v.block, expect);
        fail(v.cycle, text);
      }
    } else if (expect != view_.block || v.cycle == 0) {
      pass();
    }
    if (expect != 0) block_cycles_++;
    view_ = v;
  }

  void reset_scrub() {
    for (int b = 0; b < kBooks; b++) {
      oldest_[b] = 0;
      pass_start_[b] = 0;
    }
    passes_seen_ = 0;
    block_next_ = 0;
    last_pass_cycle_ = -1;
    pass_events_ = 0;
    pass_idle_ = 0;
    wait_start_ = -1;
    view_ = ScrubView();
  }

  void check_init(int64_t cycles) {
    if (cycles >= 8192 && cycles <= 8194) {
      pass();
    } else {
      char text[128];
      std::snprintf(text, sizeof(text), "init took %lld cycles", static_cast<long long>(cycles));
      fail(-1, text);
    }
  }

  void fail(int64_t cycle, const std::string &what) {
    failed_++;
    if (failed_ <= 20) {
      std::printf("ordtab: FAIL cycle %lld phase %s: %s\n", static_cast<long long>(cycle),
                  phase_name(phase_), what.c_str());
    }
  }

  void pass() { passed_++; }

  void report_pass(const char *name, const PassStats &st) {
    if (st.count == 0) {
      std::printf("ordtab: pass time %-28s none measured\n", name);
      return;
    }
    double cycles = static_cast<double>(st.total) / st.count;
    double rate = st.events > 0 ? static_cast<double>(st.total) / static_cast<double>(st.events) : 0.0;
    std::printf("ordtab: pass time %-28s %d passes, mean %.0f, min %lld, max %lld cycles",
                name, st.count, cycles, static_cast<long long>(st.low),
                static_cast<long long>(st.high));
    if (st.events > 0) std::printf(", %.2f cycles per event", rate);
    std::printf("\n");
  }

  void compare_change(const Change &got, const Change &exp, const char *name, std::string &why) {
    if (got.valid != exp.valid) {
      why += std::string(" ") + name + ".valid";
    } else if (exp.valid) {
      if ((got.key & kMask33) != exp.key) why += std::string(" ") + name + ".key";
      if ((got.dqty & kMask33) != exp.dqty) why += std::string(" ") + name + ".dqty";
      if ((got.dcount & 3) != exp.dcount) why += std::string(" ") + name + ".dcount";
    }
  }

  int finish_run(int stash_count) {
    if (!expect_.empty()) fail(-1, "events still in flight at the end");
    if (events_ == 0) fail(-1, "no events sent");
    if (phase_ != kFinished) fail(-1, "stimulus did not complete");
    std::printf("ordtab: %lld events, %d resets, final stash count %d\n",
                static_cast<long long>(events_), resets_, stash_count);
    std::printf("ordtab: back-to-back on one ID %d, on one set with another ID %d\n",
                cover_same_id_, cover_same_set_);
    std::printf("ordtab: stash writes by add %d, modify %d, delete %d, execute %d\n",
                cover_stash_[kAdd], cover_stash_[kModify], cover_stash_[kDelete], cover_stash_[kExecute]);
    std::printf("ordtab: raised DUP_ADD %d, UNKNOWN %d, ZERO_QTY %d, OVER_EXEC %d, STASH_FULL %d\n",
                raised_[kErrDupAdd], raised_[kErrUnknown], raised_[kErrZeroQty],
                raised_[kErrOverExec], raised_[kErrStashFull]);
    std::printf("ordtab: scrub passes %d, clear waits %d (longest %lld cycles), blocked cycles %lld\n",
                passes_total_, waits_, static_cast<long long>(longest_wait_),
                static_cast<long long>(block_cycles_));
    std::printf("ordtab: scrub writes cancelled by an event write %d in the race phase, %d elsewhere\n",
                cancels_[1], cancels_[0]);
    report_pass("idle", idle_stats_);
    report_pass("rate, half the events write", rate_stats_[0]);
    report_pass("rate, every event writes", rate_stats_[1]);
    std::printf("ordtab: stale marks %d, adds placed over a stale book's way %d, stash entry %d\n",
                stale_marks_, model_.reused_ways, model_.reused_stash);
    if (model_.reused_ways == 0 || model_.reused_stash == 0) {
      fail(-1, "no add was placed over a stale book's way and stash entry");
    }
    if (waits_ == 0) fail(-1, "no clear was ever blocked");
    if (cancels_[1] < kRaceRounds) fail(-1, "a directed race round did not cancel its scrub write");
    std::printf("ordtab: race-wrap scrub writes cancelled %d in %d rounds\n", cancels_[2], kWrapRaceRounds);
    std::printf("ordtab: pass-start sweep, cycles from the set write's event to the pass count:");
    for (int i = 0; i < 8; i++) std::printf(" %d:%d", 2 * i, edge_hist_[i]);
    std::printf(" more:%d\n", edge_far_);
    if (cancels_[2] < kWrapRaceRounds) fail(-1, "a race-wrap round did not cancel its scrub write");
    if (idle_stats_.count == 0) fail(-1, "no idle pass was measured");
    for (int mix = 0; mix < 2; mix++) {
      if (rate_stats_[mix].count < 2) fail(-1, "fewer than two passes completed at full rate");
    }
    std::printf("ordtab: %d passed, %d failed\n", passed_, failed_);
    return failed_;
  }

 private:
  // ---------------------------------------------------------------------------
  // Script helpers
  // ---------------------------------------------------------------------------
  Event make(int type, int book, uint64_t id, int side, int32_t price, uint32_t qty) {
    Event ev;
    ev.type = type;
    ev.book = book;
    ev.id = id;
    ev.side = side;
    ev.price = static_cast<uint32_t>(price);
    ev.qty = qty;
    return ev;
  }

  void send(int type, int book, uint64_t id, int side, int32_t price, uint32_t qty) {
    Item item;
    item.action = kSend;
    item.ev = make(type, book, id, side, price, qty);
    script_.push_back(item);
  }

  void send_marked(int type, int book, uint64_t id, int side, int32_t price, uint32_t qty, int mark) {
    send(type, book, id, side, price, qty);
    script_.back().ev.mark = mark;
  }

  void send_dropped(int type, int book, int kind) {
    Item item;
    item.action = kSend;
    item.ev = make(type, book, rng_(), static_cast<int>(rng_() & 1), static_cast<int32_t>(rng_()),
                   static_cast<uint32_t>(rng_()));
    item.ev.drop = 1;
    if (kind == 0) {
      item.ev.stale = 1;
    } else if (kind == 1) {
      item.ev.stale = 1;
      item.ev.error = kErrSeqGap;
    } else {
      item.ev.type = (rng_() % 3 == 0) ? 0 : 6 + static_cast<int>(rng_() & 1);
      item.ev.error = kErrType;
    }
    script_.push_back(item);
  }

  void idle(int slots) {
    for (int i = 0; i < slots; i++) script_.push_back(Item());
  }

  void reset() {
    Item item;
    item.action = kReset;
    script_.push_back(item);
  }

  // Epoch, sequence and stamp are filled at issue time
  Event finish(Event ev) {
    ev.type_valid = (ev.type >= kAdd && ev.type <= kClear) ? 1 : 0;
    ev.seq = static_cast<uint32_t>(rng_());
    ev.stamp = rng_();
    if (ev.type == kClear && !ev.drop) {
      ev.epoch = (model_.epoch(ev.book) + 1) & 0xf;
    } else {
      ev.epoch = model_.epoch(ev.book);
    }
    return ev;
  }

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  bool advance() {
    if (phase_ != kFinished && started_ &&
        !(phase_ == kRandom && (random_left_ > 0 || storm_left_ > 0)) &&
        !(phase_ == kRate && (rate_left_ > 0 || rate_mix_ == 0))) {
      std::printf("ordtab: phase %-8s done at %lld events, %d passed, %d failed\n",
                  phase_name(phase_), static_cast<long long>(events_), passed_, failed_);
    }
    if (!started_) {
      started_ = true;
      phase_ = kDirected;
      build_directed();
      return true;
    }
    switch (phase_) {
      case kDirected:
        phase_ = kCollide;
        reset();
        build_collide();
        return true;
      case kCollide:
        phase_ = kStale;
        reset();
        build_stale();
        return true;
      case kStale:
        phase_ = kSameSet;
        reset();
        build_tie();
        build_same_set();
        return true;
      case kSameSet:
        phase_ = kWrap;
        reset();
        build_wrap();
        return true;
      case kWrap:
        phase_ = kRace;
        reset();
        build_race();
        return true;
      case kRace:
        phase_ = kWrapRace;
        reset();
        build_wrap_race();
        return true;
      case kWrapRace:
        phase_ = kRate;
        reset();
        rate_mix_ = 0;
        rate_left_ = kRateEvents;
        build_rate_start();
        return true;
      case kRate:
        if (rate_left_ > 0) {
          build_rate_slot();
          return true;
        }
        if (rate_mix_ == 0) {
          // The pass under way spans both mixes and is not measured
          rate_mix_ = 1;
          rate_left_ = kRateEvents;
          pass_idle_++;
          return true;
        }
        phase_ = kRandom;
        reset();
        random_left_ = random_events;
        storm_left_ = random_events / 10;
        since_reset_ = 0;
        return true;
      case kRandom:
        if (random_left_ > 0 || storm_left_ > 0) {
          build_random_slot();
          return true;
        }
        phase_ = kFill;
        reset();
        build_fill();
        return true;
      case kFill:
        report_fill();
        phase_ = kFinished;
        return false;
      default:
        return false;
    }
  }

  void build_directed() {
    // Add, modify, execute and delete on one order
    send(kAdd, 0, 0x1001, 0, 100, 10);
    send(kAdd, 0, 0x1002, 1, 105, 5);
    send(kModify, 0, 0x1001, 1, 100, 20);
    send(kModify, 0, 0x1001, 1, 99, 7);
    send(kModify, 0, 0x1001, 0, 99, 7);
    send(kExecute, 0, 0x1001, 0, 0, 3);
    send(kExecute, 0, 0x1001, 0, 0, 4);
    send(kDelete, 0, 0x1002, 0, 0, 0);
    send(kDelete, 0, 0x1002, 0, 0, 0);
    idle(3);

    // Error rows, each recovered by a clear
    send(kAdd, 1, 0x2001, 1, -50, 8);
    send(kExecute, 1, 0x2001, 0, 0, 9);
    send(kAdd, 1, 0x2002, 1, -50, 8);
    send(kClear, 1, 0, 0, 0, 0);
    send(kAdd, 1, 0x2002, 0, -50, 8);
    send(kAdd, 1, 0x2002, 0, -51, 9);
    send(kModify, 1, 0x2002, 0, -51, 9);
    send(kClear, 1, 0, 0, 0, 0);
    send(kDelete, 1, 0x2002, 0, 0, 0);
    send(kClear, 1, 0, 0, 0, 0);
    send(kAdd, 1, 0x2003, 1, 7, 0);
    send(kClear, 1, 0, 0, 0, 0);
    send(kAdd, 1, 0x2004, 1, 7, 70);
    send(kModify, 1, 0x2004, 0, 8, 0);
    send(kClear, 1, 0, 0, 0, 0);
    send(kAdd, 1, 0x2005, 0, 7, 70);
    send(kExecute, 1, 0x2005, 1, 0, 0);
    send(kClear, 1, 0, 0, 0, 0);
    send(kModify, 1, 0x2006, 0, 1, 1);
    send(kClear, 1, 0, 0, 0, 0);
    send(kExecute, 1, 0x2006, 0, 1, 1);
    send(kClear, 1, 0, 0, 0, 0);
    idle(2);

    // Orders are forgotten by a clear, other books keep theirs
    send(kAdd, 2, 0x3001, 0, 500, 1);
    send(kAdd, 3, 0x3001, 1, 501, 2);
    send(kClear, 2, 0, 0, 0, 0);
    send(kDelete, 3, 0x3001, 0, 0, 0);
    send(kDelete, 2, 0x3001, 0, 0, 0);
    send(kClear, 2, 0, 0, 0, 0);
    send(kAdd, 2, 0x3001, 1, 502, 3);
    send(kExecute, 2, 0x3001, 0, 0, 3);

    // Dropped upstream, including undefined types
    for (int k = 0; k < 3; k++) send_dropped(kAdd + k, 4, k);
    send(kAdd, 4, 0x4001, 0, -2147483647 - 1, 0xffffffffu);
    send_dropped(kDelete, 4, 0);
    send(kModify, 4, 0x4001, 0, -2147483647 - 1, 1);
    send(kModify, 4, 0x4001, 0, 2147483647, 0xffffffffu);
    send(kExecute, 4, 0x4001, 0, 0, 0xfffffffeu);
    send(kModify, 4, 0x4001, 0, 2147483647, 0xffffffffu);
    send(kExecute, 4, 0x4001, 0, 0, 0xffffffffu);
    send(kAdd, 4, 0x4001, 1, 0, 1);
    send(kClear, 4, 0, 0, 0, 0);
    idle(4);

    // Back-to-back on one order with no gap between events
    for (int round = 0; round < 8; round++) {
      uint64_t id = 0x5000 + round;
      int book = 5 + (round & 3);
      send(kAdd, book, id, round & 1, 1000 + round, 50);
      send(kModify, book, id, 0, 1000 + round, 60);
      send(kModify, book, id, 0, 990, 40);
      send(kExecute, book, id, 0, 0, 15);
      send(kModify, book, id, 0, 990, 25);
      send(kExecute, book, id, 0, 0, 25);
      send(kAdd, book, id, 1, 995, 5);
      send(kDelete, book, id, 0, 0, 0);
      send(kAdd, book, id, 0, 996, 6);
      send(kAdd, book, id, 0, 996, 6);
      send(kClear, book, 0, 0, 0, 0);
      send(kAdd, book, id, 0, 997, 7);
    }
    idle(4);
  }

  // Colliding IDs for one book land in the same pair of sets
  std::vector<uint64_t> colliding(int book, int set0, int set1, int count, bool both = true) {
    std::vector<uint64_t> out;
    while (static_cast<int>(out.size()) < count) {
      uint64_t id;
      if (!solve_id(book, set0, set1, both, rng_, id)) {
        fail(-1, "no ID solves the chosen sets");
        break;
      }
      bool fresh = true;
      for (uint64_t v : out) fresh = fresh && v != id;
      if (fresh) out.push_back(id);
    }
    return out;
  }

  void build_collide() {
    // Book 0 fills its two sets and 10 stash entries
    std::vector<uint64_t> a = colliding(0, 0x0123, 0x1abc, 20);
    for (size_t i = 0; i < 18; i++) send(kAdd, 0, a[i], static_cast<int>(i & 1), 200 + i, 10 + i);
    idle(3);

    // Book 1 takes the last 6 entries, then overflows the stash
    std::vector<uint64_t> b = colliding(1, 0x0123, 0x1abc, 15);
    for (size_t i = 0; i < b.size(); i++) send(kAdd, 1, b[i], 1, 300 + i, 5);
    send(kAdd, 1, b[0] ^ 1, 1, 300, 5);
    idle(3);

    // Another book is full too, then book 0 frees stash entries
    std::vector<uint64_t> c = colliding(2, 0x0777, 0x0777, 9);
    for (size_t i = 0; i < 8; i++) send(kAdd, 2, c[i], 0, 400, 1);
    send(kAdd, 2, c[8], 0, 400, 1);
    send(kClear, 2, 0, 0, 0, 0);
    send(kDelete, 0, a[10], 0, 0, 0);
    send(kModify, 0, a[11], 0, 211, 99);
    send(kModify, 0, a[12], 0, 150, 98);
    send(kExecute, 0, a[13], 0, 0, 4);
    send(kExecute, 0, a[14], 0, 0, 24);
    for (size_t i = 0; i < 8; i++) send(kAdd, 2, c[i], 1, 401, 2);
    send(kAdd, 2, c[8], 1, 401, 2);
    idle(3);

    // Way orders of a full set, then a free way is reused
    send(kDelete, 0, a[2], 0, 0, 0);
    send(kAdd, 0, a[18], 0, 0, 1);
    send(kModify, 0, a[3], 0, 5, 5);
    send(kDelete, 0, a[18], 0, 0, 0);
    send(kAdd, 0, a[19], 1, 6, 6);
    send(kAdd, 0, a[2], 1, 7, 7);
    idle(3);

    // A clear frees book 0 entries, book 1 recovers and refills them
    send(kClear, 0, 0, 0, 0, 0);
    send(kClear, 1, 0, 0, 0, 0);
    for (size_t i = 0; i < b.size(); i++) send(kAdd, 1, b[i], 0, 310, 3);
    for (size_t i = 0; i < 8; i++) send(kDelete, 1, b[i], 0, 0, 0);
    for (size_t i = 0; i < a.size(); i++) send(kAdd, 0, a[i], 0, 200, 1);
    for (size_t i = 0; i < 8; i++) send(kExecute, 1, b[14 - i], 0, 0, 3);
    send(kExecute, 2, c[0], 0, 0, 5);
    send(kAdd, 2, c[0], 0, 0, 5);
    idle(4);
  }

  // Ways and stash entries of a stale book are free for other books. A book
  // goes stale by an error here or by its ingress flag, which can rise while
  // events of the book are already past ingress.
  void build_stale() {
    const int s0 = 0x0456, s1 = 0x1bcd;

    // Book 3 fills both sets and 12 stash entries, book 4 the last 4
    std::vector<uint64_t> a = colliding(3, s0, s1, 20);
    std::vector<uint64_t> b = colliding(4, s0, s1, 4);
    for (size_t i = 0; i < a.size(); i++) send(kAdd, 3, a[i], 0, 600 + i, 5);
    for (size_t i = 0; i < b.size(); i++) send(kAdd, 4, b[i], 1, 700 + i, 6);
    idle(3);

    // Book 3 turns stale behind a modify that still writes its set
    send(kModify, 3, a[0], 0, 650, 9);
    send_marked(kModify, 3, a[1], 0, 651, 9, 3);
    idle(3);

    // Book 7 takes every way and entry that book 3 held, then book 5 finds none
    std::vector<uint64_t> d = colliding(7, s0, s1, 20);
    for (size_t i = 0; i < d.size(); i++) send(kAdd, 7, d[i], 1, 800 + i, 7);
    send(kAdd, 5, colliding(5, s0, s1, 1)[0], 0, 850, 8);
    send(kModify, 7, d[2], 1, 801, 3);
    send(kExecute, 7, d[9], 0, 0, 2);
    send(kDelete, 7, d[10], 0, 0, 0);
    send(kDelete, 3, a[2], 0, 0, 0);
    idle(3);

    // Events that ingress dropped right behind a duplicate add of book 6
    send(kAdd, 6, 0x6001, 0, 100, 10);
    send(kAdd, 6, 0x6001, 0, 100, 1);
    send_dropped(kAdd, 6, 2);
    send_dropped(kModify, 6, 1);
    idle(1);
    send_dropped(kDelete, 6, 2);
    send(kClear, 6, 0, 0, 0, 0);
    send_dropped(kAdd, 6, 2);
    idle(3);

    // Book 3 recovers by a clear and adds again
    send(kClear, 3, 0, 0, 0, 0);
    send(kClear, 5, 0, 0, 0, 0);
    send(kClear, 7, 0, 0, 0, 0);
    for (size_t i = 0; i < 6; i++) send(kAdd, 3, a[i], 0, 610 + i, 4);
    idle(4);

    // Ways of a book marked by another book's event, then stash entries of a
    // book that an over-execute has just made stale, taken at once
    reset();
    const int t0 = 0x0a0a, t1 = 0x1717;
    std::vector<uint64_t> e = colliding(8, t0, t1, 8);
    std::vector<uint64_t> g = colliding(9, t0, t1, 16);
    std::vector<uint64_t> h = colliding(10, t0, t1, 1);
    std::vector<uint64_t> k = colliding(11, t0, t1, 12);
    for (size_t i = 0; i < e.size(); i++) send(kAdd, 8, e[i], 0, 900, 1);
    for (size_t i = 0; i < g.size(); i++) send(kAdd, 9, g[i], 1, 901, 2);
    send_marked(kAdd, 10, h[0], 0, 902, 3, 8);
    send(kExecute, 9, g[0], 0, 0, 3);
    for (size_t i = 0; i < k.size(); i++) send(kAdd, 11, k[i], 1, 903, 4);
    send(kDelete, 8, e[0], 0, 0, 0);
    send(kModify, 10, h[0], 0, 904, 5);
    idle(3);
    send(kClear, 8, 0, 0, 0, 0);
    send(kClear, 9, 0, 0, 0, 0);
    for (size_t i = 0; i < 4; i++) send(kAdd, 8, e[i], 0, 905, 6);
    idle(4);
  }

  // The tie rule decides whether a later add still finds a way
  void build_tie() {
    for (int round = 0; round < 4; round++) {
      int book = 12 + round;
      int u = 0x100 + round, t = 0x200 + round, x = 0x300 + round, y = 0x400 + round;
      std::vector<uint64_t> full = colliding(book, u, t, 8);
      std::vector<uint64_t> tie = colliding(book, x, y, 1);
      std::vector<uint64_t> later = colliding(book, u, y, 4);
      if (round & 1) {
        // Mirror case: half 1 must win only on fewer live ways
        later = colliding(book, x, t, 4);
      }
      for (uint64_t id : full) send(kAdd, book, id, 0, 10, 1);
      send(kAdd, book, tie[0], 1, 11, 1);
      for (uint64_t id : later) send(kAdd, book, id, 0, 12, 1);
      idle(3);
    }
  }

  void build_same_set() {
    // Orders of several books meet in one half-0 set
    for (int round = 0; round < 6; round++) {
      int set0 = static_cast<int>(rng_() % kSets);
      std::vector<uint64_t> ids[4];
      for (int b = 0; b < 4; b++) ids[b] = colliding(8 + b, set0, 0, 6, false);
      for (int i = 0; i < 6; i++) {
        for (int b = 0; b < 4; b++) send(kAdd, 8 + b, ids[b][i], b & 1, 100 + i, 1 + i);
      }
      for (int i = 0; i < 6; i++) {
        int b = i % 4;
        send(kModify, 8 + b, ids[b][i], 0, 120, 3);
        send(kDelete, 8 + b, ids[b][5 - i], 0, 0, 0);
      }
      send(kClear, 8 + (round % 4), 0, 0, 0, 0);
      for (int i = 0; i < 6; i++) send(kAdd, 8 + (round % 4), ids[round % 4][i], 1, 90, 9);
      idle(static_cast<int>(rng_() % 3));
    }
    idle(4);
  }

  // ---------------------------------------------------------------------------
  // Epoch reuse
  // ---------------------------------------------------------------------------
  // Book 7 is cleared 21 times and keeps six orders of every epoch in the
  // table. Once its epoch comes round again, the orders of that epoch's first
  // use must be unknown and can be added afresh. Book 6 keeps event writes
  // going meanwhile.
  void build_wrap() {
    constexpr int kBook = 7;
    constexpr int kRounds = 21;
    std::vector<uint64_t> kept[kRounds];
    std::vector<uint64_t> background;
    for (int k = 0; k < kRounds; k++) {
      for (int i = 0; i < 6; i++) kept[k].push_back(rng_());
      if (k >= 16) {
        const auto &old = kept[k - 16];
        for (int i = 0; i < 4; i++) send(kAdd, kBook, old[i], i & 1, 700 + i, 10 + i);
        for (int i = 0; i < 4; i++) send(kModify, kBook, old[i], 0, 710 + i, 20 + i);
      }
      for (int i = 0; i < 6; i++) send(kAdd, kBook, kept[k][i], i & 1, 600 + k, 1 + i);
      for (int i = 0; i < 4; i++) {
        background.push_back(rng_());
        send(kAdd, 6, background.back(), i & 1, 900 + i, 5);
      }
      if (background.size() > 8) {
        send(kDelete, 6, background[background.size() - 8], 0, 0, 0);
        send(kModify, 6, background[background.size() - 7], 0, 950, 6);
      }
      if (k >= 16) send(kExecute, kBook, kept[k - 16][4], 0, 0, 1);
      send(kClear, kBook, 0, 0, 0, 0);
    }
    idle(8);
  }

  // ---------------------------------------------------------------------------
  // Scrub write race
  // ---------------------------------------------------------------------------
  // An add lands on the set the scrubber has just read, in the half under
  // test, while an event read holds the scrub write back. The scrub write must
  // be dropped, and every order of the set must survive.
  void build_race() {
    send(kDelete, 15, rng_(), 0, 0, 0);
    idle(2);
    for (int round = 0; round < kRaceRounds; round++) {
      Item arm;
      arm.action = kArmRace;
      arm.half = round & 1;
      script_.push_back(arm);
      idle(2);
    }
    idle(4);
  }

  uint64_t race_id(int book, int half, int target, int other) {
    uint64_t id = 0;
    const int set0 = half == 0 ? target : other;
    const int set1 = half == 0 ? other : target;
    if (!solve_id(book, set0, set1, true, rng_, id)) fail(-1, "race ID solve");
    return id;
  }

  // Placement by live count puts the probe add into the half under test
  void arm_race(int half) {
    const int target = (view_.pointer[half] + 48) & kSetMask;
    int other = static_cast<int>(pick(kSets));
    if (other == target) other = (other + 1) & kSetMask;
    std::vector<uint64_t> ids;
    for (int i = 0; i < 4; i++) ids.push_back(race_id(13, half, target, other));
    const uint64_t stale_id = race_id(14, half, target, other);
    const uint64_t stale_before = race_id(14, half, (target - 1) & kSetMask, other);

    std::vector<Item> items;
    auto add = [&](int type, int book, uint64_t id, int32_t price, uint32_t qty) {
      Item item;
      item.action = kSend;
      item.ev = make(type, book, id, 0, price, qty);
      items.push_back(item);
    };
    add(kAdd, 13, ids[0], 300, 1);
    add(kAdd, 13, ids[1], 301, 2);
    if (half == 1) add(kAdd, 13, ids[2], 302, 3);
    add(kAdd, 14, stale_id, 303, 4);
    add(kAdd, 14, stale_before, 303, 4);
    add(kClear, 14, 0, 0, 0);
    Item wait;
    wait.action = kRaceWait;
    wait.half = half;
    wait.target = target;
    items.push_back(wait);
    add(kAdd, 13, ids[3], 304, 5);
    items.push_back(Item());
    items.back().action = kSend;
    items.back().ev = race_dummy();
    items.push_back(Item());
    add(kModify, 13, ids[3], 305, 6);
    add(kModify, 13, ids[0], 306, 7);
    add(kModify, 13, ids[1], 307, 8);
    if (half == 1) add(kExecute, 13, ids[2], 0, 3);
    add(kDelete, 13, ids[3], 0, 0);
    items.push_back(Item());
    script_.insert(script_.begin(), items.begin(), items.end());
    race_half_ = half;
    race_target_ = target;
  }

  // The probe add goes when the scrubber will read the target set two cycles
  // later. Close to the target, read-only events of the stale book 15 fill
  // every slot, so the scrubber reads only in even cycles. The set before the
  // target holds a dead way, and the probe goes in the cycle its write is due.
  enum RaceStep { kRaceGo, kRaceIdle, kRaceShift };

  int race_wait(const Item &wait) {
    const int h = wait.half;
    const int distance = (wait.target - 1 - view_.pointer[h]) & kSetMask;
    if (++race_waited_ > 40000) {
      fail(view_.cycle, "race target set never came round");
      race_waited_ = 0;
      return kRaceGo;
    }
    if (distance == 0 && (view_.state[h] == kHalfFresh ||
                          (view_.state[h] == kHalfHeld && !view_.cancel[h]))) {
      race_waited_ = 0;
      race_probe_ = true;
      race_half_ = h;
      race_target_ = wait.target;
      return kRaceGo;
    }
    if (distance > 8 && distance > kSets - 16) {
      char text[160];
      std::snprintf(text, sizeof(text), "scrubber passed the race target %d before the probe (pointer %d, state %d)",
                    wait.target, view_.pointer[h], view_.state[h]);
      fail(view_.cycle, text);
      race_waited_ = 0;
      return kRaceGo;
    }
    if (distance <= 8) {
      race_dummies_++;
      return kRaceShift;
    }
    return kRaceIdle;
  }

  Event race_dummy() { return make(kDelete, 15, rng_(), 0, 0, 0); }

  // ---------------------------------------------------------------------------
  // Scrub race followed by an epoch wrap
  // ---------------------------------------------------------------------------
  // A probe add cancels the scrub write of a set that holds a victim's dead
  // way, in the first pass to start after the victim's clear. The victim then
  // wraps its epoch before the next pass reaches the set, so the event write
  // itself must have dropped the way. Each round has its own victim, because a
  // book that has just wrapped would make the next round's clear wait.
  //
  // The pass-start sweep writes a set of book 12 just before a pass ends and
  // clears the book at once, for the first sets of half 0 at several
  // distances from the end. The old order must be unknown after the wrap.
  void build_wrap_race() {
    send(kDelete, 15, rng_(), 0, 0, 0);
    idle(2);
    for (int round = 0; round < kWrapRaceRounds; round++) build_wrap_round(round);
    static const int kDistances[] = {0, 1, 2, 3, 4, 6, 8, 12};
    for (int set = 0; set < 3; set++) {
      for (int k : kDistances) build_edge_round(set, k);
    }
    idle(4);
  }

  void push_action(Action action, int half, int target) {
    Item item;
    item.action = action;
    item.half = half;
    item.target = target;
    script_.push_back(item);
  }

  void build_wrap_round(int round) {
    const int kVictim = round;
    const int target = 300 + 64 * round;
    const uint64_t victim = race_id(kVictim, 0, target, static_cast<int>(pick(kSets)));
    const uint64_t before = race_id(kVictim, 0, target - 1, static_cast<int>(pick(kSets)));
    const uint64_t probe = race_id(13, 0, target, static_cast<int>(pick(kSets)));
    push_action(kMarkPass, 0, 0);
    push_action(kWaitPasses, 0, 1);
    send(kAdd, kVictim, victim, 0, 500, 5);
    send(kAdd, kVictim, before, 1, 501, 6);
    push_action(kWaitEnd, 0, 64);
    send(kClear, kVictim, 0, 0, 0, 0);
    push_action(kMarkPass, 0, 0);
    push_action(kWaitPasses, 0, 1);
    push_action(kRaceWait, 0, target);
    script_.back().half = 0;
    send(kAdd, 13, probe, 1, 502, 7);
    script_.push_back(Item());
    script_.back().action = kSend;
    script_.back().ev = race_dummy();
    idle(1);
    push_action(kWaitPasses, 0, 2);
    for (int i = 0; i < 15; i++) send(kClear, kVictim, 0, 0, 0, 0);
    send(kAdd, kVictim, victim, 1, 510, 8);
    send(kAdd, kVictim, before, 0, 511, 9);
    send(kDelete, kVictim, victim, 0, 0, 0);
    send(kDelete, kVictim, before, 0, 0, 0);
    send(kDelete, 13, probe, 0, 0, 0);
    idle(4);
  }

  void build_edge_round(int set, int distance) {
    constexpr int kVictim = 12;
    const uint64_t id = race_id(kVictim, 0, set, 4096 + static_cast<int>(pick(kSets / 2)));
    push_action(kMarkPass, 0, 0);
    push_action(kWaitPasses, 0, 1);
    send(kAdd, kVictim, id, 0, 600, 3);
    push_action(kWaitEnd, 0, distance);
    send(kModify, kVictim, id, 0, 600, 4);
    send(kClear, kVictim, 0, 0, 0, 0);
    for (int i = 0; i < 15; i++) send(kClear, kVictim, 0, 0, 0, 0);
    send(kAdd, kVictim, id, 1, 601, 5);
    send(kDelete, kVictim, id, 0, 0, 0);
    idle(2);
  }

  // Pass-count waits and the wait for the end of a pass in half 0
  int pass_wait(const Item &wait) {
    if (++pass_waited_ > 4 * kIdlePassMax) {
      char text[160];
      std::snprintf(text, sizeof(text), "scrubber pass never came round (wait %d for %d, passes %d from %d, pointer %d)",
                    wait.action, wait.target, passes_total_, pass_mark_, view_.pointer[0]);
      fail(view_.cycle, text);
      pass_waited_ = 0;
      return kRaceGo;
    }
    if (wait.action == kWaitPasses) {
      if (passes_total_ >= pass_mark_ + wait.target) {
        pass_waited_ = 0;
        return kRaceGo;
      }
      return kRaceIdle;
    }
    if (view_.pointer[0] >= kSets - 2 - wait.target) {
      pass_waited_ = 0;
      if (phase_ == kWrapRace && wait.target < 64) edge_send_ = view_.cycle;
      return kRaceGo;
    }
    return kRaceIdle;
  }

  // ---------------------------------------------------------------------------
  // Full rate
  // ---------------------------------------------------------------------------
  // An event every slot over books 0 to 11 with about 3,000 live orders. In
  // the first mix half the events are reads of the stale book 15, which write
  // nothing. In the second every event writes a set.
  void build_rate_start() { send(kDelete, 15, rng_(), 0, 0, 0); }

  void build_rate_slot() {
    rate_left_--;
    if (rate_mix_ == 0 && pick(2) == 0) {
      send(kDelete, 15, rng_(), 0, 0, 0);
      return;
    }
    const int book = static_cast<int>(pick(12));
    const auto &ids = model_.ids(book);
    const bool grow = model_.total_live() < 3000;
    if (ids.empty() || pick(100) < (grow ? 60u : 30u)) {
      send(kAdd, book, rng_(), static_cast<int>(pick(2)), price_near(book), 1 + pick(1000));
      return;
    }
    const uint64_t id = ids[pick(static_cast<uint32_t>(ids.size()))];
    const Order &o = model_.order(book, id);
    const uint32_t roll = pick(100);
    if (roll < 40) {
      send(kDelete, book, id, 0, 0, 0);
    } else if (roll < 70) {
      int32_t price = pick(2) ? static_cast<int32_t>(o.price) : price_near(book);
      send(kModify, book, id, 0, price, 1 + pick(1000));
    } else {
      send(kExecute, book, id, 0, 0, o.qty > 1 ? 1 + pick(o.qty - 1) : o.qty);
    }
  }

  // ---------------------------------------------------------------------------
  // Random traffic, one slot at a time
  // ---------------------------------------------------------------------------
  uint32_t pick(uint32_t n) { return static_cast<uint32_t>(rng_() % n); }

  int32_t price_near(int book) {
    int32_t base = (book % 3 == 0) ? -5000 : 1000 + 100 * book;
    return base + static_cast<int32_t>(pick(200)) - 100;
  }

  uint32_t qty_draw() {
    if (pick(100) == 0) return 0xffffffffu - pick(4);
    return 1 + pick(1000);
  }

  uint64_t hot_id(int book) {
    if (!hot_ready_) {
      for (int b = 0; b < kBooks; b++) {
        hot_set0_[b] = static_cast<int>(rng_() % kSets);
        hot_set1_[b] = static_cast<int>(rng_() % kSets);
      }
      hot_ready_ = true;
    }
    uint64_t id = 0;
    if (!solve_id(book, hot_set0_[book], hot_set1_[book], true, rng_, id)) fail(-1, "hot ID solve");
    return id;
  }

  // Four books draw from 20 IDs each that share one pair of sets
  void build_storm_slot() {
    if (pool_[0].empty()) {
      for (int b = 0; b < 4; b++) pool_[b] = colliding(b, 0x40 + b, 0x1f00 + b, 20);
    }
    storm_left_--;
    if (pick(100) < 10) {
      idle(1);
      return;
    }
    int book = static_cast<int>(pick(4));
    if (model_.stale(book)) {
      if (model_.clears(book) < kMaxClears && pick(100) < 30) {
        send(kClear, book, 0, 0, 0, 0);
        return;
      }
    }
    uint64_t id = pool_[book][pick(20)];
    int side = static_cast<int>(pick(2));
    if (!model_.has(book, id)) {
      send(kAdd, book, id, side, price_near(book), 1 + pick(50));
      return;
    }
    const Order &o = model_.order(book, id);
    uint32_t roll = pick(100);
    if (roll < 35) {
      int32_t price = pick(2) ? static_cast<int32_t>(o.price) : price_near(book);
      send(kModify, book, id, side, price, 1 + pick(50));
    } else if (roll < 65) {
      uint32_t qty = o.qty > 1 && pick(2) ? 1 + pick(o.qty - 1) : o.qty;
      send(kExecute, book, id, side, 0, qty);
    } else {
      send(kDelete, book, id, side, 0, 0);
    }
  }

  void build_random_slot() {
    if (since_reset_ >= reset_every) {
      since_reset_ = 0;
      reset();
      return;
    }
    if (storm_left_ > 0) {
      since_reset_++;
      build_storm_slot();
      return;
    }
    if (pick(100) < 15) {
      idle(1);
      return;
    }
    random_left_--;
    since_reset_++;

    int book = static_cast<int>(pick(kBooks));
    bool repeat = pick(100) < 25 && last_valid_;
    if (repeat) book = last_book_;

    if (pick(100) < 4) {
      send_dropped(kAdd + static_cast<int>(pick(4)), book, static_cast<int>(pick(3)));
      return;
    }
    bool may_clear = model_.clears(book) < kMaxClears;
    if (may_clear && ((model_.stale(book) && pick(100) < 20) || pick(1000) < 3)) {
      send(kClear, book, 0, 0, 0, 0);
      last_valid_ = false;
      return;
    }

    const auto &ids = model_.ids(book);
    uint64_t id = repeat ? last_id_ : (ids.empty() ? rng_() : ids[pick(static_cast<uint32_t>(ids.size()))]);
    bool live = model_.has(book, id);
    bool crowded = model_.total_live() > 6000;
    uint32_t roll = pick(100);
    int side = static_cast<int>(pick(2));

    if (pick(1000) < 3) {
      // Unknown ID on purpose
      id = rng_();
      send(kModify + static_cast<int>(pick(3)), book, id, side, price_near(book), qty_draw());
    } else if (!live || roll < (crowded ? 20u : 45u)) {
      // A repeated ID that is gone is added again at once
      // Hot IDs share one pair of sets per book, often back to back
      bool hot = pick(100) < 10 || (repeat && last_hot_ && pick(100) < 50);
      uint64_t fresh = hot ? hot_id(book) : rng_();
      last_hot_ = hot;
      if (repeat && !live) fresh = id;
      if (live && pick(100) < 1) fresh = id;
      uint32_t qty = pick(1000) < 2 ? 0 : qty_draw();
      send(kAdd, book, fresh, side, price_near(book), qty);
      id = fresh;
    } else if (roll < 65) {
      last_hot_ = false;
      const Order &o = model_.order(book, id);
      int32_t price = pick(100) < 40 ? static_cast<int32_t>(o.price) : price_near(book);
      uint32_t qty = pick(1000) < 3 ? 0 : qty_draw();
      send(kModify, book, id, side, price, qty);
    } else if (roll < 82) {
      const Order &o = model_.order(book, id);
      uint32_t kind = pick(100);
      uint32_t qty;
      if (kind < 55 && o.qty > 1) {
        qty = 1 + pick(o.qty - 1);
      } else if (kind < 99 || o.qty == 0xffffffffu) {
        qty = o.qty;
      } else {
        qty = o.qty + 1 + pick(0xffffffffu - o.qty);
      }
      if (pick(1000) < 2) qty = 0;
      send(kExecute, book, id, side, static_cast<int32_t>(rng_()), qty);
    } else {
      send(kDelete, book, id, side, static_cast<int32_t>(rng_()), static_cast<uint32_t>(rng_()));
    }
    if (pick(1000) < 1) script_.back().ev.mark = static_cast<int>(pick(kBooks));
    last_valid_ = true;
    last_book_ = book;
    last_id_ = id;
  }

  // ---------------------------------------------------------------------------
  // Fill to the rated order count
  // ---------------------------------------------------------------------------
  void build_fill() {
    for (int i = 0; i < 32768; i++) {
      send(kAdd, static_cast<int>(pick(kBooks)), rng_(), static_cast<int>(pick(2)),
           static_cast<int32_t>(pick(4096)), 1 + pick(100));
    }
    idle(6);
  }

  void report_fill() {
    std::printf("ordtab: fill %zu live orders, stash holds %d, ERR_STASH_FULL %d times\n",
                model_.total_live(), model_.stash_live(), fill_stash_full_);
    if (fill_stash_full_ == 0 && model_.total_live() == 32768) {
      pass();
    } else {
      fail(-1, "fill to 32,768 orders hit ERR_STASH_FULL");
    }
  }

  std::mt19937_64 rng_;
  Model model_;
  std::deque<Item> script_;
  std::deque<Expect> expect_;
  Phase phase_ = kDirected;
  bool started_ = false;
  int64_t events_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  int resets_ = 0;
  int random_left_ = 0;
  int since_reset_ = 0;
  int fill_stash_full_ = 0;
  int stale_marks_ = 0;
  int raised_[16] = {};
  int64_t last_cycle_ = -100;
  Event last_ev_;
  int last_half_ = -1;
  int last_set_ = -1;
  int cover_same_id_ = 0;
  int cover_same_set_ = 0;
  int cover_stash_[8] = {};
  bool last_valid_ = false;
  int last_book_ = 0;
  uint64_t last_id_ = 0;
  bool hot_ready_ = false;
  bool last_hot_ = false;
  int storm_left_ = 0;
  std::vector<uint64_t> pool_[4];
  int hot_set0_[kBooks] = {};
  int hot_set1_[kBooks] = {};

  // Scrubber
  static constexpr int kRateEvents = 120000;
  static constexpr int kRaceRounds = 8;
  static constexpr int kWrapRaceRounds = 6;
  ScrubView view_;
  int oldest_[kBooks] = {};
  int pass_start_[kBooks] = {};
  int passes_seen_ = 0;
  uint32_t block_next_ = 0;
  int passes_total_ = 0;
  int64_t last_pass_cycle_ = -1;
  int64_t pass_events_ = 0;
  int64_t pass_idle_ = 0;
  int64_t wait_start_ = -1;
  int64_t longest_wait_ = 0;
  int64_t block_cycles_ = 0;
  int waits_ = 0;
  int block_errors_ = 0;
  int cancels_[3] = {};
  int pass_mark_ = 0;
  int64_t pass_waited_ = 0;
  int64_t edge_send_ = -1;
  int edge_hist_[8] = {};
  int edge_far_ = 0;
  int race_dummies_ = 0;
  bool aborted_ = false;
  bool race_probe_ = false;
  int race_half_ = 0;
  int race_target_ = 0;
  int64_t race_waited_ = 0;
  int rate_mix_ = 0;
  int rate_left_ = 0;
  PassStats idle_stats_;
  PassStats rate_stats_[2];
};

Bench *bench = nullptr;

}  // namespace

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------
extern "C" void ot_setup(int seed, int random_events) {
  delete bench;
  bench = new Bench(seed);
  bench->random_events = random_events;
}

extern "C" int ot_next(long long cycle, int *type, int *type_valid, int *book, int *side,
                       long long *id, int *price, int *qty, int *seq, long long *stamp, int *epoch,
                       int *drop, int *stale, int *error, int *stale_mark) {
  Event ev;
  int action = bench->next(cycle, ev);
  *type = ev.type;
  *type_valid = ev.type_valid;
  *book = ev.book;
  *side = ev.side;
  *id = static_cast<long long>(ev.id);
  *price = static_cast<int>(ev.price);
  *qty = static_cast<int>(ev.qty);
  *seq = static_cast<int>(ev.seq);
  *stamp = static_cast<long long>(ev.stamp);
  *epoch = ev.epoch;
  *drop = ev.drop;
  *stale = ev.stale;
  *error = ev.error;
  *stale_mark = ev.mark;
  return action;
}

extern "C" void ot_check(long long cycle, int type, int type_valid, int book, int ev_side,
                         long long id, int price, int qty, int seq, long long stamp, int epoch,
                         int drop, int stale, int error, int side, int c0_valid, long long c0_key,
                         long long c0_dqty, int c0_dcount, int c1_valid, long long c1_key,
                         long long c1_dqty, int c1_dcount, int stale_valid, int stale_book,
                         int stale_epoch) {
  Event got;
  got.type = type;
  got.type_valid = type_valid;
  got.book = book;
  got.side = ev_side;
  got.id = static_cast<uint64_t>(id);
  got.price = static_cast<uint32_t>(price);
  got.qty = static_cast<uint32_t>(qty);
  got.seq = static_cast<uint32_t>(seq);
  got.stamp = static_cast<uint64_t>(stamp);
  got.epoch = epoch;
  got.drop = drop;
  got.stale = stale;
  got.error = error;
  Change c0{c0_valid, static_cast<uint64_t>(c0_key), static_cast<uint64_t>(c0_dqty), c0_dcount};
  Change c1{c1_valid, static_cast<uint64_t>(c1_key), static_cast<uint64_t>(c1_dqty), c1_dcount};
  bench->check(cycle, got, side, c0, c1, stale_valid, stale_book, stale_epoch);
}

extern "C" void ot_check_select(long long cycle, int book) { bench->check_select(cycle, book); }

extern "C" void ot_check_missing(long long cycle) { bench->check_missing(cycle); }

extern "C" void ot_check_idle(long long cycle, int stash_count) {
  bench->check_idle(cycle, stash_count);
}

extern "C" void ot_check_init(long long cycles) { bench->check_init(cycles); }

extern "C" void ot_scrub_view(long long cycle, int block, int passes, int pointer0, int state0,
                              int cancel0, int pointer1, int state1, int cancel1) {
  ScrubView v;
  v.cycle = cycle;
  v.block = static_cast<uint32_t>(block) & 0xffff;
  v.passes = passes & 0xffff;
  v.pointer[0] = pointer0;
  v.pointer[1] = pointer1;
  v.state[0] = state0;
  v.state[1] = state1;
  v.cancel[0] = cancel0;
  v.cancel[1] = cancel1;
  bench->scrub_view(v);
}

extern "C" void ot_fail(long long cycle, const char *what) { bench->fail(cycle, what); }

extern "C" int ot_finish(int stash_count) { return bench->finish_run(stash_count); }
