/* =============================================================================
 * test_model.c : directed and generator checks of the reference model
 * ============================================================================= */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "sdw_model.h"

#define ADD     1
#define MODIFY  2
#define DELETE  3
#define EXECUTE 4
#define CLEAR   5

#define BID     0
#define ASK     1

/* Expected flags */
#define STALE    1
#define CROSSED  2
#define REJECTED 4

static int passed;
static int failed;
static uint64_t stamp = 0x0123456700000000ull;

/* -----------------------------------------------------------------------------
 * Bit fields
 * -------------------------------------------------------------------------- */
static void put_field(svBitVecVal *words, int lsb, int width, uint64_t value)
{
  int bit;

  for (bit = 0; bit < width; bit++)
    if ((value >> bit) & 1)
      words[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
}

static uint64_t get_field(const svBitVecVal *words, int lsb, int width)
{
  uint64_t value = 0;
  int      bit;

  for (bit = 0; bit < width; bit++)
    if ((words[(lsb + bit) / 32] >> ((lsb + bit) % 32)) & 1)
      value |= 1ull << bit;
  return value;
}

static void make_beat(svBitVecVal *beat, int type, int book, int side, uint64_t id, int32_t price, uint32_t qty,
                      uint32_t seq, uint64_t time)
{
  memset(beat, 0, 8 * sizeof(svBitVecVal));
  put_field(beat, 0, 3, (uint64_t)type);
  put_field(beat, 8, 4, (uint64_t)book);
  put_field(beat, 16, 1, (uint64_t)side);
  put_field(beat, 32, 64, id);
  put_field(beat, 96, 32, (uint32_t)price);
  put_field(beat, 128, 32, qty);
  put_field(beat, 160, 32, seq);
  put_field(beat, 192, 64, time);
}

/* -----------------------------------------------------------------------------
 * Directed cases
 * -------------------------------------------------------------------------- */
typedef struct {
  const char *name;
  int         type;
  int         book;
  int         side;
  uint64_t    id;
  int32_t     price;
  uint32_t    qty;
  uint32_t    seq;

  int         event_side;
  int         flags;
  int         bid_valid;
  int32_t     bid_price;
  uint32_t    bid_qty;
  int         ask_valid;
  int32_t     ask_price;
  uint32_t    ask_qty;
  unsigned    best_count;
  int         levels;
  int32_t     price0;
  uint32_t    qty0;
  unsigned    count0;
  int32_t     price1;
  uint32_t    qty1;
  unsigned    count1;
} step_t;

static void print_beat(const char *label, const svBitVecVal *beat)
{
  int word;

  printf("    %s", label);
  for (word = 7; word >= 0; word--)
    printf(" %08x", beat[word]);
  printf("\n");
}

static void check(int condition, const char *name, const char *detail)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: %s\n", name, detail);
  }
}

static void run_step(const step_t *step)
{
  svBitVecVal beat[8];
  svBitVecVal got[2][8];
  svBitVecVal want[2][8];
  int         beats;
  int         want_beats = step->levels ? 2 : 1;

  stamp += 0x10001;
  make_beat(beat, step->type, step->book, step->side, step->id, step->price, step->qty, step->seq, stamp);
  beats = sdw_model_apply(beat, got[0], got[1]);

  memset(want, 0, sizeof(want));
  put_field(want[0], 0, 3, 1);
  put_field(want[0], 3, 3, (uint64_t)step->type);
  put_field(want[0], 6, 1, (uint64_t)step->event_side);
  put_field(want[0], 7, 4, (uint64_t)step->book);
  put_field(want[0], 11, 1, (step->flags & STALE) != 0);
  put_field(want[0], 12, 1, (step->flags & CROSSED) != 0);
  put_field(want[0], 13, 1, (step->flags & REJECTED) != 0);
  put_field(want[0], 14, 1, (uint64_t)step->bid_valid);
  put_field(want[0], 15, 1, (uint64_t)step->ask_valid);
  put_field(want[0], 16, 16, step->best_count);
  put_field(want[0], 32, 32, step->seq);
  put_field(want[0], 64, 64, stamp);
  put_field(want[0], 128, 32, (uint32_t)step->bid_price);
  put_field(want[0], 160, 32, step->bid_qty);
  put_field(want[0], 192, 32, (uint32_t)step->ask_price);
  put_field(want[0], 224, 32, step->ask_qty);

  if (step->levels) {
    put_field(want[1], 0, 3, 2);
    put_field(want[1], 3, 2, (uint64_t)step->levels);
    put_field(want[1], 5, 1, (uint64_t)step->event_side);
    put_field(want[1], 6, 4, (uint64_t)step->book);
    put_field(want[1], 32, 32, step->seq);
    put_field(want[1], 64, 32, (uint32_t)step->price0);
    put_field(want[1], 96, 32, step->qty0);
    put_field(want[1], 128, 16, step->count0);
    if (step->levels == 2) {
      put_field(want[1], 160, 32, (uint32_t)step->price1);
      put_field(want[1], 192, 32, step->qty1);
      put_field(want[1], 224, 16, step->count1);
    }
  }

  if (beats == want_beats && !memcmp(got[0], want[0], sizeof(want[0])) &&
      (want_beats == 1 || !memcmp(got[1], want[1], sizeof(want[1])))) {
    passed++;
    return;
  }

  failed++;
  printf("FAIL %s: beats %d, expected %d\n", step->name, beats, want_beats);
  print_beat("got  0:", got[0]);
  print_beat("want 0:", want[0]);
  if (beats == 2 || want_beats == 2) {
    print_beat("got  1:", got[1]);
    print_beat("want 1:", want[1]);
  }
}

static void run_steps(const step_t *steps, int count)
{
  int index;

  for (index = 0; index < count; index++)
    run_step(&steps[index]);
}

#define COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

/* -----------------------------------------------------------------------------
 * Level changes at and away from the touch
 * -------------------------------------------------------------------------- */
static const step_t book_steps[] = {
  {"add first bid", ADD, 1, BID, 11, 1000, 10, 100,
   BID, 0, 1, 1000, 10, 0, 0, 0, 1, 0},
  {"add bid behind touch", ADD, 1, BID, 12, 999, 5, 101,
   BID, 0, 1, 1000, 10, 0, 0, 0, 1, 1, 999, 5, 1},
  {"add bid at touch", ADD, 1, BID, 13, 1000, 7, 102,
   BID, 0, 1, 1000, 17, 0, 0, 0, 2, 0},
  {"add first ask", ADD, 1, ASK, 21, 1002, 4, 103,
   ASK, 0, 1, 1000, 17, 1, 1002, 4, 1, 0},
  {"add ask behind touch", ADD, 1, ASK, 22, 1005, 6, 104,
   ASK, 0, 1, 1000, 17, 1, 1002, 4, 1, 1, 1005, 6, 1},
  {"modify size at touch, beat side ignored", MODIFY, 1, ASK, 11, 1000, 3, 105,
   BID, 0, 1, 1000, 10, 1, 1002, 4, 2, 0},
  {"modify size behind touch", MODIFY, 1, BID, 12, 999, 8, 106,
   BID, 0, 1, 1000, 10, 1, 1002, 4, 2, 1, 999, 8, 1},
  {"partial execute at touch", EXECUTE, 1, BID, 13, 0, 2, 107,
   BID, 0, 1, 1000, 8, 1, 1002, 4, 2, 0},
  {"full execute behind touch", EXECUTE, 1, BID, 22, 0, 6, 108,
   ASK, 0, 1, 1000, 8, 1, 1002, 4, 1, 1, 1005, 0, 0},
  {"delete empties the last ask", DELETE, 1, BID, 21, 0, 0, 109,
   ASK, 0, 1, 1000, 8, 0, 0, 0, 0, 1, 1002, 0, 0},
  {"delete at touch keeps the level", DELETE, 1, BID, 11, 0, 0, 110,
   BID, 0, 1, 1000, 5, 0, 0, 0, 1, 0},
  {"execute empties the best bid", EXECUTE, 1, BID, 13, 0, 5, 111,
   BID, 0, 1, 999, 8, 0, 0, 0, 1, 1, 1000, 0, 0},
  {"add ask again", ADD, 1, ASK, 23, 1001, 9, 112,
   ASK, 0, 1, 999, 8, 1, 1001, 9, 1, 0},
  {"add bid 995", ADD, 1, BID, 14, 995, 2, 113,
   BID, 0, 1, 999, 8, 1, 1001, 9, 1, 1, 995, 2, 1},
  {"add bid 990", ADD, 1, BID, 15, 990, 3, 114,
   BID, 0, 1, 999, 8, 1, 1001, 9, 1, 1, 990, 3, 1},
  {"modify moves between two inner levels", MODIFY, 1, BID, 14, 992, 4, 115,
   BID, 0, 1, 999, 8, 1, 1001, 9, 1, 2, 995, 0, 0, 992, 4, 1},
  {"modify moves to a new best", MODIFY, 1, BID, 15, 1000, 6, 116,
   BID, 0, 1, 1000, 6, 1, 1001, 9, 1, 1, 990, 0, 0},
  {"modify joins the best and empties its level", MODIFY, 1, BID, 12, 1000, 1, 117,
   BID, 0, 1, 1000, 7, 1, 1001, 9, 2, 1, 999, 0, 0},
  {"add third order at best", ADD, 1, BID, 16, 1000, 1, 118,
   BID, 0, 1, 1000, 8, 1, 1001, 9, 3, 0},
  {"modify leaves the best in place", MODIFY, 1, BID, 16, 998, 5, 119,
   BID, 0, 1, 1000, 7, 1, 1001, 9, 2, 1, 998, 5, 1},
  {"bid crosses the ask", ADD, 1, BID, 17, 1001, 3, 120,
   BID, CROSSED, 1, 1001, 3, 1, 1001, 9, 1, 0},
  {"ask through the bid", ADD, 1, ASK, 24, 999, 1, 121,
   ASK, CROSSED, 1, 1001, 3, 1, 999, 1, 1, 0},
  {"delete crossing bid, still crossed", DELETE, 1, ASK, 17, 0, 0, 122,
   BID, CROSSED, 1, 1000, 7, 1, 999, 1, 2, 1, 1001, 0, 0},
  {"delete crossing ask", DELETE, 1, BID, 24, 0, 0, 123,
   ASK, 0, 1, 1000, 7, 1, 1001, 9, 1, 1, 999, 0, 0},
  {"modify same size same price", MODIFY, 1, BID, 14, 992, 4, 124,
   BID, 0, 1, 1000, 7, 1, 1001, 9, 2, 1, 992, 4, 1},
};

static void test_levels(void)
{
  int      price;
  unsigned qty;
  unsigned count;

  sdw_model_reset();
  run_steps(book_steps, COUNT(book_steps));

  /* Final bid side 1000 (7, 2), 998 (5, 1), 992 (4, 1) */
  check(sdw_model_level_count(1, BID) == 3, "level count", "bid side should hold 3 levels");
  sdw_model_level(1, BID, 0, &price, &qty, &count);
  check(price == 1000 && qty == 7 && count == 2, "level 0", "bid level 0 should be 1000/7/2");
  sdw_model_level(1, BID, 1, &price, &qty, &count);
  check(price == 998 && qty == 5 && count == 1, "level 1", "bid level 1 should be 998/5/1");
  sdw_model_level(1, BID, 2, &price, &qty, &count);
  check(price == 992 && qty == 4 && count == 1, "level 2", "bid level 2 should be 992/4/1");
  check(sdw_model_level_count(1, ASK) == 1, "ask level count", "ask side should hold 1 level");
  check(sdw_model_live_orders() == 5, "live orders", "5 orders should be live");
  check(sdw_model_err_status() == 0, "no errors", "ERR_STATUS should be 0");
  check(sdw_model_audit() == 0, "audit", "model audit reported faults");
}

/* -----------------------------------------------------------------------------
 * Sequence, stale and clear
 * -------------------------------------------------------------------------- */
static const step_t sequence_steps[] = {
  {"first event arms", ADD, 2, BID, 1, 500, 1, 7,
   BID, 0, 1, 500, 1, 0, 0, 0, 1, 0},
  {"gap", ADD, 2, BID, 2, 500, 1, 9,
   BID, STALE | REJECTED, 1, 500, 1, 0, 0, 0, 1, 0},
  {"stale book drops", ADD, 2, BID, 3, 500, 1, 8,
   BID, STALE | REJECTED, 1, 500, 1, 0, 0, 0, 1, 0},
  {"clear", CLEAR, 2, ASK, 0, 0, 0, 0x55,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"arm after clear", ADD, 2, BID, 1, 500, 1, 0xFFFFFFFFu,
   BID, 0, 1, 500, 1, 0, 0, 0, 1, 0},
  {"sequence wraps", ADD, 2, BID, 4, 501, 2, 0,
   BID, 0, 1, 501, 2, 0, 0, 0, 1, 0},
  {"type 6", 6, 2, ASK, 0, 0, 0, 1,
   ASK, REJECTED, 1, 501, 2, 0, 0, 0, 0, 0},
  {"type 0 advances sequence", 0, 2, BID, 0, 0, 0, 2,
   BID, REJECTED, 1, 501, 2, 0, 0, 0, 1, 0},
  {"after type errors", ADD, 2, BID, 5, 499, 3, 3,
   BID, 0, 1, 501, 2, 0, 0, 0, 1, 1, 499, 3, 1},
  {"type 7 with gap is a gap", 7, 2, BID, 0, 0, 0, 99,
   BID, STALE | REJECTED, 1, 501, 2, 0, 0, 0, 1, 0},
  {"clear again", CLEAR, 2, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"undefined type arms", 6, 2, BID, 0, 0, 0, 40,
   BID, REJECTED, 0, 0, 0, 0, 0, 0, 0, 0},
  {"type 6 armed the book, so 50 is a gap", ADD, 2, BID, 1, 500, 1, 50,
   BID, STALE | REJECTED, 0, 0, 0, 0, 0, 0, 0, 0},
};

static void test_sequence(void)
{
  sdw_model_reset();
  run_steps(sequence_steps, COUNT(sequence_steps));
  check(sdw_model_err_count(1) == 3, "seq gap count", "ERR_SEQ_GAP should count 3");
  check(sdw_model_err_count(2) == 3, "type count", "ERR_TYPE should count 3");
  check(sdw_model_err_status() == 0x6, "status", "ERR_STATUS should be 0x6");
  check(sdw_model_epoch(2) == 2, "epoch", "book 2 should be at epoch 2");
  check(sdw_model_stale(2) == 1 && sdw_model_stale(1) == 0, "stale", "only book 2 should be stale");
  check(sdw_model_counter(0x034) == 0x200, "EPOCH_LO", "EPOCH_LO should be 0x200");
}

/* -----------------------------------------------------------------------------
 * Order-table errors
 * -------------------------------------------------------------------------- */
static const step_t table_steps[] = {
  {"arm", ADD, 2, BID, 5, 600, 5, 1000,
   BID, 0, 1, 600, 5, 0, 0, 0, 1, 0},
  {"duplicate add", ADD, 2, ASK, 5, 700, 1, 1001,
   ASK, STALE | REJECTED, 1, 600, 5, 0, 0, 0, 0, 0},
  {"same ID in another book", ADD, 3, BID, 5, 600, 5, 0,
   BID, 0, 1, 600, 5, 0, 0, 0, 1, 0},
  {"clear 2", CLEAR, 2, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"arm 2", ADD, 2, BID, 6, 600, 5, 50,
   BID, 0, 1, 600, 5, 0, 0, 0, 1, 0},
  {"unknown delete keeps beat side", DELETE, 2, ASK, 7, 0, 0, 51,
   ASK, STALE | REJECTED, 1, 600, 5, 0, 0, 0, 0, 0},
  {"clear 2 again", CLEAR, 2, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"zero add", ADD, 2, BID, 8, 600, 0, 60,
   BID, STALE | REJECTED, 0, 0, 0, 0, 0, 0, 0, 0},
  {"clear after zero add", CLEAR, 2, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"add for zero modify", ADD, 2, BID, 9, 600, 5, 70,
   BID, 0, 1, 600, 5, 0, 0, 0, 1, 0},
  {"zero modify", MODIFY, 2, ASK, 9, 601, 0, 71,
   BID, STALE | REJECTED, 1, 600, 5, 0, 0, 0, 1, 0},
  {"clear after zero modify", CLEAR, 2, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"add for zero execute", ADD, 2, ASK, 10, 700, 5, 80,
   ASK, 0, 0, 0, 0, 1, 700, 5, 1, 0},
  {"zero execute", EXECUTE, 2, BID, 10, 0, 0, 81,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 700, 5, 1, 0},
  {"over-execute setup 1", ADD, 4, BID, 1, 300, 5, 0,
   BID, 0, 1, 300, 5, 0, 0, 0, 1, 0},
  {"over-execute setup 2", ADD, 4, BID, 2, 300, 4, 1,
   BID, 0, 1, 300, 9, 0, 0, 0, 2, 0},
  {"over-execute applies", EXECUTE, 4, BID, 1, 0, 7, 2,
   BID, STALE, 1, 300, 4, 0, 0, 0, 1, 0},
  {"after over-execute the book is stale", EXECUTE, 4, BID, 2, 0, 1, 3,
   BID, STALE | REJECTED, 1, 300, 4, 0, 0, 0, 1, 0},
  {"overflow setup", ADD, 5, ASK, 1, 100, 0xFFFFFFF0u, 0,
   ASK, 0, 0, 0, 0, 1, 100, 0xFFFFFFF0u, 1, 0},
  {"add overflows level", ADD, 5, ASK, 2, 100, 0x20, 1,
   ASK, STALE, 0, 0, 0, 1, 100, 0x10, 2, 0},
  {"exact maximum setup", ADD, 6, ASK, 1, 100, 0xFFFFFFF0u, 0,
   ASK, 0, 0, 0, 0, 1, 100, 0xFFFFFFF0u, 1, 0},
  {"level at exactly 2^32 - 1", ADD, 6, ASK, 2, 100, 0x0F, 1,
   ASK, 0, 0, 0, 0, 1, 100, 0xFFFFFFFFu, 2, 0},
  {"modify overflows level to 0", MODIFY, 6, ASK, 2, 100, 0x10, 2,
   ASK, STALE, 0, 0, 0, 1, 100, 0, 2, 0},
};

static void test_table_errors(void)
{
  int      price;
  unsigned qty;
  unsigned count;

  sdw_model_reset();
  run_steps(table_steps, COUNT(table_steps));
  check(sdw_model_err_count(3) == 1, "dup count", "ERR_DUP_ADD should count 1");
  check(sdw_model_err_count(4) == 1, "unknown count", "ERR_UNKNOWN should count 1");
  check(sdw_model_err_count(5) == 3, "zero count", "ERR_ZERO_QTY should count 3");
  check(sdw_model_err_count(6) == 1, "over count", "ERR_OVER_EXEC should count 1");
  check(sdw_model_err_count(9) == 2, "qty ovf count", "ERR_QTY_OVF should count 2");
  check(sdw_model_err_status() == 0x278, "status", "ERR_STATUS should be 0x278");
  check(sdw_model_counter(0x00C) == 0x74, "STALE", "books 2, 4, 5, 6 should be stale");
  check(sdw_model_stale(3) == 0, "book 3 valid", "book 3 should be valid");
  sdw_model_level(4, BID, 0, &price, &qty, &count);
  check(price == 300 && qty == 4 && count == 1, "over-execute level", "book 4 bid should be 300/4/1");
  check(sdw_model_audit() == 0, "audit", "model audit reported faults");
}

/* -----------------------------------------------------------------------------
 * Order side of dropped events
 * -------------------------------------------------------------------------- */
static const step_t order_side_steps[] = {
  {"bid 500", ADD, 9, BID, 1, 500, 5, 10,
   BID, 0, 1, 500, 5, 0, 0, 0, 1, 0},
  {"ask 510", ADD, 9, ASK, 2, 510, 3, 11,
   ASK, 0, 1, 500, 5, 1, 510, 3, 1, 0},
  {"second ask 510", ADD, 9, ASK, 3, 510, 4, 12,
   ASK, 0, 1, 500, 5, 1, 510, 7, 2, 0},
  {"gap delete of an ask, beat side bid", DELETE, 9, BID, 2, 0, 0, 20,
   BID, STALE | REJECTED, 1, 500, 5, 1, 510, 7, 1, 0},
  {"stale modify of an ask", MODIFY, 9, BID, 3, 511, 9, 13,
   BID, STALE | REJECTED, 1, 500, 5, 1, 510, 7, 1, 0},
  {"stale execute of no order", EXECUTE, 9, BID, 8, 0, 1, 14,
   BID, STALE | REJECTED, 1, 500, 5, 1, 510, 7, 1, 0},
  {"stale add", ADD, 9, ASK, 4, 512, 1, 15,
   ASK, STALE | REJECTED, 1, 500, 5, 1, 510, 7, 2, 0},
  {"clear 9", CLEAR, 9, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"bid 500 again", ADD, 9, BID, 5, 500, 5, 30,
   BID, 0, 1, 500, 5, 0, 0, 0, 1, 0},
  {"ask 520", ADD, 9, ASK, 6, 520, 2, 31,
   ASK, 0, 1, 500, 5, 1, 520, 2, 1, 0},
  {"zero modify of the ask", MODIFY, 9, BID, 6, 520, 0, 32,
   ASK, STALE | REJECTED, 1, 500, 5, 1, 520, 2, 1, 0},
};

static void check_order_top(int valid, int side, unsigned best_count, const char *name)
{
  svBitVecVal top[8];
  char        detail[96];
  int         got = sdw_model_order_top(top);

  snprintf(detail, sizeof(detail), "valid %d side %d count %u, expected valid %d side %d count %u", got,
           (int)get_field(top, 6, 1), (unsigned)get_field(top, 16, 16), valid, side, best_count);
  check(got == valid && (!valid || (get_field(top, 6, 1) == (uint64_t)side &&
                                    get_field(top, 16, 16) == best_count)),
        name, detail);
}

static void test_order_side(void)
{
  sdw_model_reset();
  run_steps(order_side_steps, 3);
  check_order_top(0, 0, 0, "applied add has no order side");
  run_steps(order_side_steps + 3, 1);
  check_order_top(1, ASK, 2, "gap drop shows the order side");
  run_steps(order_side_steps + 4, 1);
  check_order_top(1, ASK, 2, "stale drop shows the order side");
  run_steps(order_side_steps + 5, 1);
  check_order_top(0, 0, 0, "stale drop of no order");
  run_steps(order_side_steps + 6, 1);
  check_order_top(0, 0, 0, "stale add");
  run_steps(order_side_steps + 7, 4);
  check_order_top(0, 0, 0, "table check drop");
}

/* -----------------------------------------------------------------------------
 * Window and anchors
 * -------------------------------------------------------------------------- */
static const step_t window_steps[] = {
  {"ask sets anchor 640", ADD, 7, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"ask at A + 4095", ADD, 7, ASK, 2, 4735, 1, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 1, 4735, 1, 1},
  {"ask at A", ADD, 7, ASK, 3, 640, 1, 2,
   ASK, 0, 0, 0, 0, 1, 640, 1, 1, 0},
  {"ask at A + 4096", ADD, 7, ASK, 4, 4736, 1, 3,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 640, 1, 1, 0},
  {"clear 7", CLEAR, 7, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"bid sets anchor -1344", ADD, 7, BID, 1, 1000, 1, 10,
   BID, 0, 1, 1000, 1, 0, 0, 0, 1, 0},
  {"bid at key A", ADD, 7, BID, 2, 1344, 1, 11,
   BID, 0, 1, 1344, 1, 0, 0, 0, 1, 0},
  {"bid at key A + 4095", ADD, 7, BID, 3, -2751, 1, 12,
   BID, 0, 1, 1344, 1, 0, 0, 0, 1, 1, -2751, 1, 1},
  {"bid at key A - 1", ADD, 7, BID, 4, 1345, 1, 13,
   BID, STALE | REJECTED, 1, 1344, 1, 0, 0, 0, 1, 0},
  {"clear 7 again", CLEAR, 7, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"bid anchor again", ADD, 7, BID, 1, 1000, 1, 20,
   BID, 0, 1, 1000, 1, 0, 0, 0, 1, 0},
  {"bid at key A + 4096", ADD, 7, BID, 2, -2752, 1, 21,
   BID, STALE | REJECTED, 1, 1000, 1, 0, 0, 0, 1, 0},
  {"clear 7 third", CLEAR, 7, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"ask for modify", ADD, 7, ASK, 1, 1000, 1, 30,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"modify beyond window", MODIFY, 7, BID, 1, 5000, 1, 31,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"ask anchor 640 on book 8", ADD, 8, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"empty side loses anchor", DELETE, 8, ASK, 1, 0, 0, 1,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1000, 0, 0},
  {"new anchor 8640", ADD, 8, ASK, 2, 9000, 2, 2,
   ASK, 0, 0, 0, 0, 1, 9000, 2, 1, 0},
  {"lone order keeps anchor across modify", MODIFY, 8, ASK, 2, 12735, 3, 3,
   ASK, 0, 0, 0, 0, 1, 12735, 3, 1, 1, 9000, 0, 0},
  {"modify to A + 4096", MODIFY, 8, ASK, 2, 12736, 3, 4,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 12735, 3, 1, 0},
};

static void test_window(void)
{
  long long anchor = 0;
  int       valid;

  sdw_model_reset();
  run_steps(window_steps, 5);
  valid = sdw_model_anchor(7, BID, &anchor);
  check(!valid, "no anchor after clear", "bid side of book 7 should have no anchor");
  run_steps(window_steps + 5, 1);
  valid = sdw_model_anchor(7, BID, &anchor);
  check(valid && anchor == -1344, "bid anchor", "bid anchor of book 7 should be -1344");
  run_steps(window_steps + 6, COUNT(window_steps) - 6);
  valid = sdw_model_anchor(8, ASK, &anchor);
  check(valid && anchor == 8640, "ask anchor", "ask anchor of book 8 should be 8640");
  check(sdw_model_err_count(10) == 5, "window count", "ERR_WINDOW should count 5");
  check(sdw_model_audit() == 0, "audit", "model audit reported faults");
}

/* -----------------------------------------------------------------------------
 * Hashes and stash
 * -------------------------------------------------------------------------- */
static void check_hash(int book, uint64_t id, unsigned want0, unsigned want1)
{
  unsigned set0;
  unsigned set1;
  char     text[128];

  sdw_model_hash(book, id, &set0, &set1);
  snprintf(text, sizeof(text), "book %d id %016llx: sets %04x %04x, expected %04x %04x", book,
           (unsigned long long)id, set0, set1, want0, want1);
  check(set0 == want0 && set1 == want1, "hash", text);
}

/* Flipping bit i and bit i + 13 (i = 0 to 3, or 17) leaves both hashes unchanged */
static uint64_t colliding_id(uint64_t base, int index)
{
  static const uint64_t flips[5] = {0x2001ull, 0x4002ull, 0x8004ull, 0x10008ull, 0x40020000ull};
  int                   bit;

  for (bit = 0; bit < 5; bit++)
    if (index & (1 << bit))
      base ^= flips[bit];
  return base;
}

static void add_run(int book, uint64_t base, int first, int last, int32_t price, uint32_t seq, int live_before,
                    int full_at)
{
  int    index;
  step_t step;

  for (index = first; index <= last; index++) {
    int live = live_before + index - first;

    memset(&step, 0, sizeof(step));
    step.name       = index == full_at ? "stash full" : "colliding add";
    step.type       = ADD;
    step.book       = book;
    step.side       = BID;
    step.id         = colliding_id(base, index);
    step.price      = price;
    step.qty        = 1;
    step.seq        = seq + (uint32_t)(index - first);
    step.event_side = BID;
    step.bid_valid  = 1;
    step.bid_price  = price;
    if (index == full_at) {
      step.flags      = STALE | REJECTED;
      step.bid_qty    = (uint32_t)live;
      step.best_count = (unsigned)live;
    } else {
      step.bid_qty    = (uint32_t)live + 1;
      step.best_count = (unsigned)live + 1;
    }
    run_step(&step);
  }
}

static void simple_step(const char *name, int type, int book, uint64_t id, uint32_t seq, int flags, int bid_valid,
                        int32_t bid_price, uint32_t bid_qty, unsigned best_count)
{
  step_t step;

  memset(&step, 0, sizeof(step));
  step.name       = name;
  step.type       = type;
  step.book       = book;
  step.id         = id;
  step.qty        = 1;
  step.seq        = seq;
  step.flags      = flags;
  step.bid_valid  = bid_valid;
  step.bid_price  = bid_valid ? bid_price : 0;
  step.bid_qty    = bid_qty;
  step.best_count = best_count;
  if (type == ADD)
    step.price = bid_price;
  run_step(&step);
}

static void test_stash(void)
{
  const uint64_t base  = 0x0000123456000000ull;
  const uint64_t cross = 0x20011000ull;
  const uint64_t shift = 0x20010ull;
  unsigned       set0;
  unsigned       set1;
  unsigned       other0;
  unsigned       other1;
  int            index;
  int            same = 1;

  /* Hand-computed sets */
  check_hash(0, 0, 0x0000, 0x1A5B);
  check_hash(0, 1, 0x0001, 0x1E5A);
  check_hash(1, 1, 0x0201, 0x0E5A);
  check_hash(0, 1ull << 63, 0x0800, 0x12DB);
  check_hash(3, 0, 0x0600, 0x025B);

  sdw_model_hash(9, base, &set0, &set1);
  for (index = 0; index < 32; index++) {
    sdw_model_hash(9, colliding_id(base, index), &other0, &other1);
    same &= other0 == set0 && other1 == set1;
    sdw_model_hash(1, colliding_id(base ^ cross, index), &other0, &other1);
    same &= other0 == set0 && other1 == set1;
  }
  check(same, "colliding IDs", "IDs built to collide do not share both sets");

  /* Book 1 takes two ways in each set, so book 9 fills after 4 set adds and 16 stash adds */
  sdw_model_reset();
  add_run(1, base ^ cross, 0, 3, 700, 0, 0, -1);
  add_run(9, base, 0, 19, 500, 0, 0, -1);
  check(sdw_model_counter(0x02C) == 0x00100010u, "STASH_LEVEL full", "STASH_LEVEL should be 0x00100010");
  add_run(9, base, 20, 20, 500, 20, 20, 20);
  check(sdw_model_err_count(7) == 1, "stash full count", "ERR_STASH_FULL should count 1");
  check(sdw_model_counter(0x02C) == 0x00100000u, "STASH_LEVEL of stale book",
        "entries of stale book 9 should be free, STASH_LEVEL 0x00100000");

  /* Clearing book 9 frees its ways but not those of book 1 */
  simple_step("clear 9", CLEAR, 9, 0, 0, 0, 0, 0, 0, 0);
  check(sdw_model_counter(0x02C) == 0x00100000u, "STASH_LEVEL after clear", "STASH_LEVEL should be 0x00100000");
  add_run(9, base, 0, 20, 500, 100, 0, 20);
  simple_step("clear 9 again", CLEAR, 9, 0, 0, 0, 0, 0, 0, 0);
  simple_step("clear 1", CLEAR, 1, 0, 0, 0, 0, 0, 0, 0);
  add_run(9, base, 0, 24, 500, 300, 0, 24);
  simple_step("clear 9 third", CLEAR, 9, 0, 0, 0, 0, 0, 0, 0);

  /* A delete frees its way, a stash delete frees its entry */
  add_run(9, base, 0, 23, 500, 400, 0, -1);
  simple_step("delete from half 0 way 1", DELETE, 9, colliding_id(base, 2), 424, 0, 1, 500, 23, 23);
  add_run(9, base, 24, 24, 500, 425, 23, -1);
  simple_step("delete from stash entry 2", DELETE, 9, colliding_id(base, 10), 426, 0, 1, 500, 23, 23);
  add_run(9, base, 25, 26, 500, 427, 23, 26);

  /* Stale book 9 leaves its 16 stash entries free. Family W shares only the half-0 set with x0,
   * so the tie that placed x0 in half 0 leaves W seven ways where a half-1 tie-break gives eight. */
  sdw_model_hash(10, base, &set0, &set1);
  sdw_model_hash(10, base ^ shift, &other0, &other1);
  check(other0 == set0 && other1 != set1, "family W sets", "family W should share only the half-0 set");
  add_run(10, base, 0, 0, 500, 0, 0, -1);
  add_run(10, base ^ shift, 0, 22, 500, 1, 1, -1);
  check(sdw_model_err_count(7) == 4, "stash reused by book 10", "ERR_STASH_FULL should still count 4");
  check(sdw_model_counter(0x02C) == 0x00100010u, "STASH_LEVEL of book 10", "STASH_LEVEL should be 0x00100010");
  simple_step("clear stale 9", CLEAR, 9, 0, 0, 0, 0, 0, 0, 0);
  check(sdw_model_counter(0x02C) == 0x00100010u, "clear keeps book 10 entries", "STASH_LEVEL should be 0x00100010");
  add_run(10, base ^ shift, 23, 23, 500, 24, 24, 23);
  check(sdw_model_err_count(7) == 5, "stash full total", "ERR_STASH_FULL should count 5");
  check(sdw_model_audit() == 0, "audit", "model audit reported faults");
}

/* A gap frees the book's ways and stash entries for the next event of any book */
static void test_stale_entries(void)
{
  const uint64_t base  = 0x0000123456000000ull;
  const uint64_t cross = 0x20011000ull;

  sdw_model_reset();
  add_run(9, base, 0, 23, 500, 0, 0, -1);
  check(sdw_model_counter(0x02C) == 0x00100010u, "stash of live book 9", "STASH_LEVEL should be 0x00100010");
  simple_step("gap of book 9", ADD, 9, colliding_id(base, 24), 30, STALE | REJECTED, 1, 500, 24, 24);
  check(sdw_model_counter(0x02C) == 0x00100000u, "gap frees the stash", "STASH_LEVEL should be 0x00100000");
  check(sdw_model_live_orders() == 0, "no live order of stale book", "live orders should be 0");

  /* Events of the stale book write nothing */
  simple_step("stale add", ADD, 9, colliding_id(base, 25), 31, STALE | REJECTED, 1, 500, 24, 24);
  simple_step("stale delete", DELETE, 9, colliding_id(base, 8), 32, STALE | REJECTED, 1, 500, 24, 24);
  check(sdw_model_counter(0x02C) == 0x00100000u, "stale events take nothing", "STASH_LEVEL should be 0x00100000");

  /* Book 1 takes the same eight ways and 16 entries, and a clear of book 9 leaves them */
  add_run(1, base ^ cross, 0, 23, 700, 0, 0, -1);
  check(sdw_model_err_count(7) == 0, "book 1 fits", "ERR_STASH_FULL should count 0");
  check(sdw_model_counter(0x02C) == 0x00100010u, "stash of book 1", "STASH_LEVEL should be 0x00100010");
  simple_step("clear 9", CLEAR, 9, 0, 0, 0, 0, 0, 0, 0);
  check(sdw_model_counter(0x02C) == 0x00100010u, "clear 9 keeps book 1", "STASH_LEVEL should be 0x00100010");
  add_run(1, base ^ cross, 24, 24, 700, 24, 24, 24);
  check(sdw_model_err_count(7) == 1, "book 1 full", "ERR_STASH_FULL should count 1");

  /* Book 9 comes back after its clear and fills the table again */
  simple_step("clear 1", CLEAR, 1, 0, 0, 0, 0, 0, 0, 0);
  add_run(9, base, 0, 24, 500, 100, 0, 24);
  check(sdw_model_err_count(7) == 2, "book 9 full again", "ERR_STASH_FULL should count 2");
  check(sdw_model_counter(0x02C) == 0x00100000u, "stash after second fill", "STASH_LEVEL should be 0x00100000");
  check(sdw_model_audit() == 0, "stale entries audit", "model audit reported faults");
}

/* -----------------------------------------------------------------------------
 * Counters
 * -------------------------------------------------------------------------- */
static const step_t counter_steps[] = {
  {"c add 1", ADD, 0, BID, 1, 100, 5, 10,
   BID, 0, 1, 100, 5, 0, 0, 0, 1, 0},
  {"c add 2", ADD, 0, ASK, 2, 101, 5, 11,
   ASK, 0, 1, 100, 5, 1, 101, 5, 1, 0},
  {"c modify", MODIFY, 0, BID, 1, 100, 6, 12,
   BID, 0, 1, 100, 6, 1, 101, 5, 1, 0},
  {"c execute", EXECUTE, 0, BID, 1, 0, 1, 13,
   BID, 0, 1, 100, 5, 1, 101, 5, 1, 0},
  {"c delete", DELETE, 0, BID, 2, 0, 0, 14,
   ASK, 0, 1, 100, 5, 0, 0, 0, 0, 1, 101, 0, 0},
  {"c over-execute", EXECUTE, 0, BID, 1, 0, 9, 15,
   BID, STALE, 0, 0, 0, 0, 0, 0, 0, 1, 100, 0, 0},
  {"c stale drop", ADD, 0, BID, 3, 100, 1, 16,
   BID, STALE | REJECTED, 0, 0, 0, 0, 0, 0, 0, 0},
  {"c clear", CLEAR, 0, BID, 0, 0, 0, 0,
   BID, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"c type 6", 6, 0, BID, 0, 0, 0, 77,
   BID, REJECTED, 0, 0, 0, 0, 0, 0, 0, 0},
  {"c add 3", ADD, 0, BID, 3, 100, 1, 78,
   BID, 0, 1, 100, 1, 0, 0, 0, 1, 0},
};

static void test_counters(void)
{
  int bit;
  int quiet = 1;

  sdw_model_reset();
  run_steps(counter_steps, COUNT(counter_steps));
  check(sdw_model_counter(0x040) == 10, "CNT_EVENTS", "CNT_EVENTS should be 10");
  check(sdw_model_counter(0x044) == 10, "CNT_RECORDS", "CNT_RECORDS should be 10");
  check(sdw_model_counter(0x048) == 3, "CNT_ADD", "CNT_ADD should be 3");
  check(sdw_model_counter(0x04C) == 1, "CNT_MODIFY", "CNT_MODIFY should be 1");
  check(sdw_model_counter(0x050) == 1, "CNT_DELETE", "CNT_DELETE should be 1");
  check(sdw_model_counter(0x054) == 2, "CNT_EXECUTE", "CNT_EXECUTE should be 2");
  check(sdw_model_counter(0x058) == 1, "CNT_CLEAR", "CNT_CLEAR should be 1");
  check(sdw_model_counter(0x078) == 1, "CNT_ERR[6]", "CNT_ERR[6] should be 1");
  check(sdw_model_counter(0x068) == 1, "CNT_ERR[2]", "CNT_ERR[2] should be 1");
  check(sdw_model_counter(0x010) == 0x44, "ERR_STATUS", "ERR_STATUS should be 0x44");
  check(sdw_model_counter(0x00C) == 0, "STALE", "no book should be stale");
  check(sdw_model_counter(0x034) == 1, "EPOCH_LO", "EPOCH_LO should be 1");
  check(sdw_model_counter(0x000) == 0x53445742u, "ID", "ID should read 0x53445742");
  check(sdw_model_counter(0x05C) == SDW_UNMODELED, "CNT_REFILL", "CNT_REFILL is not predicted");

  /* Rows that cannot be raised yet */
  for (bit = 8; bit <= 11; bit += 3)
    quiet &= sdw_model_err_count(bit) == 0 && sdw_model_counter(0x060 + 4 * bit) == 0;
  check(quiet, "unbuilt errors", "ERR_OVF_FULL and ERR_SNAP_BUSY should stay 0");

  sdw_model_err_clear(0x40);
  check(sdw_model_err_status() == 0x4, "W1C", "ERR_STATUS should be 0x4 after clearing bit 6");
  sdw_model_counter_clear();
  check(sdw_model_counter(0x040) == 0 && sdw_model_err_count(2) == 0, "COUNTER_CLEAR", "counters should be 0");
}

/* -----------------------------------------------------------------------------
 * Generator flows
 * -------------------------------------------------------------------------- */
typedef struct {
  long     events;
  long     two_beat;
  long     two_level;
  long     crossed;
  long     guard_faults;
  int      max_levels;
  int      max_live;
  uint64_t digest;
  long     type_count[8];
} flow_t;

static void run_flow(unsigned seed, int profile, long events, flow_t *flow)
{
  svBitVecVal beat[8];
  svBitVecVal record[2][8];
  long        index;
  int         book;
  int         side;

  memset(flow, 0, sizeof(*flow));
  sdw_model_reset();
  sdw_gen_init(seed, profile);
  flow->digest = 1469598103934665603ull;

  for (index = 0; index < events; index++) {
    int word;
    int beats;

    sdw_gen_next(beat);
    beats = sdw_model_apply(beat, record[0], record[1]);
    flow->events++;
    flow->type_count[beat[0] & 7]++;
    flow->two_beat += beats == 2;
    flow->two_level += beats == 2 && get_field(record[1], 3, 2) == 2;
    flow->crossed += get_field(record[0], 12, 1);
    for (word = 0; word < 8; word++)
      flow->digest = (flow->digest ^ beat[word]) * 1099511628211ull;

    book = (int)get_field(beat, 8, 4);
    for (side = 0; side < 2; side++) {
      long long anchor;
      int       price;
      unsigned  qty;
      unsigned  count;
      long long key;
      int       levels = sdw_model_level_count(book, side);

      if (levels > flow->max_levels)
        flow->max_levels = levels;
      if (!levels || !sdw_model_anchor(book, side, &anchor))
        continue;
      sdw_model_level(book, side, 0, &price, &qty, &count);
      key = side ? price : -(long long)price;
      flow->guard_faults += key < anchor + 256 || key > anchor + 511;
    }
    if (sdw_model_live_orders() > flow->max_live)
      flow->max_live = sdw_model_live_orders();
  }
}

static void test_generator(void)
{
  static const unsigned seeds[3] = {1, 0x2A5u, 0xC0FFEEu};
  flow_t                flow;
  flow_t                again;
  char                  text[200];
  int                   index;
  clock_t               start;
  double                seconds;

  for (index = 0; index < 3; index++) {
    run_flow(seeds[index], GEN_MIXED, 200000, &flow);
    snprintf(text, sizeof(text), "seed %u: errors 0x%x, guard faults %ld, audit", seeds[index],
             sdw_model_err_status(), flow.guard_faults);
    check(sdw_model_err_status() == 0 && sdw_model_counter(0x00C) == 0, "mixed clean", text);
    check(flow.guard_faults == 0, "mixed touch in guard band", text);
    check(sdw_model_audit() == 0, "mixed audit", text);
    check(flow.type_count[ADD] && flow.type_count[MODIFY] && flow.type_count[DELETE] && flow.type_count[EXECUTE],
          "mixed event mix", "every event type should appear");
    check(flow.two_level > 0, "mixed two-level deltas", "some modifies should list two levels");
    printf("mixed seed %u: %ld events, %ld two-beat, %ld two-level, max levels %d, max live %d\n", seeds[index],
           flow.events, flow.two_beat, flow.two_level, flow.max_levels, flow.max_live);
  }

  run_flow(7, GEN_MIXED, 50000, &flow);
  run_flow(7, GEN_MIXED, 50000, &again);
  check(flow.digest == again.digest, "repeatable", "one seed should give one flow");

  run_flow(0x13, GEN_DRAIN, 10000, &flow);
  snprintf(text, sizeof(text), "errors 0x%x, max levels %d", sdw_model_err_status(), flow.max_levels);
  check(sdw_model_err_status() == 0 && flow.max_levels == 500, "drain", text);
  check(sdw_model_audit() == 0, "drain audit", "model audit reported faults");
  printf("drain: %ld events, %ld two-beat, max levels %d\n", flow.events, flow.two_beat, flow.max_levels);

  run_flow(0x05, GEN_MODIFY_STREAM, 20000, &flow);
  snprintf(text, sizeof(text), "errors 0x%x, modifies %ld, two-level %ld", sdw_model_err_status(),
           flow.type_count[MODIFY], flow.two_level);
  check(sdw_model_err_status() == 0 && flow.two_level == flow.type_count[MODIFY] && flow.type_count[MODIFY] > 15000,
        "modify stream", text);
  check(sdw_model_audit() == 0, "modify stream audit", "model audit reported faults");
  printf("modify stream: %ld events, %ld modifies, %ld two-level\n", flow.events, flow.type_count[MODIFY],
         flow.two_level);

  run_flow(0x24, GEN_CROSSED, 50000, &flow);
  snprintf(text, sizeof(text), "errors 0x%x, crossed %ld", sdw_model_err_status(), flow.crossed);
  check(sdw_model_err_status() == 0 && flow.crossed > 100, "crossed", text);
  check(sdw_model_audit() == 0, "crossed audit", "model audit reported faults");
  printf("crossed: %ld events, %ld crossed records\n", flow.events, flow.crossed);

  run_flow(3, GEN_FILL, 40000, &flow);
  snprintf(text, sizeof(text), "errors 0x%x, max live %d, stash 0x%08x", sdw_model_err_status(), flow.max_live,
           sdw_model_counter(0x02C));
  check((sdw_model_err_status() & ~0x80u) == 0 && flow.max_live == 32768, "fill", text);
  check(sdw_model_audit() == 0, "fill audit", "model audit reported faults");
  printf("fill: %s\n", text);

  run_flow(11, GEN_ERRORS, 300000, &flow);
  snprintf(text, sizeof(text), "error status 0x%x", sdw_model_err_status());
  check(sdw_model_err_status() == 0x6FE, "errors cover every built row", text);
  check(sdw_model_audit() == 0, "errors audit", "model audit reported faults");
  printf("errors: %ld events, %s, clears %u\n", flow.events, text, sdw_model_counter(0x058));
  for (index = 1; index <= 10; index++)
    printf("  CNT_ERR[%d] = %u\n", index, sdw_model_err_count(index));

  start = clock();
  run_flow(99, GEN_MIXED, 1000000, &flow);
  seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
  check(sdw_model_err_status() == 0, "million events clean", "GEN_MIXED raised an error");
  printf("mixed 1,000,000 events: %.2f s, %.0f events/s\n", seconds, flow.events / (seconds > 0 ? seconds : 1));
}

/* -----------------------------------------------------------------------------
 * Anchor sliding
 * -------------------------------------------------------------------------- */
static const step_t slide_steps[] = {
  {"first ask sets anchor 640", ADD, 3, ASK, 1, 1000, 5, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 0},
  {"ask 1100", ADD, 3, ASK, 2, 1100, 4, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 1100, 4, 1},
  {"ask 4700", ADD, 3, ASK, 3, 4700, 1, 2,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4700, 1, 1},
  {"ask 4720", ADD, 3, ASK, 4, 4720, 2, 3,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4720, 2, 1},
  {"ask 4735 at the window end", ADD, 3, ASK, 5, 4735, 3, 4,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4735, 3, 1},
  {"ask 890 below the guard band", ADD, 3, ASK, 6, 890, 2, 5,
   ASK, 0, 0, 0, 0, 1, 890, 2, 1, 0},
  {"delete 890, touch back in band", DELETE, 3, BID, 6, 0, 0, 6,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 890, 0, 0},
  {"delete 1000, touch above band", DELETE, 3, ASK, 1, 0, 0, 7,
   ASK, 0, 0, 0, 0, 1, 1100, 4, 1, 1, 1000, 0, 0},
  {"deep add creates overflow level", ADD, 3, ASK, 7, 5000, 7, 8,
   ASK, 0, 0, 0, 0, 1, 1100, 4, 1, 1, 5000, 7, 1},
  {"second order at overflow level", ADD, 3, ASK, 8, 5000, 1, 9,
   ASK, 0, 0, 0, 0, 1, 1100, 4, 1, 1, 5000, 8, 2},
  {"partial execute at overflow level", EXECUTE, 3, ASK, 7, 0, 3, 10,
   ASK, 0, 0, 0, 0, 1, 1100, 4, 1, 1, 5000, 5, 2},
  {"delete at overflow level", DELETE, 3, ASK, 7, 0, 0, 11,
   ASK, 0, 0, 0, 0, 1, 1100, 4, 1, 1, 5000, 1, 1},
  {"last order leaves overflow level", DELETE, 3, ASK, 8, 0, 0, 12,
   ASK, 0, 0, 0, 0, 1, 1100, 4, 1, 1, 5000, 0, 0},
};

static const step_t bid_slide_steps[] = {
  {"bid 1000 sets anchor -1344", ADD, 10, BID, 1, 1000, 2, 0,
   BID, 0, 1, 1000, 2, 0, 0, 0, 1, 0},
  {"bid -2700", ADD, 10, BID, 2, -2700, 3, 1,
   BID, 0, 1, 1000, 2, 0, 0, 0, 1, 1, -2700, 3, 1},
  {"bid -2740", ADD, 10, BID, 3, -2740, 4, 2,
   BID, 0, 1, 1000, 2, 0, 0, 0, 1, 1, -2740, 4, 1},
  {"bid 1100 above the guard band", ADD, 10, BID, 4, 1100, 1, 3,
   BID, 0, 1, 1100, 1, 0, 0, 0, 1, 0},
  {"delete bid 1100", DELETE, 10, BID, 4, 0, 0, 4,
   BID, 0, 1, 1000, 2, 0, 0, 0, 1, 1, 1100, 0, 0},
  {"delete bid 1000, window empty", DELETE, 10, BID, 1, 0, 0, 5,
   BID, 0, 1, -2700, 3, 0, 0, 0, 1, 1, 1000, 0, 0},
};

static const step_t band_steps[] = {
  {"book 11 ask 1000", ADD, 11, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"touch at A + 256 stays", ADD, 11, ASK, 2, 896, 1, 1,
   ASK, 0, 0, 0, 0, 1, 896, 1, 1, 0},
  {"touch at A + 255 slides", ADD, 11, ASK, 3, 895, 1, 2,
   ASK, 0, 0, 0, 0, 1, 895, 1, 1, 0},
  {"book 12 ask 1000", ADD, 12, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"book 12 ask 1151", ADD, 12, ASK, 2, 1151, 1, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 1, 1151, 1, 1},
  {"book 12 ask 1152", ADD, 12, ASK, 3, 1152, 1, 2,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 1, 1152, 1, 1},
  {"touch at A + 511 stays", DELETE, 12, ASK, 1, 0, 0, 3,
   ASK, 0, 0, 0, 0, 1, 1151, 1, 1, 1, 1000, 0, 0},
  {"touch at A + 512 slides", DELETE, 12, ASK, 2, 0, 0, 4,
   ASK, 0, 0, 0, 0, 1, 1152, 1, 1, 1, 1151, 0, 0},
};

static const step_t transient_steps[] = {
  {"book 13 ask 1000", ADD, 13, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"lone order modified beyond the window", MODIFY, 13, ASK, 1, 5000, 2, 1,
   ASK, 0, 0, 0, 0, 1, 5000, 2, 1, 1, 1000, 0, 0},
};

static void check_anchor(int book, int side, long long want, const char *name)
{
  long long anchor = 0;
  int       valid  = sdw_model_anchor(book, side, &anchor);
  char      text[128];

  snprintf(text, sizeof(text), "book %d side %d anchor %lld (valid %d), expected %lld", book, side, anchor, valid,
           want);
  check(valid && anchor == want, name, text);
}

static void check_overflow(int occupancy, int high_water, unsigned slides, const char *name)
{
  char text[160];

  snprintf(text, sizeof(text), "occupancy %d high %d slides %u OVF_LEVEL 0x%08x CNT_SLIDE %u, expected %d %d %u",
           sdw_model_ovf_occupancy(), sdw_model_ovf_high_water(), sdw_model_slides(), sdw_model_counter(SDW_OVF_LEVEL),
           sdw_model_counter(SDW_CNT_SLIDE), occupancy, high_water, slides);
  check(sdw_model_ovf_occupancy() == occupancy && sdw_model_ovf_high_water() == high_water &&
        sdw_model_slides() == slides &&
        sdw_model_counter(SDW_OVF_LEVEL) == ((unsigned)occupancy | ((unsigned)high_water << 16)) &&
        sdw_model_counter(SDW_CNT_SLIDE) == slides,
        name, text);
}

static void check_level(int book, int side, int index, int want_price, unsigned want_qty, unsigned want_count,
                        const char *name)
{
  int      price;
  unsigned qty;
  unsigned count;
  char     text[128];

  sdw_model_level(book, side, index, &price, &qty, &count);
  snprintf(text, sizeof(text), "book %d side %d level %d is %d/%u/%u, expected %d/%u/%u", book, side, index, price, qty,
           count, want_price, want_qty, want_count);
  check(price == want_price && qty == want_qty && count == want_count, name, text);
}

static void test_slide(void)
{
  sdw_model_set_sliding(1);
  sdw_model_reset();

  /* Better-price slide spills 4700, 4720 and 4735 */
  run_steps(slide_steps, 5);
  check_anchor(3, ASK, 640, "anchor before slide");
  check_overflow(0, 0, 0, "no overflow yet");
  run_steps(slide_steps + 5, 1);
  check_anchor(3, ASK, 512, "anchor after better slide");
  check_overflow(3, 0, 1, "three levels spilled after the record");
  check(sdw_model_record_ovf() == 0, "trigger record before its spill", "the trigger's record should count 0 overflow levels");
  check(sdw_model_ovf_levels(3, ASK) == 3 && sdw_model_level_count(3, ASK) == 6, "spilled levels kept",
        "book 3 ask should hold 6 levels, 3 in overflow");
  check_level(3, ASK, 5, 4735, 3, 1, "deepest level kept");

  /* Worse-price slide brings them back */
  run_steps(slide_steps + 6, 1);
  check_overflow(3, 3, 1, "touch inside band, no slide");
  check(sdw_model_record_ovf() == 3 && sdw_model_record_levels(ASK) == 5, "next record counts the spill",
        "the next record should count 3 overflow levels of 5 ask levels");
  run_steps(slide_steps + 7, 1);
  check_anchor(3, ASK, 768, "anchor after worse slide");
  check_overflow(0, 3, 2, "three levels restored");

  /* Level beyond the window */
  run_steps(slide_steps + 8, 1);
  check_overflow(1, 3, 2, "deep add");
  run_steps(slide_steps + 9, 3);
  check_overflow(1, 3, 2, "overflow level updated");
  check_level(3, ASK, 4, 5000, 1, 1, "overflow level after updates");
  run_steps(slide_steps + 12, 1);
  check_overflow(0, 3, 2, "overflow level removed");

  /* Bid keys, and a window left empty */
  run_steps(bid_slide_steps, 4);
  check_anchor(10, BID, -1472, "bid anchor after better slide");
  check_overflow(2, 3, 3, "two bid levels spilled");
  run_steps(bid_slide_steps + 4, 2);
  check_anchor(10, BID, 2368, "bid anchor at first overflow level");
  check_overflow(0, 3, 4, "bid levels restored");

  /* Guard band edges */
  run_steps(band_steps, 2);
  check_anchor(11, ASK, 640, "A + 256 in band");
  run_steps(band_steps + 2, 1);
  check_anchor(11, ASK, 512, "A + 255 slid");
  run_steps(band_steps + 3, 4);
  check_anchor(12, ASK, 640, "A + 511 in band");
  run_steps(band_steps + 7, 1);
  check_anchor(12, ASK, 832, "A + 512 slid");
  check_overflow(0, 3, 6, "two edge slides");

  check(sdw_model_err_status() == 0, "slides raise no error", "ERR_STATUS should be 0");
  check(sdw_model_audit() == 0, "slide audit", "model audit reported faults");

  /* An entry taken and freed within one event leaves the high water alone */
  sdw_model_reset();
  run_steps(transient_steps, 2);
  check_anchor(13, ASK, 4672, "lone order moved beyond the window");
  check_overflow(0, 1, 1, "transient entry counts at the record");
}

/* Book 4 keeps its count of 256 at its last record while its slide frees the
 * store, so book 5 can take all 256 entries again and the sum reaches 512 */
static void test_high_water_saturation(void)
{
  svBitVecVal beat[8];
  svBitVecVal record[2][8];
  int         book;
  int         level;
  char        text[128];

  sdw_model_set_sliding(1);
  sdw_model_reset();
  for (book = 4; book <= 5; book++) {
    stamp += 0x10001;
    make_beat(beat, ADD, book, ASK, 1, 10000, 1, 0, stamp);
    sdw_model_apply(beat, record[0], record[1]);
    for (level = 0; level < 256; level++) {
      stamp += 0x10001;
      make_beat(beat, ADD, book, ASK, 2 + (uint64_t)level, 20000 + level, 1, 1 + (uint32_t)level, stamp);
      sdw_model_apply(beat, record[0], record[1]);
    }
    if (book == 4) {
      check(sdw_model_ovf_occupancy() == 256, "book 4 fills the store", "overflow occupancy should be 256");
      stamp += 0x10001;
      make_beat(beat, DELETE, book, ASK, 1, 0, 0, 257, stamp);
      sdw_model_apply(beat, record[0], record[1]);
      check(sdw_model_ovf_occupancy() == 0, "book 4 restores all", "overflow occupancy should be 0");
    }
  }

  snprintf(text, sizeof(text), "high water %d, OVF_LEVEL 0x%08x, ERR_STATUS 0x%x", sdw_model_ovf_high_water(),
           sdw_model_counter(SDW_OVF_LEVEL), sdw_model_err_status());
  check(sdw_model_err_status() == 0 && sdw_model_ovf_high_water() == 512 &&
        sdw_model_counter(SDW_OVF_LEVEL) == (256u | (511u << 16)), "high water saturates at 511", text);
  sdw_model_set_sliding(0);
  sdw_model_reset();
}

/* -----------------------------------------------------------------------------
 * Overflow store full
 * -------------------------------------------------------------------------- */
static const step_t fill_book5_steps[] = {
  {"book 5 ask 1000", ADD, 5, ASK, 1, 1000, 5, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 0},
  {"book 5 ask 4700", ADD, 5, ASK, 2, 4700, 1, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4700, 1, 1},
  {"book 5 ask 4720", ADD, 5, ASK, 3, 4720, 2, 2,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4720, 2, 1},
  {"book 5 ask 4735", ADD, 5, ASK, 4, 4735, 3, 3,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4735, 3, 1},
  {"slide finds two entries for three levels", ADD, 5, ASK, 5, 890, 2, 4,
   ASK, 0, 0, 0, 0, 1, 890, 2, 1, 0},
  {"book 5 stale", ADD, 5, ASK, 6, 1000, 1, 5,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 890, 2, 1, 0},
};

static const step_t full_steps[] = {
  {"book 6 ask 1000", ADD, 6, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"deep add with the store full", ADD, 6, ASK, 2, 6000, 9, 1,
   ASK, STALE, 0, 0, 0, 1, 1000, 1, 1, 1, 6000, 0, 0},
  {"existing overflow level with the store full", ADD, 4, ASK, 300, 5000, 2, 255,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 1, 5000, 3, 2},
  {"delete frees one entry", DELETE, 4, ASK, 3, 0, 0, 256,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 1, 5001, 0, 0},
  {"book 7 ask 1000", ADD, 7, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"book 7 takes the free entry", ADD, 7, ASK, 2, 7000, 4, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 1, 7000, 4, 1},
  {"deep modify frees before it takes", MODIFY, 7, ASK, 2, 7100, 4, 2,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 2, 7000, 0, 0, 7100, 4, 1},
  {"book 8 ask 1000", ADD, 8, ASK, 1, 1000, 1, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 1, 1, 0},
  {"modify of a lone order needs an entry first", MODIFY, 8, ASK, 1, 5000, 1, 1,
   ASK, STALE, 0, 0, 0, 0, 0, 0, 0, 2, 1000, 0, 0, 5000, 0, 0},
  {"clear 4", CLEAR, 4, ASK, 0, 0, 0, 0,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"clear 5", CLEAR, 5, ASK, 0, 0, 0, 0,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"clear 6", CLEAR, 6, ASK, 0, 0, 0, 0,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"clear 7", CLEAR, 7, ASK, 0, 0, 0, 0,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"clear 8", CLEAR, 8, ASK, 0, 0, 0, 0,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
};

/* Book 4 holds an ask at 1000 and the given number of levels beyond its window */
static void fill_book4(int entries)
{
  step_t step;
  int    index;

  memset(&step, 0, sizeof(step));
  step.name       = "book 4 ask 1000";
  step.type       = ADD;
  step.book       = 4;
  step.side       = ASK;
  step.id         = 1;
  step.price      = 1000;
  step.qty        = 1;
  step.event_side = ASK;
  step.ask_valid  = 1;
  step.ask_price  = 1000;
  step.ask_qty    = 1;
  step.best_count = 1;
  run_step(&step);
  for (index = 0; index < entries; index++) {
    step.name   = "book 4 deep add";
    step.id     = 2 + (uint64_t)index;
    step.price  = 5000 + index;
    step.seq    = 1 + (uint32_t)index;
    step.levels = 1;
    step.price0 = step.price;
    step.qty0   = 1;
    step.count0 = 1;
    run_step(&step);
  }
}

static void test_ovf_full(void)
{
  long long anchor;

  sdw_model_set_sliding(1);
  sdw_model_reset();

  fill_book4(254);
  check_overflow(254, 254, 0, "254 entries in use");

  /* Slide spills 4735 and 4720, and 4700 is lost */
  run_steps(fill_book5_steps, 5);
  check_overflow(256, 254, 1, "store full after slide");
  check(sdw_model_err_count(8) == 1 && sdw_model_err_status() == 0x100 && sdw_model_stale(5),
        "slide loss raises ERR_OVF_FULL", "ERR_OVF_FULL should count 1 and book 5 be stale");
  check(sdw_model_level_count(5, ASK) == 4 && sdw_model_ovf_levels(5, ASK) == 2, "book 5 levels",
        "book 5 ask should hold 4 levels, 2 in overflow");
  check_level(5, ASK, 0, 890, 2, 1, "book 5 level 0");
  check_level(5, ASK, 1, 1000, 5, 1, "book 5 level 1");
  check_level(5, ASK, 2, 4720, 2, 1, "book 5 keeps 4720");
  check_level(5, ASK, 3, 4735, 3, 1, "book 5 keeps 4735");
  check_anchor(5, ASK, 512, "stale book slid");
  run_steps(fill_book5_steps + 5, 1);
  check_overflow(256, 256, 1, "next record counts the spill");
  check(sdw_model_err_count(8) == 1 && sdw_model_err_status() == 0x100, "next record raises nothing",
        "ERR_OVF_FULL should still count 1");

  /* Deep add finds no entry, others still work */
  run_steps(full_steps, 2);
  check(sdw_model_err_count(8) == 2 && sdw_model_level_count(6, ASK) == 1, "deep add lost",
        "ERR_OVF_FULL should count 2 and book 6 hold one level");
  check(sdw_model_counter(0x00C) == 0x60 && sdw_model_err_status() == 0x100, "only the two books stale",
        "STALE should be 0x60 and ERR_STATUS 0x100");
  run_steps(full_steps + 2, 5);
  check_overflow(256, 256, 1, "store full again");
  check(sdw_model_err_count(8) == 2 && !sdw_model_stale(4) && !sdw_model_stale(7), "no error for book 4 or 7",
        "books 4 and 7 should stay valid");

  /* The new key is deeper than the window it was checked against, although the slide would take it back */
  run_steps(full_steps + 7, 2);
  check(sdw_model_err_count(8) == 3 && sdw_model_level_count(8, ASK) == 0 && !sdw_model_anchor(8, ASK, &anchor),
        "lone order lost", "ERR_OVF_FULL should count 3 and book 8 ask be empty");
  check(sdw_model_counter(0x048) == 266 && sdw_model_counter(0x04C) == 2, "losing events count as applied",
        "CNT_ADD should be 266 and CNT_MODIFY 2");

  /* Clears free the book's own entries */
  run_steps(full_steps + 9, 1);
  check_overflow(3, 256, 1, "clear 4 frees 253 entries");
  run_steps(full_steps + 10, 1);
  check_overflow(1, 256, 1, "clear 5 frees 2 entries");
  check(!sdw_model_anchor(5, ASK, &anchor), "clear drops anchor", "book 5 should have no ask anchor");
  run_steps(full_steps + 11, 3);
  check_overflow(0, 256, 1, "store empty");
  check(sdw_model_counter(0x00C) == 0, "no book stale", "STALE should be 0");
  check(sdw_model_audit() == 0, "overflow audit", "model audit reported faults");

  sdw_model_counter_clear();
  check(sdw_model_counter(SDW_CNT_SLIDE) == 0 && sdw_model_counter(SDW_OVF_LEVEL) == 0x01000000u,
        "COUNTER_CLEAR keeps high water", "CNT_SLIDE should be 0 and OVF_LEVEL 0x01000000");

  /* Planned registers read 0 with sliding off */
  sdw_model_set_sliding(0);
  check(sdw_model_counter(SDW_OVF_LEVEL) == 0 && sdw_model_counter(SDW_CNT_SLIDE) == 0, "planned registers",
        "OVF_LEVEL and CNT_SLIDE should read 0 with sliding off");
  sdw_model_reset();
}

/* -----------------------------------------------------------------------------
 * Spill loss raised by the slide
 * -------------------------------------------------------------------------- */
static const step_t loss_clear_steps[] = {
  {"book 5 ask 1000", ADD, 5, ASK, 1, 1000, 5, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 0},
  {"book 5 ask 4700", ADD, 5, ASK, 2, 4700, 1, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4700, 1, 1},
  {"book 5 ask 4720", ADD, 5, ASK, 3, 4720, 2, 2,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4720, 2, 1},
  {"spill loses 4700", ADD, 5, ASK, 4, 890, 2, 3,
   ASK, 0, 0, 0, 0, 1, 890, 2, 1, 0},
  {"clear behind the trigger", CLEAR, 5, ASK, 0, 0, 0, 0,
   ASK, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"book 5 valid again", ADD, 5, ASK, 5, 1000, 3, 9,
   ASK, 0, 0, 0, 0, 1, 1000, 3, 1, 0},
};

static const step_t loss_listed_steps[] = {
  {"book 5 ask 1000", ADD, 5, ASK, 1, 1000, 5, 0,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 0},
  {"book 5 ask 4700", ADD, 5, ASK, 2, 4700, 1, 1,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4700, 1, 1},
  {"book 5 ask 4700 again", ADD, 5, ASK, 3, 4700, 2, 2,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4700, 3, 2},
  {"book 5 ask 4720", ADD, 5, ASK, 4, 4720, 3, 3,
   ASK, 0, 0, 0, 0, 1, 1000, 5, 1, 1, 4720, 3, 1},
  {"trigger lists the level its spill loses", MODIFY, 5, ASK, 3, 890, 2, 4,
   ASK, 0, 0, 0, 0, 1, 890, 2, 1, 1, 4700, 1, 1},
  {"next record is a stale drop", DELETE, 5, ASK, 1, 0, 0, 5,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 890, 2, 1, 0},
  {"later records too", DELETE, 5, ASK, 4, 0, 0, 6,
   ASK, STALE | REJECTED, 0, 0, 0, 1, 890, 2, 1, 0},
};

static void test_spill_loss(void)
{
  sdw_model_set_sliding(1);
  sdw_model_reset();

  /* A clear right behind the trigger leaves the book valid and the slide's
     error counted. The spilled entry never shows in the high water because no
     record of the book counts it. */
  fill_book4(255);
  run_steps(loss_clear_steps, 4);
  check(sdw_model_stale(5) && sdw_model_err_count(8) == 1 && sdw_model_err_status() == 0x100,
        "slide raises the loss", "book 5 should be stale and ERR_OVF_FULL count 1");
  run_steps(loss_clear_steps + 4, 2);
  check(!sdw_model_stale(5) && sdw_model_err_count(8) == 1 && sdw_model_err_status() == 0x100,
        "clear keeps the error", "book 5 should be valid and ERR_OVF_FULL still count 1");
  check_overflow(255, 255, 1, "clear frees the spilled entry");

  /* The trigger's record is the one it would have without the slide */
  sdw_model_reset();
  fill_book4(255);
  run_steps(loss_listed_steps, 5);
  check(sdw_model_record_levels(ASK) == 4 && sdw_model_level_count(5, ASK) == 3, "trigger record before the loss",
        "the trigger's record should see 4 ask levels and the book keep 3");
  check(sdw_model_err_count(8) == 1 && sdw_model_stale(5), "error with no later event",
        "ERR_OVF_FULL should count 1 before any later event of book 5");
  run_steps(loss_listed_steps + 5, 2);
  check(sdw_model_err_count(8) == 1 && sdw_model_counter(0x00C) == 0x20, "one error for the loss",
        "ERR_OVF_FULL should count 1 and only book 5 be stale");
  check(sdw_model_audit() == 0, "spill loss audit", "model audit reported faults");
  sdw_model_set_sliding(0);
  sdw_model_reset();
}

/* -----------------------------------------------------------------------------
 * Epoch reuse
 * -------------------------------------------------------------------------- */
static void test_epoch_reuse(void)
{
  const uint64_t base = 0x0000123456000000ull;
  int            clear;

  /* Eight ways and 16 stash entries, then 16 clears bring epoch 0 back */
  sdw_model_reset();
  add_run(9, base, 0, 23, 500, 0, 0, -1);
  check(sdw_model_counter(0x02C) == 0x00100010u, "stash full of book 9", "STASH_LEVEL should be 0x00100010");
  for (clear = 0; clear < 16; clear++)
    simple_step("clear 9", CLEAR, 9, 0, 0, 0, 0, 0, 0, 0);
  check(sdw_model_epoch(9) == 0, "epoch wrapped", "book 9 should be back at epoch 0");
  check(sdw_model_counter(0x02C) == 0x00100000u, "old entries stay free", "STASH_LEVEL should be 0x00100000");

  /* The same IDs fit again, and the 25th finds the stash full */
  add_run(9, base, 0, 24, 500, 100, 0, 24);
  check(sdw_model_err_count(7) == 1, "stash full after reuse", "ERR_STASH_FULL should count 1");
  check(sdw_model_audit() == 0, "epoch reuse audit", "model audit reported faults");
}

/* -----------------------------------------------------------------------------
 * Consumer book
 * -------------------------------------------------------------------------- */
static void top_beat(svBitVecVal *beat, int type, int side, int book, unsigned best_count, uint32_t seq, int bid_valid,
                     int32_t bid_price, uint32_t bid_qty, int ask_valid, int32_t ask_price, uint32_t ask_qty)
{
  memset(beat, 0, 8 * sizeof(svBitVecVal));
  put_field(beat, 0, 3, 1);
  put_field(beat, 3, 3, (uint64_t)type);
  put_field(beat, 6, 1, (uint64_t)side);
  put_field(beat, 7, 4, (uint64_t)book);
  put_field(beat, 14, 1, (uint64_t)bid_valid);
  put_field(beat, 15, 1, (uint64_t)ask_valid);
  put_field(beat, 16, 16, best_count);
  put_field(beat, 32, 32, seq);
  put_field(beat, 128, 32, (uint32_t)bid_price);
  put_field(beat, 160, 32, bid_qty);
  put_field(beat, 192, 32, (uint32_t)ask_price);
  put_field(beat, 224, 32, ask_qty);
}

static void delta_beat(svBitVecVal *beat, int levels, int side, int book, uint32_t seq, int32_t price0, uint32_t qty0,
                       unsigned count0, int32_t price1, uint32_t qty1, unsigned count1)
{
  memset(beat, 0, 8 * sizeof(svBitVecVal));
  put_field(beat, 0, 3, 2);
  put_field(beat, 3, 2, (uint64_t)levels);
  put_field(beat, 5, 1, (uint64_t)side);
  put_field(beat, 6, 4, (uint64_t)book);
  put_field(beat, 32, 32, seq);
  put_field(beat, 64, 32, (uint32_t)price0);
  put_field(beat, 96, 32, qty0);
  put_field(beat, 128, 16, count0);
  put_field(beat, 160, 32, (uint32_t)price1);
  put_field(beat, 192, 32, qty1);
  put_field(beat, 224, 16, count1);
}

static void mark_beat(svBitVecVal *beat, int kind, int book, uint32_t seq, unsigned bid_levels, unsigned ask_levels)
{
  memset(beat, 0, 8 * sizeof(svBitVecVal));
  put_field(beat, 0, 3, (uint64_t)kind);
  put_field(beat, 7, 4, (uint64_t)book);
  put_field(beat, 32, 32, seq);
  if (kind == 5) {
    put_field(beat, 96, 16, bid_levels);
    put_field(beat, 112, 16, ask_levels);
  }
}

static void level_beat(svBitVecVal *beat, int side, int book, unsigned count, int32_t price, uint32_t qty,
                       unsigned index)
{
  memset(beat, 0, 8 * sizeof(svBitVecVal));
  put_field(beat, 0, 3, 4);
  put_field(beat, 6, 1, (uint64_t)side);
  put_field(beat, 7, 4, (uint64_t)book);
  put_field(beat, 16, 16, count);
  put_field(beat, 32, 32, (uint32_t)price);
  put_field(beat, 64, 32, qty);
  put_field(beat, 96, 16, index);
}

static void consumer_expect(const char *name, const svBitVecVal *beat, int want)
{
  char text[96];
  int  got = sdw_consumer_apply(beat);

  snprintf(text, sizeof(text), "returned %d, expected %d", got, want);
  check(got == want, name, text);
}

static void consumer_check(const char *name, int book, int side, int price, int want, unsigned want_qty,
                           unsigned want_count)
{
  unsigned qty;
  unsigned count;
  int      got = sdw_consumer_level(book, side, price, &qty, &count);
  char     text[128];

  snprintf(text, sizeof(text), "book %d side %d price %d: %d %u/%u, expected %d %u/%u", book, side, price, got, qty,
           count, want, want_qty, want_count);
  check(got == want && qty == want_qty && count == want_count, name, text);
}

static void test_consumer_record(void)
{
  svBitVecVal beat[8];

  sdw_consumer_reset();

  /* Two-beat record */
  top_beat(beat, ADD, BID, 1, 2, 10, 1, 1000, 7, 1, 1002, 4);
  consumer_expect("top beat", beat, SDW_BEAT_OK);
  consumer_check("event side best", 1, BID, 1000, SDW_LEVEL_PRESENT, 7, 2);
  consumer_check("other side has no count", 1, ASK, 1002, SDW_LEVEL_NO_COUNT, 4, 0);
  delta_beat(beat, 2, BID, 1, 10, 999, 5, 1, 998, 0, 0);
  consumer_expect("delta beat", beat, SDW_BEAT_OK);
  consumer_check("delta sets level", 1, BID, 999, SDW_LEVEL_PRESENT, 5, 1);
  consumer_check("delta removes level", 1, BID, 998, SDW_LEVEL_ABSENT, 0, 0);

  /* Malformed beats */
  consumer_expect("delta without its top beat", beat, SDW_BEAT_BAD_ORDER);
  top_beat(beat, MODIFY, BID, 1, 2, 11, 1, 1000, 7, 1, 1002, 4);
  consumer_expect("top beat 11", beat, SDW_BEAT_OK);
  delta_beat(beat, 1, BID, 1, 12, 997, 1, 1, 0, 0, 0);
  consumer_expect("delta of another sequence", beat, SDW_BEAT_BAD_ORDER);
  consumer_check("rejected delta changes nothing", 1, BID, 997, SDW_LEVEL_ABSENT, 0, 0);
  top_beat(beat, MODIFY, BID, 1, 2, 12, 1, 1000, 7, 1, 1002, 4);
  consumer_expect("top beat 12", beat, SDW_BEAT_OK);
  delta_beat(beat, 1, BID, 1, 12, 997, 1, 1, 0, 0, 0);
  put_field(beat, 20, 1, 1);
  consumer_expect("delta reserved bit", beat, SDW_BEAT_BAD_RESERVED);
  delta_beat(beat, 3, BID, 1, 12, 997, 1, 1, 0, 0, 0);
  consumer_expect("delta of three levels", beat, SDW_BEAT_BAD_FIELD);
  delta_beat(beat, 1, BID, 1, 12, 997, 4, 0, 0, 0, 0);
  consumer_expect("gone level with quantity", beat, SDW_BEAT_BAD_FIELD);
  top_beat(beat, ADD, BID, 1, 0, 13, 1, 1000, 7, 0, 0, 0);
  consumer_expect("valid best with count 0", beat, SDW_BEAT_BAD_FIELD);
  top_beat(beat, ADD, ASK, 1, 0, 13, 1, 1000, 7, 0, 55, 0);
  consumer_expect("invalid side with a price", beat, SDW_BEAT_BAD_FIELD);
  memset(beat, 0, sizeof(beat));
  beat[0] = 6;
  consumer_expect("kind 6", beat, SDW_BEAT_BAD_KIND);

  /* Other-side count is kept */
  top_beat(beat, EXECUTE, ASK, 1, 1, 13, 1, 1000, 7, 1, 1002, 3);
  consumer_expect("ask event", beat, SDW_BEAT_OK);
  consumer_check("ask count now known", 1, ASK, 1002, SDW_LEVEL_PRESENT, 3, 1);
  consumer_check("bid count kept", 1, BID, 1000, SDW_LEVEL_PRESENT, 7, 2);

  /* Clear empties the book */
  top_beat(beat, CLEAR, BID, 1, 0, 0, 0, 0, 0, 0, 0, 0);
  consumer_expect("clear", beat, SDW_BEAT_OK);
  consumer_check("cleared bid", 1, BID, 1000, SDW_LEVEL_ABSENT, 0, 0);
  consumer_check("cleared ask", 1, ASK, 1002, SDW_LEVEL_ABSENT, 0, 0);
}

static void test_consumer_snapshot(void)
{
  svBitVecVal beat[8];

  sdw_consumer_reset();
  top_beat(beat, ADD, BID, 2, 1, 41, 1, 500, 3, 1, 505, 9);
  consumer_expect("event before the walk", beat, SDW_BEAT_OK);

  mark_beat(beat, 3, 2, 40, 0, 0);
  consumer_expect("begin with an old sequence", beat, SDW_BEAT_BAD_FIELD);
  mark_beat(beat, 3, 2, 41, 0, 0);
  consumer_expect("begin", beat, SDW_BEAT_OK);
  consumer_expect("second begin", beat, SDW_BEAT_BAD_ORDER);
  level_beat(beat, BID, 2, 1, 500, 3, 0);
  consumer_expect("bid 0", beat, SDW_BEAT_OK);
  level_beat(beat, BID, 2, 2, 498, 6, 1);
  consumer_expect("bid 1", beat, SDW_BEAT_OK);

  /* Event record inside the walk */
  top_beat(beat, ADD, ASK, 2, 1, 42, 1, 500, 3, 1, 504, 1);
  consumer_expect("event in the walk", beat, SDW_BEAT_OK);
  level_beat(beat, ASK, 2, 1, 504, 1, 0);
  consumer_expect("ask 0", beat, SDW_BEAT_OK);
  consumer_check("ask 505 before its record", 2, ASK, 505, SDW_LEVEL_NO_COUNT, 9, 0);
  level_beat(beat, ASK, 2, 4, 505, 9, 1);
  consumer_expect("ask 1", beat, SDW_BEAT_OK);
  consumer_check("ask 505 from the walk", 2, ASK, 505, SDW_LEVEL_PRESENT, 9, 4);

  /* Walk rules */
  level_beat(beat, ASK, 2, 4, 505, 9, 2);
  consumer_expect("repeated price", beat, SDW_BEAT_BAD_ORDER);
  level_beat(beat, BID, 2, 1, 490, 1, 2);
  consumer_expect("bid after ask", beat, SDW_BEAT_BAD_ORDER);
  level_beat(beat, ASK, 2, 1, 510, 1, 5);
  consumer_expect("index skips", beat, SDW_BEAT_BAD_FIELD);
  level_beat(beat, ASK, 3, 1, 510, 1, 2);
  consumer_expect("level of another book", beat, SDW_BEAT_BAD_ORDER);
  level_beat(beat, ASK, 2, 0, 510, 1, 2);
  consumer_expect("level with count 0", beat, SDW_BEAT_BAD_FIELD);
  mark_beat(beat, 5, 2, 42, 2, 1);
  consumer_expect("end with wrong ask levels", beat, SDW_BEAT_BAD_FIELD);
  mark_beat(beat, 5, 2, 42, 2, 2);
  put_field(beat, 200, 1, 1);
  consumer_expect("end reserved bit", beat, SDW_BEAT_BAD_RESERVED);
  mark_beat(beat, 5, 2, 42, 2, 2);
  consumer_expect("end", beat, SDW_BEAT_OK);
  consumer_expect("end without begin", beat, SDW_BEAT_BAD_ORDER);

  consumer_check("bid 500", 2, BID, 500, SDW_LEVEL_PRESENT, 3, 1);
  consumer_check("bid 498", 2, BID, 498, SDW_LEVEL_PRESENT, 6, 2);
  consumer_check("ask 504", 2, ASK, 504, SDW_LEVEL_PRESENT, 1, 1);
  consumer_check("ask 505", 2, ASK, 505, SDW_LEVEL_PRESENT, 9, 4);
}

/* A consumer that joins late holds a book without counts until a walk */
static void test_consumer_model(void)
{
  static const step_t steps[] = {
    {"late ask", ADD, 3, ASK, 1, 1005, 9, 0,
     ASK, 0, 0, 0, 0, 1, 1005, 9, 1, 0},
    {"second ask order", ADD, 3, ASK, 2, 1005, 1, 1,
     ASK, 0, 0, 0, 0, 1, 1005, 10, 2, 0},
    {"bid seen by consumer", ADD, 3, BID, 3, 1000, 3, 2,
     BID, 0, 1, 1000, 3, 1, 1005, 10, 1, 0},
    {"bid behind", ADD, 3, BID, 4, 998, 2, 3,
     BID, 0, 1, 1000, 3, 1, 1005, 10, 1, 1, 998, 2, 1},
  };
  svBitVecVal beat[8];
  svBitVecVal record[2][8];
  int         index;
  int         side;
  int         status = SDW_BEAT_OK;

  sdw_model_reset();
  sdw_consumer_reset();
  run_steps(steps, 2);
  for (index = 2; index < 4; index++) {
    make_beat(beat, steps[index].type, 3, steps[index].side, steps[index].id, steps[index].price, steps[index].qty,
              steps[index].seq, 5);
    if (sdw_model_apply(beat, record[0], record[1]) == 2)
      status |= sdw_consumer_apply(record[0]) | sdw_consumer_apply(record[1]);
    else
      status |= sdw_consumer_apply(record[0]);
  }
  check(status == SDW_BEAT_OK, "model records accepted", "the consumer rejected a model record");
  consumer_check("ask without count", 3, ASK, 1005, SDW_LEVEL_NO_COUNT, 10, 0);
  check(!sdw_consumer_equals_model(3), "book without counts differs", "a level without count must not match");

  /* Walk from the model's quiesced book */
  mark_beat(beat, 3, 3, 3, 0, 0);
  status = sdw_consumer_apply(beat);
  for (side = 0; side < 2; side++)
    for (index = 0; index < sdw_model_level_count(3, side); index++) {
      int      price;
      unsigned qty;
      unsigned count;

      sdw_model_level(3, side, index, &price, &qty, &count);
      level_beat(beat, side, 3, count, price, qty, (unsigned)index);
      status |= sdw_consumer_apply(beat);
    }
  mark_beat(beat, 5, 3, 3, 2, 1);
  status |= sdw_consumer_apply(beat);
  check(status == SDW_BEAT_OK, "walk accepted", "the consumer rejected the walk");
  consumer_check("ask count from walk", 3, ASK, 1005, SDW_LEVEL_PRESENT, 10, 2);
  check(sdw_consumer_equals_model(3), "book equals model after walk", "consumer book should equal the model");

  /* One level off */
  top_beat(beat, ADD, BID, 3, 1, 4, 1, 1000, 4, 1, 1005, 10);
  sdw_consumer_apply(beat);
  check(!sdw_consumer_equals_model(3), "changed level differs", "a changed quantity must not match");
}

/* -----------------------------------------------------------------------------
 * Sliding, overflow and recovery flows
 * -------------------------------------------------------------------------- */
#define SAVE_LEVELS 8192

typedef struct {
  long book_events[16];
  long stale_faults;
  long guard_faults;
  long replays;
  long replay_faults;
  long clears[16];
  int  min_clear_orders;
  long move_worse;
  long move_better;
} sweep_t;

typedef struct {
  int      size[2];
  int      price[2][SAVE_LEVELS];
  unsigned qty[2][SAVE_LEVELS];
  unsigned count[2][SAVE_LEVELS];
} saved_book_t;

static saved_book_t saved;

static int book_orders(int book)
{
  int      side;
  int      index;
  int      price;
  unsigned qty;
  unsigned count;
  int      total = 0;

  for (side = 0; side < 2; side++)
    for (index = 0; index < sdw_model_level_count(book, side); index++) {
      sdw_model_level(book, side, index, &price, &qty, &count);
      total += (int)count;
    }
  return total;
}

static void save_book(int book)
{
  int side;
  int index;

  for (side = 0; side < 2; side++) {
    saved.size[side] = sdw_model_level_count(book, side);
    for (index = 0; index < saved.size[side] && index < SAVE_LEVELS; index++)
      sdw_model_level(book, side, index, &saved.price[side][index], &saved.qty[side][index],
                      &saved.count[side][index]);
  }
}

static int same_book(int book)
{
  int      side;
  int      index;
  int      price;
  unsigned qty;
  unsigned count;

  for (side = 0; side < 2; side++) {
    if (sdw_model_level_count(book, side) != saved.size[side])
      return 0;
    for (index = 0; index < saved.size[side] && index < SAVE_LEVELS; index++) {
      sdw_model_level(book, side, index, &price, &qty, &count);
      if (price != saved.price[side][index] || qty != saved.qty[side][index] || count != saved.count[side][index])
        return 0;
    }
  }
  return 1;
}

static int touch_key(int book, int side, long long *key)
{
  int      price;
  unsigned qty;
  unsigned count;

  if (sdw_model_level_count(book, side) == 0)
    return 0;
  sdw_model_level(book, side, 0, &price, &qty, &count);
  *key = side ? price : -(long long)price;
  return 1;
}

/* Every event: stale bits, guard band, touch jumps, and the book after each replay */
static void sweep(unsigned seed, int profile, long events, sweep_t *result)
{
  svBitVecVal beat[8];
  svBitVecVal record[2][8];
  long        index;
  int         pending = -1;

  memset(result, 0, sizeof(*result));
  result->min_clear_orders = 1 << 30;
  sdw_model_reset();
  sdw_gen_init(seed, profile);

  for (index = 0; index < events; index++) {
    unsigned  stale_before = sdw_model_counter(0x00C);
    unsigned  stale_after;
    int       book;
    int       side;
    long long before[2];
    int       had[2];

    sdw_gen_next(beat);
    book = (int)get_field(beat, 8, 4);
    for (side = 0; side < 2; side++)
      had[side] = touch_key(book, side, &before[side]);
    if (get_field(beat, 0, 3) == CLEAR) {
      result->clears[book]++;
      if (book_orders(book) < result->min_clear_orders)
        result->min_clear_orders = book_orders(book);
      save_book(book);
      pending = book;
    }

    sdw_model_apply(beat, record[0], record[1]);
    result->book_events[book]++;

    /* Only the event's own book may turn stale */
    stale_after = sdw_model_counter(0x00C);
    result->stale_faults += (stale_after & ~stale_before & ~(1u << book)) != 0;

    for (side = 0; side < 2; side++) {
      long long after;
      long long anchor;

      if (!touch_key(book, side, &after))
        continue;
      if (sdw_model_sliding() && sdw_model_anchor(book, side, &anchor))
        result->guard_faults += after < anchor + 256 || after > anchor + 511;
      result->move_worse += had[side] && after - before[side] == 1500;
      result->move_better += had[side] && before[side] - after == 1500;
    }

    if (pending >= 0 && sdw_gen_replay_book() != pending) {
      result->replays++;
      result->replay_faults += !same_book(pending) || sdw_model_stale(pending);
      pending = -1;
    }
  }
}

/* A consumer that sees every record from reset holds the model's books */
static void consumer_follow(unsigned seed, int profile, long events, int sliding)
{
  svBitVecVal beat[8];
  svBitVecVal record[2][8];
  long        index;
  long        malformed = 0;
  int         unequal   = 0;
  int         book;
  char        text[160];

  sdw_model_set_sliding(sliding);
  sdw_model_reset();
  sdw_consumer_reset();
  sdw_gen_init(seed, profile);
  for (index = 0; index < events; index++) {
    sdw_gen_next(beat);
    if (sdw_model_apply(beat, record[0], record[1]) == 2)
      malformed += (sdw_consumer_apply(record[0]) | sdw_consumer_apply(record[1])) != 0;
    else
      malformed += sdw_consumer_apply(record[0]) != 0;
  }
  for (book = 0; book < 16; book++)
    unequal += !sdw_consumer_equals_model(book);

  snprintf(text, sizeof(text), "profile %d, sliding %d: %ld malformed records, %d books differ", profile, sliding,
           malformed, unequal);
  check(malformed == 0 && unequal == 0, "consumer follows the model", text);
  printf("consumer %s\n", text);
}

static void test_sliding_flows(void)
{
  flow_t  flow;
  flow_t  again;
  sweep_t run;
  char    text[240];
  int     index;
  int     pass;
  long    fewest;
  static const unsigned move_seeds[2] = {0x13, 0x04};

  /* Flows that keep the touch in band are the same with sliding on */
  sdw_model_set_sliding(0);
  run_flow(7, GEN_MIXED, 50000, &flow);
  sdw_model_set_sliding(1);
  run_flow(7, GEN_MIXED, 50000, &again);
  snprintf(text, sizeof(text), "digests %016llx %016llx, slides %u", (unsigned long long)flow.digest,
           (unsigned long long)again.digest, sdw_model_slides());
  check(flow.digest == again.digest && sdw_model_slides() == 0 && sdw_model_err_status() == 0, "mixed with sliding",
        text);

  /* Limit move, both sides */
  for (index = 0; index < 2; index++) {
    sweep(move_seeds[index], GEN_LIMIT_MOVE, 30000, &run);
    snprintf(text, sizeof(text), "seed 0x%x: errors 0x%x, 1,500-tick jumps %ld worse %ld better, slides %u, "
             "high water %d, guard faults %ld", move_seeds[index], sdw_model_err_status(), run.move_worse,
             run.move_better, sdw_model_slides(), sdw_model_ovf_high_water(), run.guard_faults);
    check(sdw_model_err_status() == 0 && run.guard_faults == 0 && run.stale_faults == 0, "limit move clean", text);
    check(run.move_worse >= 5 && run.move_better >= 5, "limit move jumps 1,500 ticks", text);
    check(sdw_model_ovf_high_water() >= 20, "limit move uses overflow", text);
    check(sdw_model_audit() == 0, "limit move audit", "model audit reported faults");
    printf("limit move %s\n", text);
  }

  /* Random walk over all books */
  run_flow(0x21, GEN_WALK, 1000000, &flow);
  snprintf(text, sizeof(text), "errors 0x%x, slides %u, high water %d, guard faults %ld, max levels %d",
           sdw_model_err_status(), sdw_model_slides(), sdw_model_ovf_high_water(), flow.guard_faults,
           flow.max_levels);
  check(sdw_model_err_status() == 0 && flow.guard_faults == 0, "walk clean", text);
  check(sdw_model_slides() >= 2000, "walk crosses the band thousands of times", text);
  check(sdw_model_ovf_high_water() > 0 && sdw_model_ovf_high_water() < 128, "walk keeps overflow low", text);
  check(sdw_model_audit() == 0, "walk audit", "model audit reported faults");
  printf("walk 1,000,000 events: %s\n", text);

  /* Overflow fill */
  sweep(0x35, GEN_OVF_FILL, 200000, &run);
  snprintf(text, sizeof(text), "errors 0x%x, ERR_OVF_FULL %u, high water %d, stale faults %ld, clears %u, slides %u",
           sdw_model_err_status(), sdw_model_err_count(8), sdw_model_ovf_high_water(), run.stale_faults,
           sdw_model_counter(0x058), sdw_model_slides());
  check(sdw_model_err_status() == 0x100 && sdw_model_err_count(8) >= 3 && sdw_model_ovf_high_water() == 256,
        "overflow fill", text);
  check(sdw_model_slides() == 0, "overflow fill takes entries only by adds", text);
  check(run.stale_faults == 0 && run.guard_faults == 0, "overflow fill stale only its book", text);
  check(sdw_model_audit() == 0, "overflow fill audit", "model audit reported faults");
  printf("overflow fill: %s\n", text);

  /* Recovery, without and with sliding */
  for (pass = 0; pass < 2; pass++) {
    sdw_model_set_sliding(pass);
    sweep(0x47, GEN_RECOVERY, 300000, &run);
    snprintf(text, sizeof(text), "sliding %d: errors 0x%x, replays %ld, replay faults %ld, stale faults %ld, "
             "stale now 0x%x", pass, sdw_model_err_status(), run.replays, run.replay_faults, run.stale_faults,
             sdw_model_counter(0x00C));
    check(sdw_model_err_status() == 0x7E && run.replays >= 100, "recovery errors and replays", text);
    check(run.replay_faults == 0 && run.stale_faults == 0, "replay restores the book", text);
    check(sdw_model_audit() == 0, "recovery audit", "model audit reported faults");
    printf("recovery %s\n", text);
  }

  consumer_follow(0x21, GEN_WALK, 200000, 1);
  consumer_follow(0x47, GEN_RECOVERY, 100000, 0);
  consumer_follow(11, GEN_ERRORS, 100000, 0);
  consumer_follow(0x24, GEN_CROSSED, 100000, 0);

  /* Forty clears of book 8 */
  sdw_model_set_sliding(0);
  sweep(0x58, GEN_MANY_CLEARS, 150000, &run);
  fewest = run.book_events[0];
  for (index = 1; index < 16; index++)
    if (run.book_events[index] < fewest)
      fewest = run.book_events[index];
  snprintf(text, sizeof(text), "errors 0x%x, clears of book 8 %ld, fewest orders at a clear %d, replays %ld, "
           "replay faults %ld, epoch %d, fewest events of a book %ld", sdw_model_err_status(), run.clears[8],
           run.min_clear_orders, run.replays, run.replay_faults, sdw_model_epoch(8), fewest);
  check(sdw_model_err_status() == 0 && run.clears[8] == 40 && run.min_clear_orders >= 20, "forty clears", text);
  check(run.replays == 40 && run.replay_faults == 0 && sdw_model_epoch(8) == 8 && fewest > 1000,
        "forty replays", text);
  check(sdw_model_audit() == 0, "many clears audit", "model audit reported faults");
  printf("many clears: %s\n", text);
}

static void apply_simple(int type, int book, int side, uint64_t id, int32_t price, uint32_t seq)
{
  svBitVecVal beat[8];
  svBitVecVal record[2][8];

  make_beat(beat, type, book, side, id, price, 5, seq, seq);
  sdw_model_apply(beat, record[0], record[1]);
}

/* Slides of every event, by the number of levels each moved */
static void count_moves(unsigned seed, int profile, long events, long moves[3], long *slides)
{
  svBitVecVal beat[8];
  svBitVecVal record[2][8];
  long        index;
  int         side;

  moves[0] = moves[1] = moves[2] = 0;
  *slides = 0;
  sdw_model_reset();
  sdw_gen_init(seed, profile);
  for (index = 0; index < events; index++) {
    sdw_gen_next(beat);
    sdw_model_apply(beat, record[0], record[1]);
    for (side = 0; side < 2; side++) {
      int       levels;
      long long from;
      long long to;

      if (!sdw_model_last_slide(side, &levels, &from, &to))
        continue;
      (*slides)++;
      moves[levels == 0 ? 0 : levels <= 4 ? 1 : 2]++;
    }
  }
}

/* A window that empties again and again, each time sliding to the first
 * overflow level of its side and restoring only what the new window holds */
static void test_empty_window_walk(void)
{
  long long anchor;

  sdw_model_set_sliding(1);
  sdw_model_reset();
  apply_simple(ADD, 14, ASK, 1, 1000, 1);
  apply_simple(ADD, 14, ASK, 2, 4740, 2);
  apply_simple(ADD, 14, ASK, 3, 9640, 3);
  apply_simple(ADD, 14, ASK, 4, 9641, 4);
  apply_simple(ADD, 14, ASK, 5, 20640, 5);
  check_anchor(14, ASK, 640, "empty walk anchor");
  check_overflow(4, 4, 0, "empty walk four deep levels");

  apply_simple(DELETE, 14, ASK, 1, 0, 6);
  check_anchor(14, ASK, 4416, "empty walk first overflow level");
  check_overflow(3, 4, 1, "empty walk restores one");

  apply_simple(DELETE, 14, ASK, 2, 0, 7);
  check_anchor(14, ASK, 9280, "empty walk second overflow level");
  check_overflow(1, 4, 2, "empty walk restores two");

  apply_simple(DELETE, 14, ASK, 3, 0, 8);
  check_overflow(1, 4, 2, "empty walk touch in band");
  apply_simple(DELETE, 14, ASK, 4, 0, 9);
  check_anchor(14, ASK, 20288, "empty walk last overflow level");
  check_overflow(0, 4, 3, "empty walk restores the last");

  apply_simple(DELETE, 14, ASK, 5, 0, 10);
  check(!sdw_model_anchor(14, ASK, &anchor) && sdw_model_level_count(14, ASK) == 0, "empty walk releases anchor",
        "the emptied side should have no anchor");
  check_overflow(0, 4, 3, "empty walk release is no slide");
  check(sdw_model_err_status() == 0 && sdw_model_audit() == 0, "empty walk clean", "errors or audit faults");
}

static void test_slide_profiles(void)
{
  sweep_t run;
  char    text[240];
  long    moves[3];
  long    slides;
  int     levels;
  long long from;
  long long to;

  sdw_model_set_sliding(1);

  /* The slide query against a hand-worked worse slide that restores one level */
  sdw_model_reset();
  apply_simple(ADD, 0, ASK, 1, 1000, 1);
  apply_simple(ADD, 0, ASK, 2, 1500, 2);
  apply_simple(ADD, 0, ASK, 3, 5000, 3);
  check(!sdw_model_last_slide(ASK, &levels, &from, &to), "slide query quiet", "an add in the window slid");
  apply_simple(DELETE, 0, ASK, 1, 0, 4);
  check(sdw_model_last_slide(ASK, &levels, &from, &to) && levels == 1 && from == 960 - 320 && to == 1472 - 320,
        "slide query", "worse slide from 640 to 1,152 restoring one level");
  check(!sdw_model_last_slide(BID, &levels, &from, &to), "slide query other side", "bid side reported a slide");

  /* Jumps of 1,500 ticks on both sides of one book */
  sweep(0x15, GEN_JUMP, 60000, &run);
  snprintf(text, sizeof(text), "errors 0x%x, jumps %ld worse %ld better, slides %u, high water %d, guard faults %ld",
           sdw_model_err_status(), run.move_worse, run.move_better, sdw_model_slides(),
           sdw_model_ovf_high_water(), run.guard_faults);
  check(sdw_model_err_status() == 0 && run.guard_faults == 0 && run.stale_faults == 0, "jump clean", text);
  check(run.move_worse >= 300 && run.move_better >= 300, "jump moves 1,500 ticks both ways", text);
  check(sdw_model_audit() == 0, "jump audit", "model audit reported faults");
  printf("jump %s\n", text);
  count_moves(0x15, GEN_JUMP, 60000, moves, &slides);
  snprintf(text, sizeof(text), "%ld slides: %ld move nothing, %ld move 1 to 4 levels, %ld more", slides, moves[0],
           moves[1], moves[2]);
  check(moves[1] >= 300 && moves[2] > 0, "jump slides move a few levels", text);
  printf("jump %s\n", text);

  /* Guard-band walk over all books */
  sweep(0x16, GEN_BAND_WALK, 300000, &run);
  snprintf(text, sizeof(text), "errors 0x%x, slides %u, high water %d, guard faults %ld", sdw_model_err_status(),
           sdw_model_slides(), sdw_model_ovf_high_water(), run.guard_faults);
  check(sdw_model_err_status() == 0 && run.guard_faults == 0 && run.stale_faults == 0, "band walk clean", text);
  check(sdw_model_slides() >= 5000 && sdw_model_ovf_high_water() < 200, "band walk slides", text);
  check(sdw_model_audit() == 0, "band walk audit", "model audit reported faults");
  printf("band walk %s\n", text);
  count_moves(0x16, GEN_BAND_WALK, 300000, moves, &slides);
  snprintf(text, sizeof(text), "%ld slides: %ld move nothing, %ld move 1 to 4 levels, %ld more", slides, moves[0],
           moves[1], moves[2]);
  check(moves[1] >= 2000, "band walk slides move a few levels", text);
  printf("band walk %s\n", text);

  /* Band walk with 70% of the events on one book */
  sweep(34, GEN_FLOW_BOOK, 200000, &run);
  snprintf(text, sizeof(text), "errors 0x%x, book 2 has %ld of 200,000 events, slides %u, high water %d, guard faults %ld",
           sdw_model_err_status(), run.book_events[2], sdw_model_slides(), sdw_model_ovf_high_water(),
           run.guard_faults);
  check(sdw_model_err_status() == 0 && run.guard_faults == 0 && run.stale_faults == 0, "flow book clean", text);
  check(run.book_events[2] >= 138000 && run.book_events[2] <= 142000, "flow book share", text);
  check(sdw_model_slides() >= 2000 && sdw_model_ovf_high_water() < 200, "flow book slides", text);
  check(sdw_model_audit() == 0, "flow book audit", "model audit reported faults");
  printf("flow book %s\n", text);

  /* One book at a time fills the store */
  sweep(0x17, GEN_OVF_BOOK, 24000, &run);
  snprintf(text, sizeof(text), "errors 0x%x, ERR_OVF_FULL %u, high water %d, stale faults %ld, slides %u",
           sdw_model_err_status(), sdw_model_err_count(8), sdw_model_ovf_high_water(), run.stale_faults,
           sdw_model_slides());
  check(sdw_model_err_status() == 0x100 && sdw_model_err_count(8) >= 4 && sdw_model_ovf_high_water() == 256,
        "one-book overflow fill", text);
  check(run.stale_faults == 0 && run.guard_faults == 0, "one-book overflow fill stale only its book", text);
  check(sdw_model_audit() == 0, "one-book overflow fill audit", "model audit reported faults");
  printf("one-book overflow fill %s\n", text);
}

int main(void)
{
  test_levels();
  test_sequence();
  test_table_errors();
  test_order_side();
  test_window();
  test_stash();
  test_stale_entries();
  test_counters();
  test_generator();
  test_slide();
  test_high_water_saturation();
  test_ovf_full();
  test_spill_loss();
  test_epoch_reuse();
  test_consumer_record();
  test_consumer_snapshot();
  test_consumer_model();
  test_sliding_flows();
  test_slide_profiles();
  test_empty_window_walk();
  sdw_model_set_sliding(0);
  printf("model: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}
