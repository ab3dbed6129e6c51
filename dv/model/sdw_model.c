/* =============================================================================
 * sdw_model.c : order-book reference model and event generator
 * ============================================================================= */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sdw_model.h"

/* -----------------------------------------------------------------------------
 * Sizes and encodings
 * -------------------------------------------------------------------------- */
#define NUM_BOOKS      16
#define NUM_SIDES      2
#define NUM_HALVES     2
#define NUM_SETS       8192
#define NUM_WAYS       4
#define STASH_SIZE     16
#define PLACE_STASH    (NUM_HALVES * NUM_SETS * NUM_WAYS)
#define NUM_ERRORS     12
#define MAX_CLEARS     15

#define WINDOW_KEYS    4096
#define ANCHOR_STEP    64
#define ANCHOR_OFFSET  320
#define GUARD_LOW      256
#define GUARD_HIGH     511
#define OVF_ENTRIES    256

#define EV_NONE        0
#define EV_ADD         1
#define EV_MODIFY      2
#define EV_DELETE      3
#define EV_EXECUTE     4
#define EV_CLEAR       5

#define BID            0
#define ASK            1

#define REC_TOP        1
#define REC_DELTA      2
#define REC_BEGIN      3
#define REC_LEVEL      4
#define REC_END        5

#define REG_ID           0x000
#define REG_VERSION      0x004
#define REG_STALE        0x00C
#define REG_ERR_STATUS   0x010
#define REG_OVF_LEVEL    0x028
#define REG_STASH_LEVEL  0x02C
#define REG_SCRUB_STATUS 0x030
#define REG_EPOCH_LO     0x034
#define REG_EPOCH_HI     0x038
#define REG_CNT_SLIDE    0x090
#define REG_CNT_SNAPSHOT 0x094
#define REG_SNAP_STATUS  0x024

#define ID_VALUE       0x53445742u
#define VERSION_VALUE  0x00010000u

/* -----------------------------------------------------------------------------
 * Model state
 * -------------------------------------------------------------------------- */
typedef struct {
  int64_t  key;
  uint32_t qty;
  uint32_t count;
} level_t;

/* Sorted by descending key, so the best level sits at the end */
typedef struct {
  level_t *items;
  int      size;
  int      capacity;
} level_list_t;

typedef struct {
  uint64_t id;
  int32_t  price;
  uint32_t qty;
  int32_t  place;
  int32_t  tag;
  uint8_t  side;
  uint8_t  used;
} order_t;

typedef struct {
  order_t *slots;
  uint32_t mask;
  int      size;
} order_map_t;

typedef struct {
  uint64_t id;
  uint8_t  valid;
  uint8_t  epoch;
  uint8_t  book;
} way_t;

typedef struct {
  int          armed;
  uint32_t     expected;
  int          stale;
  int          epoch;
  order_map_t  orders;
  level_list_t levels[NUM_SIDES];
  int          anchored[NUM_SIDES];
  int64_t      anchor[NUM_SIDES];
  int          ovf_levels[NUM_SIDES];
  int          logical_ovf;
} book_state_t;

typedef struct {
  book_state_t books[NUM_BOOKS];
  way_t        ways[NUM_HALVES][NUM_SETS][NUM_WAYS];
  way_t        stash[STASH_SIZE];
  uint32_t     err_count[NUM_ERRORS];
  uint32_t     err_status;
  uint32_t     cnt_events;
  uint32_t     cnt_records;
  uint32_t     cnt_add;
  uint32_t     cnt_modify;
  uint32_t     cnt_delete;
  uint32_t     cnt_execute;
  uint32_t     cnt_clear;
  uint32_t     cnt_slide;
  int          stash_high;
  int          ovf_used;
  int          ovf_high;
  uint32_t     ovf_losses;

  /* Book state of the last event as its record shows it, before its slide */
  int          record_ovf;
  int          record_levels[NUM_SIDES];

  /* Beat 0 of the last event taken with the order's side, kept for a modify,
   * delete or execute dropped by the stale or sequence check */
  int          order_top_valid;
  svBitVecVal  order_top[SDW_BEAT_WORDS];

  /* Anchor moves made by the last event, per side */
  int          slid[NUM_SIDES];
  int          slide_levels[NUM_SIDES];
  int64_t      slide_from[NUM_SIDES];
  int64_t      slide_to[NUM_SIDES];
} model_t;

typedef struct {
  int      type;
  int      book;
  int      side;
  uint64_t id;
  int32_t  price;
  uint32_t qty;
  uint32_t seq;
  uint64_t stamp;
} event_in_t;

typedef struct {
  int     side;
  int64_t key;
  int64_t dqty;
  int     dcount;
} change_t;

static model_t *model_main;
static int      sliding_on;

/* -----------------------------------------------------------------------------
 * Keys
 * -------------------------------------------------------------------------- */
static int64_t price_key(int side, int32_t price)
{
  return side == ASK ? (int64_t)price : -(int64_t)price;
}

static int32_t key_price(int side, int64_t key)
{
  return (int32_t)(side == ASK ? key : -key);
}

static int64_t floor_step(int64_t key)
{
  int64_t rem = key % ANCHOR_STEP;

  if (rem < 0)
    rem += ANCHOR_STEP;
  return key - rem;
}

/* -----------------------------------------------------------------------------
 * Order map
 * -------------------------------------------------------------------------- */
static uint32_t mix_id(uint64_t id)
{
  id ^= id >> 33;
  id *= 0xff51afd7ed558ccdull;
  id ^= id >> 33;
  id *= 0xc4ceb9fe1a85ec53ull;
  id ^= id >> 33;
  return (uint32_t)id;
}

static void map_init(order_map_t *map, uint32_t capacity)
{
  map->slots = (order_t *)calloc(capacity, sizeof(order_t));
  if (!map->slots) {
    fprintf(stderr, "sdw_model: out of memory\n");
    abort();
  }
  map->mask = capacity - 1;
  map->size = 0;
}

static void map_free(order_map_t *map)
{
  free(map->slots);
  map->slots = NULL;
  map->size  = 0;
}

static order_t *map_find(const order_map_t *map, uint64_t id)
{
  uint32_t index = mix_id(id) & map->mask;

  while (map->slots[index].used) {
    if (map->slots[index].id == id)
      return &map->slots[index];
    index = (index + 1) & map->mask;
  }
  return NULL;
}

static order_t *map_insert(order_map_t *map, uint64_t id);

static void map_grow(order_map_t *map)
{
  order_map_t old = *map;
  uint32_t    index;

  map_init(map, (old.mask + 1) * 2);
  for (index = 0; index <= old.mask; index++) {
    if (old.slots[index].used) {
      order_t *entry = map_insert(map, old.slots[index].id);
      *entry = old.slots[index];
    }
  }
  free(old.slots);
}

static order_t *map_insert(order_map_t *map, uint64_t id)
{
  uint32_t index;

  if ((uint32_t)(map->size + 1) * 2 > map->mask + 1)
    map_grow(map);

  index = mix_id(id) & map->mask;
  while (map->slots[index].used)
    index = (index + 1) & map->mask;

  memset(&map->slots[index], 0, sizeof(order_t));
  map->slots[index].id   = id;
  map->slots[index].used = 1;
  map->size++;
  return &map->slots[index];
}

/* Backward-shift removal keeps every probe chain unbroken without tombstones */
static void map_remove(order_map_t *map, order_t *entry)
{
  uint32_t hole = (uint32_t)(entry - map->slots);
  uint32_t next = hole;

  map->slots[hole].used = 0;
  map->size--;

  for (;;) {
    uint32_t home;

    next = (next + 1) & map->mask;
    if (!map->slots[next].used)
      break;

    home = mix_id(map->slots[next].id) & map->mask;
    if (((next - home) & map->mask) >= ((next - hole) & map->mask)) {
      map->slots[hole]      = map->slots[next];
      map->slots[next].used = 0;
      hole                  = next;
    }
  }
}

/* -----------------------------------------------------------------------------
 * Level lists
 * -------------------------------------------------------------------------- */
static int level_search(const level_list_t *list, int64_t key)
{
  int low  = 0;
  int high = list->size - 1;

  while (low <= high) {
    int middle = (low + high) / 2;

    if (list->items[middle].key == key)
      return middle;
    if (list->items[middle].key > key)
      low = middle + 1;
    else
      high = middle - 1;
  }
  return -low - 1;
}

static const level_t *level_best(const level_list_t *list)
{
  return list->size ? &list->items[list->size - 1] : NULL;
}

static const level_t *level_at(const level_list_t *list, int index)
{
  if (index < 0 || index >= list->size)
    return NULL;
  return &list->items[list->size - 1 - index];
}

/* Returns 1 when the quantity wrapped */
static int level_apply(level_list_t *list, int64_t key, int64_t dqty, int dcount)
{
  int     position = level_search(list, key);
  int64_t quantity;
  int     wrapped;

  if (position < 0) {
    position = -position - 1;
    if (list->size == list->capacity) {
      list->capacity = list->capacity ? list->capacity * 2 : 64;
      list->items    = (level_t *)realloc(list->items, (size_t)list->capacity * sizeof(level_t));
      if (!list->items) {
        fprintf(stderr, "sdw_model: out of memory\n");
        abort();
      }
    }
    memmove(&list->items[position + 1], &list->items[position],
            (size_t)(list->size - position) * sizeof(level_t));
    list->items[position].key   = key;
    list->items[position].qty   = 0;
    list->items[position].count = 0;
    list->size++;
  }

  quantity = (int64_t)list->items[position].qty + dqty;
  wrapped  = quantity < 0 || quantity > (int64_t)UINT32_MAX;
  list->items[position].qty = (uint32_t)quantity;
  list->items[position].count += (uint32_t)dcount;

  if (list->items[position].count == 0) {
    memmove(&list->items[position], &list->items[position + 1],
            (size_t)(list->size - position - 1) * sizeof(level_t));
    list->size--;
  }
  return wrapped;
}

/* -----------------------------------------------------------------------------
 * Order table placement
 * -------------------------------------------------------------------------- */
static unsigned fold_id(uint64_t value)
{
  return (unsigned)((value ^ (value >> 13) ^ (value >> 26) ^ (value >> 39) ^ (value >> 52)) & 0x1FFF);
}

static void order_hash(int book, uint64_t id, unsigned *set0, unsigned *set1)
{
  uint64_t mixed    = id ^ (id << 23) ^ (id >> 17);
  unsigned reversed = ((book & 1) << 3) | ((book & 2) << 1) | ((book & 4) >> 1) | ((book & 8) >> 3);

  *set0 = fold_id(id) ^ ((unsigned)(book & 15) << 9);
  *set1 = fold_id(mixed) ^ (reversed << 9) ^ 0x1A5B;
}

/* Ways of a stale book are free, as those of an old epoch are */
static int way_live(const model_t *model, const way_t *way)
{
  const book_state_t *owner = &model->books[way->book];

  return way->valid && way->epoch == owner->epoch && !owner->stale;
}

/* Returns the place code for a new order, or -1 when sets and stash are full */
static int order_place(const model_t *model, int book, uint64_t id)
{
  unsigned set[NUM_HALVES];
  int      live[NUM_HALVES] = {0, 0};
  int      half;
  int      way;
  int      entry;

  order_hash(book, id, &set[0], &set[1]);
  for (half = 0; half < NUM_HALVES; half++)
    for (way = 0; way < NUM_WAYS; way++)
      live[half] += way_live(model, &model->ways[half][set[half]][way]);

  if (live[0] < NUM_WAYS || live[1] < NUM_WAYS) {
    half = live[1] < live[0] ? 1 : 0;
    for (way = 0; way < NUM_WAYS; way++)
      if (!way_live(model, &model->ways[half][set[half]][way]))
        return (half * NUM_SETS + (int)set[half]) * NUM_WAYS + way;
  }

  for (entry = 0; entry < STASH_SIZE; entry++)
    if (!way_live(model, &model->stash[entry]))
      return PLACE_STASH + entry;
  return -1;
}

static way_t *place_way(model_t *model, int place)
{
  if (place >= PLACE_STASH)
    return &model->stash[place - PLACE_STASH];
  return &model->ways[place / (NUM_SETS * NUM_WAYS)][(place / NUM_WAYS) % NUM_SETS][place % NUM_WAYS];
}

static int stash_live(const model_t *model)
{
  int entry;
  int live = 0;

  for (entry = 0; entry < STASH_SIZE; entry++)
    live += way_live(model, &model->stash[entry]);
  return live;
}

/* -----------------------------------------------------------------------------
 * Reset and clear
 * -------------------------------------------------------------------------- */
static void model_release(model_t *model)
{
  int book;
  int side;

  for (book = 0; book < NUM_BOOKS; book++) {
    map_free(&model->books[book].orders);
    for (side = 0; side < NUM_SIDES; side++)
      free(model->books[book].levels[side].items);
  }
}

static void model_init(model_t *model)
{
  int book;

  memset(model, 0, sizeof(*model));
  for (book = 0; book < NUM_BOOKS; book++)
    map_init(&model->books[book].orders, 64);
}

static model_t *model_create(void)
{
  model_t *model = (model_t *)malloc(sizeof(model_t));

  if (!model) {
    fprintf(stderr, "sdw_model: out of memory\n");
    abort();
  }
  model_init(model);
  return model;
}

/* The ways of a cleared book are dropped here at once. The scrubber and the
 * clear wait give the block the same result, so an epoch that wraps back to an
 * old value never revives a way. */
static void book_forget_ways(model_t *model, int book)
{
  way_t *way  = &model->ways[0][0][0];
  way_t *last = way + NUM_HALVES * NUM_SETS * NUM_WAYS;
  int    entry;

  for (; way < last; way++)
    if (way->valid && way->book == book)
      way->valid = 0;
  for (entry = 0; entry < STASH_SIZE; entry++)
    if (model->stash[entry].valid && model->stash[entry].book == book)
      model->stash[entry].valid = 0;
}

static void book_clear(model_t *model, int book)
{
  book_state_t *state = &model->books[book];
  int           side;

  map_free(&state->orders);
  map_init(&state->orders, 64);
  book_forget_ways(model, book);
  for (side = 0; side < NUM_SIDES; side++) {
    model->ovf_used         -= state->ovf_levels[side];
    state->ovf_levels[side]  = 0;
    state->levels[side].size = 0;
    state->anchored[side]    = 0;
  }
  state->stale = 0;
  state->armed = 0;
  state->epoch = (state->epoch + 1) & 15;
}

/* -----------------------------------------------------------------------------
 * Event processing
 * -------------------------------------------------------------------------- */
static void decode_beat(const svBitVecVal *beat, event_in_t *event)
{
  event->type  = (int)(beat[0] & 7);
  event->book  = (int)((beat[0] >> 8) & 15);
  event->side  = (int)((beat[0] >> 16) & 1);
  event->id    = (uint64_t)beat[1] | ((uint64_t)beat[2] << 32);
  event->price = (int32_t)beat[3];
  event->qty   = beat[4];
  event->seq   = beat[5];
  event->stamp = (uint64_t)beat[6] | ((uint64_t)beat[7] << 32);
}

static int window_holds(const book_state_t *state, int side, int64_t key)
{
  if (!state->anchored[side])
    return 1;
  return key >= state->anchor[side] && key <= state->anchor[side] + WINDOW_KEYS - 1;
}

/* -----------------------------------------------------------------------------
 * Anchor sliding and overflow
 * -------------------------------------------------------------------------- */
static int64_t window_end(const book_state_t *state, int side)
{
  return state->anchor[side] + WINDOW_KEYS - 1;
}

/* Returns 1 when the change needed a new overflow entry and found none */
static int sliding_change(model_t *model, book_state_t *state, const change_t *change, int *wrap)
{
  level_list_t *list = &state->levels[change->side];
  int           deep;

  if (!state->anchored[change->side]) {
    state->anchored[change->side] = 1;
    state->anchor[change->side]   = floor_step(change->key) - ANCHOR_OFFSET;
  }

  deep = change->key > window_end(state, change->side);
  if (deep && level_search(list, change->key) < 0) {
    if (model->ovf_used >= OVF_ENTRIES)
      return 1;
    model->ovf_used++;
    state->ovf_levels[change->side]++;
  }

  *wrap |= level_apply(list, change->key, change->dqty, change->dcount);
  if (deep && level_search(list, change->key) < 0) {
    model->ovf_used--;
    state->ovf_levels[change->side]--;
  }
  return 0;
}

/* Levels leave the window deepest first, so when the store runs out the
 * shallowest of them are the ones lost. Returns 1 when a level was lost. */
static int sliding_anchor(model_t *model, book_state_t *state, int side)
{
  level_list_t *list = &state->levels[side];
  int64_t       touch;
  int64_t       target;
  int64_t       old_end;
  int64_t       new_end;
  int           index = 0;
  int           lost  = 0;

  if (list->size == 0) {
    state->anchored[side] = 0;
    return 0;
  }

  touch = level_best(list)->key;
  if (touch >= state->anchor[side] + GUARD_LOW && touch <= state->anchor[side] + GUARD_HIGH)
    return 0;

  target  = floor_step(touch) - ANCHOR_OFFSET;
  old_end = window_end(state, side);
  new_end = target + WINDOW_KEYS - 1;

  model->slid[side]         = 1;
  model->slide_levels[side] = 0;
  model->slide_from[side]   = state->anchor[side];
  model->slide_to[side]     = target;

  /* Spill, deepest first */
  while (target < state->anchor[side] && index < list->size) {
    int64_t key = list->items[index].key;

    if (key <= new_end)
      break;
    if (key > old_end) {
      index++;
      continue;
    }
    model->slide_levels[side]++;
    if (model->ovf_used < OVF_ENTRIES) {
      model->ovf_used++;
      state->ovf_levels[side]++;
      index++;
    } else {
      memmove(&list->items[index], &list->items[index + 1],
              (size_t)(list->size - index - 1) * sizeof(level_t));
      list->size--;
      lost = 1;
    }
  }

  /* Restore */
  for (index = 0; target > state->anchor[side] && index < list->size; index++) {
    int64_t key = list->items[index].key;

    if (key > old_end && key <= new_end) {
      model->ovf_used--;
      state->ovf_levels[side]--;
      model->slide_levels[side]++;
    }
  }

  state->anchor[side] = target;
  model->cnt_slide++;
  return lost;
}

static int order_event(model_t *model, const event_in_t *event, int *event_side,
                       change_t *changes, int *num_changes, int *rejected, int *slide_side)
{
  book_state_t *state = &model->books[event->book];
  order_t      *order = map_find(&state->orders, event->id);
  int           place = -1;
  int           over  = 0;
  int           outside = 0;
  int           wrap  = 0;
  int           lost  = 0;
  int           side;
  int           index;

  *num_changes = 0;
  *rejected    = 1;
  *slide_side  = -1;

  /* Table lookup and quantity checks */
  switch (event->type) {
  case EV_ADD:
    if (order)
      return SDW_ERR_DUP_ADD;
    if (event->qty == 0)
      return SDW_ERR_ZERO_QTY;
    place = order_place(model, event->book, event->id);
    if (place < 0)
      return SDW_ERR_STASH_FULL;
    changes[0].side   = event->side;
    changes[0].key    = price_key(event->side, event->price);
    changes[0].dqty   = event->qty;
    changes[0].dcount = 1;
    *num_changes      = 1;
    break;

  case EV_MODIFY:
    if (!order)
      return SDW_ERR_UNKNOWN;
    *event_side = order->side;
    if (event->qty == 0)
      return SDW_ERR_ZERO_QTY;
    changes[0].side = order->side;
    changes[0].key  = price_key(order->side, order->price);
    if (event->price == order->price) {
      changes[0].dqty   = (int64_t)event->qty - (int64_t)order->qty;
      changes[0].dcount = 0;
      *num_changes      = 1;
    } else {
      changes[0].dqty   = -(int64_t)order->qty;
      changes[0].dcount = -1;
      changes[1].side   = order->side;
      changes[1].key    = price_key(order->side, event->price);
      changes[1].dqty   = event->qty;
      changes[1].dcount = 1;
      *num_changes      = 2;
    }
    break;

  case EV_DELETE:
    if (!order)
      return SDW_ERR_UNKNOWN;
    *event_side       = order->side;
    changes[0].side   = order->side;
    changes[0].key    = price_key(order->side, order->price);
    changes[0].dqty   = -(int64_t)order->qty;
    changes[0].dcount = -1;
    *num_changes      = 1;
    break;

  case EV_EXECUTE:
    if (!order)
      return SDW_ERR_UNKNOWN;
    *event_side = order->side;
    if (event->qty == 0)
      return SDW_ERR_ZERO_QTY;
    changes[0].side = order->side;
    changes[0].key  = price_key(order->side, order->price);
    if (event->qty < order->qty) {
      changes[0].dqty   = -(int64_t)event->qty;
      changes[0].dcount = 0;
    } else {
      changes[0].dqty   = -(int64_t)order->qty;
      changes[0].dcount = -1;
      over              = event->qty > order->qty;
    }
    *num_changes = 1;
    break;

  default:
    return SDW_ERR_TYPE;
  }

  /* Window against the anchors before the event. A dropped add or modify
   * still leaves its order-table entry. */
  for (index = 0; index < *num_changes && !sliding_on; index++)
    if (!window_holds(state, changes[index].side, changes[index].key))
      outside = 1;

  /* Level changes */
  *rejected = outside;
  side      = changes[0].side;
  for (index = 0; index < *num_changes && sliding_on; index++)
    lost |= sliding_change(model, state, &changes[index], &wrap);
  if (sliding_on)
    *slide_side = side;

  for (index = 0; index < *num_changes && !outside && !sliding_on; index++) {
    if (!state->anchored[side]) {
      state->anchored[side] = 1;
      state->anchor[side]   = floor_step(changes[index].key) - ANCHOR_OFFSET;
    }
    wrap |= level_apply(&state->levels[side], changes[index].key, changes[index].dqty,
                        changes[index].dcount);
  }
  if (!outside && !sliding_on && state->levels[side].size == 0)
    state->anchored[side] = 0;

  /* Order table update */
  switch (event->type) {
  case EV_ADD: {
    way_t *way = place_way(model, place);

    way->valid = 1;
    way->epoch = (uint8_t)state->epoch;
    way->book  = (uint8_t)event->book;
    way->id    = event->id;
    order        = map_insert(&state->orders, event->id);
    order->side  = (uint8_t)event->side;
    order->price = event->price;
    order->qty   = event->qty;
    order->place = place;
    model->cnt_add += !outside;
    break;
  }

  case EV_MODIFY:
    order->price = event->price;
    order->qty   = event->qty;
    model->cnt_modify += !outside;
    break;

  case EV_DELETE:
    place_way(model, order->place)->valid = 0;
    map_remove(&state->orders, order);
    model->cnt_delete++;
    break;

  case EV_EXECUTE:
    if (event->qty < order->qty) {
      order->qty -= event->qty;
    } else {
      place_way(model, order->place)->valid = 0;
      map_remove(&state->orders, order);
    }
    model->cnt_execute++;
    break;
  }

  if (outside)
    return SDW_ERR_WINDOW;
  if (over)
    return SDW_ERR_OVER_EXEC;
  if (wrap)
    return SDW_ERR_QTY_OVF;
  if (lost) {
    model->ovf_losses++;
    return SDW_ERR_OVF_FULL;
  }
  return 0;
}

static void pack_top(const model_t *model, const event_in_t *event, int event_side, int rejected,
                     svBitVecVal *record)
{
  const book_state_t *state = &model->books[event->book];
  const level_t      *bid   = level_best(&state->levels[BID]);
  const level_t      *ask   = level_best(&state->levels[ASK]);
  const level_t      *best  = level_best(&state->levels[event_side]);
  int32_t             bid_price = bid ? key_price(BID, bid->key) : 0;
  int32_t             ask_price = ask ? key_price(ASK, ask->key) : 0;
  int                 crossed   = bid && ask && bid_price >= ask_price;

  record[0] = REC_TOP | ((uint32_t)event->type << 3) | ((uint32_t)event_side << 6) |
              ((uint32_t)event->book << 7) | ((uint32_t)(state->stale != 0) << 11) |
              ((uint32_t)crossed << 12) | ((uint32_t)rejected << 13) |
              ((uint32_t)(bid != NULL) << 14) | ((uint32_t)(ask != NULL) << 15) |
              ((best ? best->count & 0xFFFF : 0) << 16);
  record[1] = event->seq;
  record[2] = (uint32_t)event->stamp;
  record[3] = (uint32_t)(event->stamp >> 32);
  record[4] = (uint32_t)bid_price;
  record[5] = bid ? bid->qty : 0;
  record[6] = (uint32_t)ask_price;
  record[7] = ask ? ask->qty : 0;
}

/* Returns the number of levels listed, 0 when no delta beat is sent */
static int pack_delta(const model_t *model, const event_in_t *event, int event_side,
                      const change_t *changes, int num_changes, svBitVecVal *record)
{
  const level_list_t *list   = &model->books[event->book].levels[event_side];
  const level_t      *best   = level_best(list);
  int                 listed = 0;
  int                 index;

  memset(record, 0, SDW_BEAT_WORDS * sizeof(svBitVecVal));
  for (index = 0; index < num_changes; index++) {
    int      position;
    uint32_t qty   = 0;
    uint32_t count = 0;

    if (best && changes[index].key == best->key)
      continue;

    position = level_search(list, changes[index].key);
    if (position >= 0) {
      qty   = list->items[position].qty;
      count = list->items[position].count & 0xFFFF;
    }
    record[2 + 3 * listed] = (uint32_t)key_price(event_side, changes[index].key);
    record[3 + 3 * listed] = qty;
    record[4 + 3 * listed] = count;
    listed++;
  }

  record[0] = REC_DELTA | ((uint32_t)listed << 3) | ((uint32_t)event_side << 5) |
              ((uint32_t)event->book << 6);
  record[1] = event->seq;
  return listed;
}

/* Side of the order a dropped modify, delete or execute names, or -1. A stale
 * book keeps its orders until a clear. */
static int dropped_order_side(const book_state_t *state, const event_in_t *event)
{
  const order_t *order;

  if (event->type != EV_MODIFY && event->type != EV_DELETE && event->type != EV_EXECUTE)
    return -1;
  order = map_find(&state->orders, event->id);
  return order ? order->side : -1;
}

static int model_apply(model_t *model, const svBitVecVal *beat, svBitVecVal *rec0, svBitVecVal *rec1)
{
  event_in_t    event;
  book_state_t *state;
  change_t      changes[2];
  int           num_changes = 0;
  int           event_side;
  int           rejected = 0;
  int           error    = 0;
  int           beats    = 1;
  int           slide_side = -1;
  int           stale_drop;
  int           order_side = -1;
  int           logical  = 0;
  int           stash;
  int           book;
  int           side;

  decode_beat(beat, &event);
  state      = &model->books[event.book];
  event_side = event.side;
  model->slid[BID] = 0;
  model->slid[ASK] = 0;
  model->cnt_events++;
  model->cnt_records++;
  stale_drop = event.type != EV_CLEAR && state->stale;

  /* Clear, stale, sequence, type, then table checks */
  if (event.type == EV_CLEAR) {
    book_clear(model, event.book);
    model->cnt_clear++;
  } else if (state->stale) {
    rejected = 1;
  } else {
    if (!state->armed) {
      state->armed    = 1;
      state->expected = event.seq;
    }
    if (event.seq != state->expected) {
      rejected = 1;
      error    = SDW_ERR_SEQ_GAP;
    } else {
      state->expected = event.seq + 1;
      error = order_event(model, &event, &event_side, changes, &num_changes, &rejected, &slide_side);
    }
  }

  /* A drop by the stale or sequence check may show the order's side */
  if (stale_drop || error == SDW_ERR_SEQ_GAP)
    order_side = dropped_order_side(state, &event);

  if (error) {
    model->err_count[error]++;
    model->err_status |= 1u << error;
    if (error != SDW_ERR_TYPE)
      state->stale = 1;
  }

  /* Records */
  pack_top(model, &event, event_side, rejected, rec0);
  model->order_top_valid = order_side >= 0;
  if (order_side >= 0)
    pack_top(model, &event, order_side, rejected, model->order_top);
  if (rejected || pack_delta(model, &event, event_side, changes, num_changes, rec1) == 0)
    memset(rec1, 0, SDW_BEAT_WORDS * sizeof(svBitVecVal));
  else
    beats = 2;

  /* Overflow levels as the record stands */
  state->logical_ovf = state->ovf_levels[BID] + state->ovf_levels[ASK];
  model->record_ovf  = state->logical_ovf;
  for (side = 0; side < NUM_SIDES; side++)
    model->record_levels[side] = state->levels[side].size;
  for (book = 0; book < NUM_BOOKS; book++)
    logical += model->books[book].logical_ovf;
  if (logical > model->ovf_high)
    model->ovf_high = logical;

  /* The slide lands after the record and raises its own ERR_OVF_FULL when it
     loses a level, so the book's next record is only a stale drop */
  if (slide_side >= 0 && sliding_anchor(model, state, slide_side)) {
    model->err_count[SDW_ERR_OVF_FULL]++;
    model->err_status |= 1u << SDW_ERR_OVF_FULL;
    state->stale = 1;
    model->ovf_losses++;
  }

  stash = stash_live(model);
  if (stash > model->stash_high)
    model->stash_high = stash;
  return beats;
}

/* -----------------------------------------------------------------------------
 * Audit
 * -------------------------------------------------------------------------- */
static int audit_fault(int faults, const char *text, int book, long long value)
{
  if (faults < 10)
    fprintf(stderr, "sdw_model audit: %s (book %d, value %lld)\n", text, book, value);
  return faults + 1;
}

static int model_audit(const model_t *model)
{
  int faults   = 0;
  int ovf_used = 0;
  int book;
  int live_ways[NUM_BOOKS] = {0};
  int half;
  int set;
  int way;

  /* Live ways per book */
  for (half = 0; half < NUM_HALVES; half++)
    for (set = 0; set < NUM_SETS; set++)
      for (way = 0; way < NUM_WAYS; way++)
        if (way_live(model, &model->ways[half][set][way]))
          live_ways[model->ways[half][set][way].book]++;
  for (way = 0; way < STASH_SIZE; way++)
    if (way_live(model, &model->stash[way]))
      live_ways[model->stash[way].book]++;

  for (book = 0; book < NUM_BOOKS; book++) {
    const book_state_t *state = &model->books[book];
    uint64_t           *sums[NUM_SIDES];
    uint32_t           *counts[NUM_SIDES];
    uint32_t            slot;
    int                 side;
    int                 index;

    if (state->stale && live_ways[book] != 0)
      faults = audit_fault(faults, "live ways of a stale book", book, live_ways[book]);
    else if (!state->stale && live_ways[book] != state->orders.size)
      faults = audit_fault(faults, "live ways differ from order map", book, live_ways[book]);

    for (side = 0; side < NUM_SIDES; side++) {
      const level_list_t *list = &state->levels[side];

      sums[side]   = (uint64_t *)calloc((size_t)list->size + 1, sizeof(uint64_t));
      counts[side] = (uint32_t *)calloc((size_t)list->size + 1, sizeof(uint32_t));
      int                 deep = 0;

      if (state->anchored[side] != (list->size > 0))
        faults = audit_fault(faults, "anchor present without levels", book, side);
      for (index = 0; index < list->size; index++) {
        if (index > 0 && list->items[index - 1].key <= list->items[index].key)
          faults = audit_fault(faults, "levels out of order", book, list->items[index].key);
        if (list->items[index].count == 0)
          faults = audit_fault(faults, "empty level kept", book, list->items[index].key);
        if (sliding_on && list->items[index].key < state->anchor[side])
          faults = audit_fault(faults, "level better than window", book, list->items[index].key);
        else if (sliding_on)
          deep += list->items[index].key > window_end(state, side);
        else if (!window_holds(state, side, list->items[index].key))
          faults = audit_fault(faults, "level outside window", book, list->items[index].key);
      }

      /* Overflow levels and touch position */
      if (deep != state->ovf_levels[side])
        faults = audit_fault(faults, "overflow level count differs", book, deep);
      ovf_used += state->ovf_levels[side];
      if (sliding_on && list->size > 0 &&
          (level_best(list)->key < state->anchor[side] + GUARD_LOW ||
           level_best(list)->key > state->anchor[side] + GUARD_HIGH))
        faults = audit_fault(faults, "touch outside guard band", book, level_best(list)->key);
    }

    /* Orders against the table and the levels */
    for (slot = 0; slot <= state->orders.mask; slot++) {
      const order_t *order = &state->orders.slots[slot];
      const way_t   *entry;
      int            position;

      if (!order->used)
        continue;
      entry = place_way((model_t *)model, order->place);
      if (!state->stale && (!way_live(model, entry) || entry->book != book || entry->id != order->id))
        faults = audit_fault(faults, "order not at its place", book, (long long)order->id);
      position = level_search(&state->levels[order->side], price_key(order->side, order->price));
      if (position < 0 && state->stale)
        continue;
      if (position < 0) {
        faults = audit_fault(faults, "order without level", book, (long long)order->id);
        continue;
      }
      sums[order->side][position] += order->qty;
      counts[order->side][position]++;
    }

    /* A stale book keeps what its last error left and holds no live way */
    for (side = 0; side < NUM_SIDES; side++) {
      const level_list_t *list = &state->levels[side];

      for (index = 0; index < list->size && !state->stale; index++) {
        if ((uint32_t)sums[side][index] != list->items[index].qty)
          faults = audit_fault(faults, "level quantity differs from orders", book, list->items[index].key);
        if (counts[side][index] != list->items[index].count)
          faults = audit_fault(faults, "level count differs from orders", book, list->items[index].key);
      }
      free(sums[side]);
      free(counts[side]);
    }
  }

  if (ovf_used != model->ovf_used || ovf_used > OVF_ENTRIES)
    faults = audit_fault(faults, "overflow occupancy differs", -1, model->ovf_used);
  return faults;
}

/* -----------------------------------------------------------------------------
 * Model API
 * -------------------------------------------------------------------------- */
static void gen_restart(void);

static model_t *model_get(void)
{
  if (!model_main)
    model_main = model_create();
  return model_main;
}

void sdw_model_reset(void)
{
  model_t *model = model_get();

  model_release(model);
  model_init(model);
  gen_restart();
}

int sdw_model_apply(const svBitVecVal *beat, svBitVecVal *rec0, svBitVecVal *rec1)
{
  return model_apply(model_get(), beat, rec0, rec1);
}

int sdw_model_stale(int book)
{
  return model_get()->books[book & 15].stale;
}

int sdw_model_epoch(int book)
{
  return model_get()->books[book & 15].epoch;
}

unsigned sdw_model_err_count(int bit)
{
  if (bit < 0 || bit >= NUM_ERRORS)
    return 0;
  return model_get()->err_count[bit];
}

unsigned sdw_model_err_status(void)
{
  return model_get()->err_status;
}

unsigned sdw_model_counter(int offset)
{
  const model_t *model = model_get();
  unsigned       value = 0;
  int            book;

  switch (offset) {
  case REG_ID:
    return ID_VALUE;
  case REG_VERSION:
    return VERSION_VALUE;
  case REG_STALE:
    for (book = 0; book < NUM_BOOKS; book++)
      value |= (unsigned)(model->books[book].stale != 0) << book;
    return value;
  case REG_ERR_STATUS:
    return model->err_status;
  case REG_STASH_LEVEL:
    return (unsigned)stash_live(model) | ((unsigned)model->stash_high << 16);
  case REG_EPOCH_LO:
  case REG_EPOCH_HI:
    for (book = 0; book < 8; book++)
      value |= (unsigned)model->books[book + (offset == REG_EPOCH_HI ? 8 : 0)].epoch << (4 * book);
    return value;
  case SDW_CNT_EVENTS:
    return model->cnt_events;
  case SDW_CNT_RECORDS:
    return model->cnt_records;
  case SDW_CNT_ADD:
    return model->cnt_add;
  case SDW_CNT_MODIFY:
    return model->cnt_modify;
  case SDW_CNT_DELETE:
    return model->cnt_delete;
  case SDW_CNT_EXECUTE:
    return model->cnt_execute;
  case SDW_CNT_CLEAR:
    return model->cnt_clear;
  case REG_OVF_LEVEL:
    if (!sliding_on)
      return 0;
    return (unsigned)model->ovf_used | ((unsigned)(model->ovf_high > 511 ? 511 : model->ovf_high) << 16);
  case REG_CNT_SLIDE:
    return sliding_on ? model->cnt_slide : 0;
  case REG_SNAP_STATUS:
  case REG_CNT_SNAPSHOT:
    /* Walks are started through APB, which the model does not see. The
       snapshot test checks both registers against the walks it starts. */
    return SDW_UNMODELED;
  case REG_SCRUB_STATUS:
    /* Completed scrubber passes depend on timing */
    return SDW_UNMODELED;
  default:
    break;
  }

  if (offset >= SDW_CNT_ERR_BASE + 4 && offset < SDW_CNT_ERR_BASE + 4 * NUM_ERRORS && (offset & 3) == 0)
    return model->err_count[(offset - SDW_CNT_ERR_BASE) / 4];
  return SDW_UNMODELED;
}

int sdw_model_level_count(int book, int side)
{
  return model_get()->books[book & 15].levels[side & 1].size;
}

void sdw_model_level(int book, int side, int index, int *price, unsigned *qty, unsigned *count)
{
  const level_t *level = level_at(&model_get()->books[book & 15].levels[side & 1], index);

  *price = level ? key_price(side & 1, level->key) : 0;
  *qty   = level ? level->qty : 0;
  *count = level ? level->count : 0;
}

int sdw_model_anchor(int book, int side, long long *anchor)
{
  const book_state_t *state = &model_get()->books[book & 15];

  *anchor = state->anchored[side & 1] ? state->anchor[side & 1] : 0;
  return state->anchored[side & 1];
}

int sdw_model_live_orders(void)
{
  const model_t *model = model_get();
  int            total = 0;
  int            book;

  for (book = 0; book < NUM_BOOKS; book++)
    if (!model->books[book].stale)
      total += model->books[book].orders.size;
  return total;
}

void sdw_model_err_clear(unsigned mask)
{
  model_get()->err_status &= ~mask;
}

void sdw_model_counter_clear(void)
{
  model_t *model = model_get();

  memset(model->err_count, 0, sizeof(model->err_count));
  model->cnt_events  = 0;
  model->cnt_records = 0;
  model->cnt_add     = 0;
  model->cnt_modify  = 0;
  model->cnt_delete  = 0;
  model->cnt_execute = 0;
  model->cnt_clear   = 0;
  model->cnt_slide   = 0;
}

int sdw_model_audit(void)
{
  return model_audit(model_get());
}

void sdw_model_hash(int book, unsigned long long order_id, unsigned *set0, unsigned *set1)
{
  order_hash(book, (uint64_t)order_id, set0, set1);
}

void sdw_model_set_sliding(int on)
{
  sliding_on = on != 0;
}

int sdw_model_sliding(void)
{
  return sliding_on;
}

int sdw_model_ovf_occupancy(void)
{
  return model_get()->ovf_used;
}

int sdw_model_ovf_high_water(void)
{
  return model_get()->ovf_high;
}

int sdw_model_ovf_levels(int book, int side)
{
  return model_get()->books[book & 15].ovf_levels[side & 1];
}

unsigned sdw_model_slides(void)
{
  return model_get()->cnt_slide;
}

int sdw_model_record_ovf(void)
{
  return model_get()->record_ovf;
}

int sdw_model_record_levels(int side)
{
  return model_get()->record_levels[side & 1];
}

int sdw_model_order_top(svBitVecVal *rec0)
{
  const model_t *model = model_get();

  if (model->order_top_valid)
    memcpy(rec0, model->order_top, sizeof(model->order_top));
  else
    memset(rec0, 0, sizeof(model->order_top));
  return model->order_top_valid;
}

int sdw_model_last_slide(int side, int *levels, long long *from, long long *to)
{
  const model_t *model = model_get();

  side &= 1;
  *levels = model->slid[side] ? model->slide_levels[side] : 0;
  *from   = model->slid[side] ? model->slide_from[side] : 0;
  *to     = model->slid[side] ? model->slide_to[side] : 0;
  return model->slid[side];
}

/* =============================================================================
 * Consumer book
 * ============================================================================= */

typedef struct {
  int64_t  key;
  uint32_t qty;
  uint32_t count;
  int      known;
} consumer_level_t;

/* Sorted by ascending key, best first */
typedef struct {
  consumer_level_t *items;
  int               size;
  int               capacity;
} consumer_side_t;

typedef struct {
  consumer_side_t sides[NUM_BOOKS][NUM_SIDES];
  uint32_t        last_seq[NUM_BOOKS];

  /* Walk in progress */
  int             walking;
  int             walk_book;
  int             walk_sent[NUM_SIDES];
  int64_t         walk_key[NUM_SIDES];

  /* Beat 0 waiting for its delta */
  int             top_open;
  int             top_book;
  int             top_side;
  uint32_t        top_seq;
} consumer_t;

static consumer_t consumer;

static uint32_t beat_field(const svBitVecVal *beat, int lsb, int width)
{
  uint64_t pair = (uint64_t)beat[lsb / 32];

  if (lsb / 32 + 1 < SDW_BEAT_WORDS)
    pair |= (uint64_t)beat[lsb / 32 + 1] << 32;
  pair >>= lsb % 32;
  return width == 32 ? (uint32_t)pair : (uint32_t)pair & ((1u << width) - 1);
}

/* 1 when every bit outside the listed fields is 0 */
static int beat_clean(const svBitVecVal *beat, const int *fields, int num_fields)
{
  svBitVecVal mask[SDW_BEAT_WORDS];
  int         index;
  int         bit;

  memset(mask, 0, sizeof(mask));
  for (index = 0; index < num_fields; index++)
    for (bit = fields[2 * index]; bit < fields[2 * index] + fields[2 * index + 1]; bit++)
      mask[bit / 32] |= 1u << (bit % 32);
  for (index = 0; index < SDW_BEAT_WORDS; index++)
    if (beat[index] & ~mask[index])
      return 0;
  return 1;
}

static int consumer_search(const consumer_side_t *list, int64_t key)
{
  int low  = 0;
  int high = list->size - 1;

  while (low <= high) {
    int middle = (low + high) / 2;

    if (list->items[middle].key == key)
      return middle;
    if (list->items[middle].key < key)
      low = middle + 1;
    else
      high = middle - 1;
  }
  return -low - 1;
}

/* A count of -1 keeps the count already held, or marks it unknown for a new level */
static void consumer_set(int book, int side, int32_t price, uint32_t qty, int64_t count)
{
  consumer_side_t  *list     = &consumer.sides[book][side];
  int64_t           key      = price_key(side, price);
  int               position = consumer_search(list, key);
  consumer_level_t *level;

  if (count == 0) {
    if (position >= 0) {
      memmove(&list->items[position], &list->items[position + 1],
              (size_t)(list->size - position - 1) * sizeof(consumer_level_t));
      list->size--;
    }
    return;
  }

  if (position < 0) {
    position = -position - 1;
    if (list->size == list->capacity) {
      list->capacity = list->capacity ? list->capacity * 2 : 64;
      list->items    = (consumer_level_t *)realloc(list->items, (size_t)list->capacity * sizeof(consumer_level_t));
      if (!list->items) {
        fprintf(stderr, "sdw_consumer: out of memory\n");
        abort();
      }
    }
    memmove(&list->items[position + 1], &list->items[position],
            (size_t)(list->size - position) * sizeof(consumer_level_t));
    list->size++;
    list->items[position].key   = key;
    list->items[position].count = 0;
    list->items[position].known = 0;
  }

  level      = &list->items[position];
  level->qty = qty;
  if (count > 0) {
    level->count = (uint32_t)count;
    level->known = 1;
  }
}

static int consumer_top(const svBitVecVal *beat)
{
  int      type       = (int)beat_field(beat, 3, 3);
  int      side       = (int)beat_field(beat, 6, 1);
  int      book       = (int)beat_field(beat, 7, 4);
  int      valid[2]   = {(int)beat_field(beat, 14, 1), (int)beat_field(beat, 15, 1)};
  uint32_t best_count = beat_field(beat, 16, 16);
  int32_t  price[2]   = {(int32_t)beat[4], (int32_t)beat[6]};
  uint32_t qty[2]     = {beat[5], beat[7]};
  int      other;

  if ((!valid[BID] && (price[BID] || qty[BID])) || (!valid[ASK] && (price[ASK] || qty[ASK])))
    return SDW_BEAT_BAD_FIELD;
  if (valid[side] ? best_count == 0 : best_count != 0)
    return SDW_BEAT_BAD_FIELD;

  consumer.last_seq[book] = beat[1];
  consumer.top_open       = 1;
  consumer.top_book       = book;
  consumer.top_side       = side;
  consumer.top_seq        = beat[1];

  if (type == EV_CLEAR) {
    consumer.sides[book][BID].size = 0;
    consumer.sides[book][ASK].size = 0;
    return SDW_BEAT_OK;
  }

  /* Beat 0 carries no count for the other side, so none is invented */
  if (valid[side])
    consumer_set(book, side, price[side], qty[side], best_count);
  other = side ^ 1;
  if (valid[other])
    consumer_set(book, other, price[other], qty[other], -1);
  return SDW_BEAT_OK;
}

static int consumer_delta(const svBitVecVal *beat)
{
  static const int fields[] = {0, 10, 32, 112, 160, 80};
  int              levels   = (int)beat_field(beat, 3, 2);
  int              side     = (int)beat_field(beat, 5, 1);
  int              book     = (int)beat_field(beat, 6, 4);
  int              index;

  if (!beat_clean(beat, fields, 3))
    return SDW_BEAT_BAD_RESERVED;
  if (levels < 1 || levels > 2)
    return SDW_BEAT_BAD_FIELD;
  if (levels == 1 && (beat[5] || beat[6] || beat[7]))
    return SDW_BEAT_BAD_FIELD;
  for (index = 0; index < levels; index++)
    if (beat_field(beat, 128 + 96 * index, 16) == 0 && beat[3 + 3 * index] != 0)
      return SDW_BEAT_BAD_FIELD;
  if (!consumer.top_open || consumer.top_book != book || consumer.top_side != side || consumer.top_seq != beat[1])
    return SDW_BEAT_BAD_ORDER;

  consumer.top_open = 0;
  for (index = 0; index < levels; index++)
    consumer_set(book, side, (int32_t)beat[2 + 3 * index], beat[3 + 3 * index],
                 beat_field(beat, 128 + 96 * index, 16));
  return SDW_BEAT_OK;
}

static int consumer_snapshot(const svBitVecVal *beat, int kind)
{
  static const int begin_fields[] = {0, 3, 7, 4, 32, 32};
  static const int level_fields[] = {0, 3, 6, 5, 16, 96};
  static const int end_fields[]   = {0, 3, 7, 4, 32, 32, 96, 32};
  int              book = (int)beat_field(beat, 7, 4);
  int              side = (int)beat_field(beat, 6, 1);
  int64_t          key;

  switch (kind) {
  case REC_BEGIN:
    if (!beat_clean(beat, begin_fields, 3))
      return SDW_BEAT_BAD_RESERVED;
    if (consumer.walking)
      return SDW_BEAT_BAD_ORDER;
    if (beat[1] != consumer.last_seq[book])
      return SDW_BEAT_BAD_FIELD;
    consumer.walking      = 1;
    consumer.walk_book    = book;
    consumer.walk_sent[0] = 0;
    consumer.walk_sent[1] = 0;
    return SDW_BEAT_OK;

  case REC_LEVEL:
    if (!beat_clean(beat, level_fields, 3))
      return SDW_BEAT_BAD_RESERVED;
    if (!consumer.walking || consumer.walk_book != book || (side == BID && consumer.walk_sent[ASK]))
      return SDW_BEAT_BAD_ORDER;
    key = price_key(side, (int32_t)beat[1]);
    if (consumer.walk_sent[side] && key <= consumer.walk_key[side])
      return SDW_BEAT_BAD_ORDER;
    if (beat_field(beat, 16, 16) == 0 || beat_field(beat, 96, 16) != (uint32_t)consumer.walk_sent[side])
      return SDW_BEAT_BAD_FIELD;
    consumer.walk_sent[side]++;
    consumer.walk_key[side] = key;
    consumer_set(book, side, (int32_t)beat[1], beat[2], beat_field(beat, 16, 16));
    return SDW_BEAT_OK;

  default:
    if (!beat_clean(beat, end_fields, 4))
      return SDW_BEAT_BAD_RESERVED;
    if (!consumer.walking || consumer.walk_book != book)
      return SDW_BEAT_BAD_ORDER;
    if (beat[1] != consumer.last_seq[book] || beat_field(beat, 96, 16) != (uint32_t)consumer.walk_sent[BID] ||
        beat_field(beat, 112, 16) != (uint32_t)consumer.walk_sent[ASK])
      return SDW_BEAT_BAD_FIELD;
    consumer.walking = 0;
    return SDW_BEAT_OK;
  }
}

void sdw_consumer_reset(void)
{
  int book;
  int side;

  for (book = 0; book < NUM_BOOKS; book++) {
    for (side = 0; side < NUM_SIDES; side++)
      consumer.sides[book][side].size = 0;
    consumer.last_seq[book] = 0;
  }
  consumer.walking  = 0;
  consumer.top_open = 0;
}

/* A malformed beat changes no level */
int sdw_consumer_apply(const svBitVecVal *beat)
{
  int kind = (int)(beat[0] & 7);
  int top_open = consumer.top_open;

  consumer.top_open = 0;
  switch (kind) {
  case REC_TOP:
    return consumer_top(beat);
  case REC_DELTA:
    consumer.top_open = top_open;
    return consumer_delta(beat);
  case REC_BEGIN:
  case REC_LEVEL:
  case REC_END:
    return consumer_snapshot(beat, kind);
  default:
    return SDW_BEAT_BAD_KIND;
  }
}

int sdw_consumer_level(int book, int side, int price, unsigned *qty, unsigned *count)
{
  const consumer_side_t *list     = &consumer.sides[book & 15][side & 1];
  int                    position = consumer_search(list, price_key(side & 1, price));

  *qty   = 0;
  *count = 0;
  if (position < 0)
    return SDW_LEVEL_ABSENT;
  *qty   = list->items[position].qty;
  *count = list->items[position].known ? list->items[position].count : 0;
  return list->items[position].known ? SDW_LEVEL_PRESENT : SDW_LEVEL_NO_COUNT;
}

int sdw_consumer_equals_model(int book)
{
  const book_state_t *state = &model_get()->books[book & 15];
  int                 side;
  int                 index;

  for (side = 0; side < NUM_SIDES; side++) {
    const consumer_side_t *list = &consumer.sides[book & 15][side];

    if (list->size != state->levels[side].size)
      return 0;
    for (index = 0; index < list->size; index++) {
      const level_t *level = level_at(&state->levels[side], index);

      if (!list->items[index].known || list->items[index].key != level->key ||
          list->items[index].qty != level->qty || list->items[index].count != level->count)
        return 0;
    }
  }
  return 1;
}

/* =============================================================================
 * Generator
 * ============================================================================= */

#define PLAN_LEVELS    500
#define PLAN_ORDERS    (PLAN_LEVELS * 3)
#define LADDER_ORDERS  48
#define FILL_TARGET    32768
#define MIXED_TARGET   400
#define BURST_ADDS     25

#define BURST_ID_TAG   0xE5ull
#define UNKNOWN_ID_TAG 0xD0ull

#define MOVE_TICKS     1500
#define MOVE_BODY      300
#define MOVE_OPPOSITE  10
#define MOVE_GAP       2000
#define MOVE_SETTLE    200
#define MOVE_FLOW      3000

#define WALK_TARGET    300
#define WALK_TURN      400
#define WALK_RANGE     30000
#define WALK_DEEP      2
#define WALK_FAR       3000

#define FILL_WARMUP    3000
#define FILL_QUOTA     60
#define FILL_STEP      5
#define FILL_RESUME    20000

#define JUMP_TICKS     1500
#define JUMP_SHARE     3
#define JUMP_BODY      12
#define JUMP_DEEP      6
#define JUMP_REBUILD   1200
#define JUMP_BIG_QTY   100000

#define BAND_TURN      300
#define BAND_FAR       6
#define BAND_REACH     250
#define BAND_DROP      400
#define BAND_OVF       4

#define FLOW_SHARE     70

#define SHARE_WARMUP   2000
#define SHARE_STATIC   2
#define SHARE_TAIL     24
#define SHARE_AFTER    3000
#define SHARE_DROPS    3

#define RECOVERY_RATE  400
#define MANY_CLEARS    40
#define CLEAR_QUIET    400
#define CLEAR_ORDERS   20

typedef struct {
  uint64_t *ids;
  int       size;
  int       capacity;
} id_list_t;

typedef struct {
  uint32_t  arm_seq;
  uint64_t  next_id;
  int       clears;
  int64_t   mid;
  int64_t   home;
  int       trend;
  int       recover;
  id_list_t live[NUM_SIDES];
} gen_book_t;

typedef struct {
  int32_t  price;
  uint64_t id;
  uint32_t qty;
  int      side;
  int64_t  key;
} plan_order_t;

enum { REPLAY_IDLE, REPLAY_DROP, REPLAY_CLEAR, REPLAY_ADD };

typedef struct {
  int      type;
  int      book;
  int      side;
  uint64_t id;
  int32_t  price;
  uint32_t qty;
  int      seq_set;
  uint32_t seq;
} gen_event_t;

typedef struct {
  uint64_t     rng;
  int          profile;
  unsigned     books_mask;
  uint64_t     stamp;
  model_t     *shadow;
  gen_book_t   books[NUM_BOOKS];

  /* Single-book profiles */
  int          focus_book;
  int          focus_side;
  int          phase;
  int64_t      base;
  plan_order_t plan[PLAN_ORDERS];
  int          plan_size;
  int          plan_position;
  int          ring_head;
  int          ring_size;

  /* Stash burst */
  int          burst_book;
  int          burst_left;
  uint64_t     burst_base;
  int          burst_index;
  int32_t      burst_price;
  int          burst_side;

  /* Limit move and overflow fill */
  long         counter;
  uint64_t     jump_id;
  int          fill_book;
  int          fill_count;
  uint32_t     fill_errors;

  /* Jumps of both sides of one book */
  int          jump_built;
  int          jump_planned;
  int          jumped[NUM_SIDES];
  int64_t      jump_touch[NUM_SIDES];
  int64_t      jump_end[NUM_SIDES];
  int64_t      jump_new_end[NUM_SIDES];
  int          jump_wait;
  long         jump_events;

  /* Overflow fill by one book */
  int          share_variant;
  int          share_side;
  int          share_tail;
  int          share_margin;
  int          share_after;

  /* Clear and replay of one book */
  int          replay_book;
  int          replay_phase;
  int          replay_drops;
  int          replay_size;
  int          replay_position;
  int          replay_capacity;
  plan_order_t *replay;
  int          many_clears;
  int          quiet;
} gen_t;

static gen_t *gen_main;

/* -----------------------------------------------------------------------------
 * Random numbers
 * -------------------------------------------------------------------------- */
static uint64_t gen_random(gen_t *gen)
{
  uint64_t value = (gen->rng += 0x9E3779B97F4A7C15ull);

  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

static uint32_t gen_below(gen_t *gen, uint32_t limit)
{
  return limit ? (uint32_t)(gen_random(gen) % limit) : 0;
}

static uint32_t gen_quantity(gen_t *gen)
{
  if (gen_below(gen, 10) == 0)
    return 1 + gen_below(gen, 10000);
  return 1 + gen_below(gen, 100);
}

/* -----------------------------------------------------------------------------
 * Live order lists
 * -------------------------------------------------------------------------- */
static void list_append(gen_t *gen, int book, int side, uint64_t id)
{
  id_list_t *list  = &gen->books[book].live[side];
  order_t   *order = map_find(&gen->shadow->books[book].orders, id);

  if (list->size == list->capacity) {
    list->capacity = list->capacity ? list->capacity * 2 : 256;
    list->ids      = (uint64_t *)realloc(list->ids, (size_t)list->capacity * sizeof(uint64_t));
    if (!list->ids) {
      fprintf(stderr, "sdw_gen: out of memory\n");
      abort();
    }
  }
  order->tag = list->size;
  list->ids[list->size++] = id;
}

static void list_remove(gen_t *gen, int book, int side, int index)
{
  id_list_t *list = &gen->books[book].live[side];

  list->size--;
  if (index != list->size) {
    list->ids[index] = list->ids[list->size];
    map_find(&gen->shadow->books[book].orders, list->ids[index])->tag = index;
  }
}

static int gen_book_orders(const gen_t *gen, int book)
{
  return gen->books[book].live[BID].size + gen->books[book].live[ASK].size;
}

static int gen_total_orders(const gen_t *gen)
{
  int book;
  int total = 0;

  for (book = 0; book < NUM_BOOKS; book++)
    total += gen_book_orders(gen, book);
  return total;
}

/* -----------------------------------------------------------------------------
 * Beat encoding and commit
 * -------------------------------------------------------------------------- */
static void gen_event(gen_event_t *event, int type, int book, int side, uint64_t id, int32_t price,
                      uint32_t qty)
{
  memset(event, 0, sizeof(*event));
  event->type  = type;
  event->book  = book;
  event->side  = side;
  event->id    = id;
  event->price = price;
  event->qty   = qty;
}

static uint64_t gen_fresh_id(gen_t *gen, int book)
{
  gen->books[book].next_id += 1 + gen_below(gen, 64);
  return gen->books[book].next_id;
}

/* Reserved bits and fields the event type does not use are filled at random now and then, because
 * the block must ignore them. */
static void gen_encode(gen_t *gen, const gen_event_t *event, svBitVecVal *beat)
{
  const book_state_t *state = &gen->shadow->books[event->book];
  int                 noisy = gen_below(gen, 4) == 0;
  uint32_t            seq;
  int32_t             price = event->price;
  uint32_t            qty   = event->qty;
  uint64_t            id    = event->id;
  int                 side  = event->side;

  if (event->seq_set)
    seq = event->seq;
  else if (state->armed)
    seq = state->expected;
  else
    seq = gen->books[event->book].arm_seq;

  if (noisy) {
    if (event->type == EV_DELETE || event->type == EV_CLEAR)
      qty = (uint32_t)gen_random(gen);
    if (event->type == EV_DELETE || event->type == EV_EXECUTE || event->type == EV_CLEAR)
      price = (int32_t)gen_random(gen);
    if (event->type == EV_CLEAR)
      id = gen_random(gen);
    if (event->type != EV_ADD && gen_below(gen, 2))
      side ^= 1;
  }

  gen->stamp += 1 + gen_below(gen, 500);
  beat[0] = (uint32_t)(event->type & 7) | ((uint32_t)(event->book & 15) << 8) | ((uint32_t)(side & 1) << 16);
  if (noisy)
    beat[0] |= (uint32_t)gen_random(gen) & 0xFFFEF0F8u;
  beat[1] = (uint32_t)id;
  beat[2] = (uint32_t)(id >> 32);
  beat[3] = (uint32_t)price;
  beat[4] = qty;
  beat[5] = seq;
  beat[6] = (uint32_t)gen->stamp;
  beat[7] = (uint32_t)(gen->stamp >> 32);
}

/* Applies the beat to the generator's own books and keeps its live lists in step */
static void gen_commit(gen_t *gen, const gen_event_t *event, svBitVecVal *beat)
{
  svBitVecVal   record[2][SDW_BEAT_WORDS];
  order_map_t  *orders = &gen->shadow->books[event->book].orders;
  const order_t *before = map_find(orders, event->id);
  int           existed = before != NULL;
  int           side    = before ? before->side : 0;
  int           tag     = before ? before->tag : 0;
  const order_t *after;

  gen_encode(gen, event, beat);
  model_apply(gen->shadow, beat, record[0], record[1]);

  if (event->type == EV_CLEAR) {
    gen->books[event->book].live[BID].size = 0;
    gen->books[event->book].live[ASK].size = 0;
    gen->books[event->book].arm_seq        = (uint32_t)gen_random(gen);
    gen->books[event->book].clears++;
    return;
  }

  after = map_find(orders, event->id);
  if (existed && !after)
    list_remove(gen, event->book, side, tag);
  else if (!existed && after)
    list_append(gen, event->book, after->side, event->id);
}

/* -----------------------------------------------------------------------------
 * Price rules
 * -------------------------------------------------------------------------- */
static const level_t *gen_best(const gen_t *gen, int book, int side)
{
  return level_best(&gen->shadow->books[book].levels[side]);
}

/* A new key must lie in the window and must not be better than the guard band */
static int gen_key_allowed(const gen_t *gen, int book, int side, int64_t key)
{
  const book_state_t *state = &gen->shadow->books[book];

  if (!state->anchored[side])
    return 1;
  return key >= state->anchor[side] + GUARD_LOW && key <= state->anchor[side] + WINDOW_KEYS - 1;
}

/* Touch after removing one order (and adding one at new_key) must stay inside the guard band */
static int gen_touch_allowed(const gen_t *gen, int book, int side, int64_t old_key, int empties,
                             int has_new, int64_t new_key)
{
  const book_state_t *state = &gen->shadow->books[book];
  const level_list_t *list  = &state->levels[side];
  const level_t      *best  = level_best(list);
  int64_t             touch;
  int                 found = 0;

  if (best && !(empties && best->key == old_key)) {
    touch = best->key;
    found = 1;
  } else if (list->size >= 2) {
    touch = level_at(list, 1)->key;
    found = 1;
  }
  if (has_new && (!found || new_key < touch)) {
    touch = new_key;
    found = 1;
  }
  if (!found)
    return 1;
  return touch <= state->anchor[side] + GUARD_HIGH;
}

static void gen_walk_mid(gen_t *gen, int book)
{
  const book_state_t *state = &gen->shadow->books[book];
  gen_book_t         *entry = &gen->books[book];
  int64_t             low   = INT32_MIN / 2;
  int64_t             high  = INT32_MAX / 2;

  if (state->anchored[ASK]) {
    if (state->anchor[ASK] + GUARD_LOW - 1 > low)
      low = state->anchor[ASK] + GUARD_LOW - 1;
    if (state->anchor[ASK] + GUARD_HIGH - 1 < high)
      high = state->anchor[ASK] + GUARD_HIGH - 1;
  }
  if (state->anchored[BID]) {
    if (1 - (state->anchor[BID] + GUARD_HIGH) > low)
      low = 1 - (state->anchor[BID] + GUARD_HIGH);
    if (1 - (state->anchor[BID] + GUARD_LOW) < high)
      high = 1 - (state->anchor[BID] + GUARD_LOW);
  }
  if (low > high)
    return;

  if (entry->mid < low)
    entry->mid++;
  else if (entry->mid > high)
    entry->mid--;
  else if (gen_below(gen, 6) == 0) {
    int64_t step = gen_below(gen, 2) ? 1 : -1;

    if (entry->mid + step >= low && entry->mid + step <= high)
      entry->mid += step;
  }
}

/* Add price near the touch */
static int gen_add_price(gen_t *gen, int book, int side, int crossing, int32_t *price)
{
  const level_t *own   = gen_best(gen, book, side);
  const level_t *other = gen_best(gen, book, side ^ 1);
  int64_t        mid   = gen->books[book].mid;
  int64_t        depth = 0;
  int64_t        value;
  uint32_t       draw  = gen_below(gen, 16);

  if (own) {
    if (draw < 12)
      depth = gen_below(gen, 6);
    else if (draw < 15)
      depth = gen_below(gen, 40);
    else
      depth = gen_below(gen, 400);
  }
  value = side == ASK ? mid + 1 + depth : mid - 1 - depth;

  if (other) {
    int64_t other_price = key_price(side ^ 1, other->key);

    if (crossing && gen_below(gen, 3) == 0)
      value = side == ASK ? other_price - gen_below(gen, 3) : other_price + gen_below(gen, 3);
    else if (side == ASK && value <= other_price)
      value = other_price + 1;
    else if (side == BID && value >= other_price)
      value = other_price - 1;
  }

  if (value < INT32_MIN || value > INT32_MAX)
    return 0;
  if (!gen_key_allowed(gen, book, side, price_key(side, (int32_t)value)))
    return 0;
  *price = (int32_t)value;
  return 1;
}

static const order_t *gen_pick_order(gen_t *gen, int book, int side, int near)
{
  const id_list_t *list  = &gen->books[book].live[side];
  const order_t   *best  = NULL;
  int              tries = near ? 4 : 1;

  if (list->size == 0)
    return NULL;
  while (tries--) {
    const order_t *order = map_find(&gen->shadow->books[book].orders, list->ids[gen_below(gen, (uint32_t)list->size)]);

    if (!best || price_key(side, order->price) < price_key(side, best->price))
      best = order;
  }
  return best;
}

static int gen_level_count(const gen_t *gen, int book, int side, int32_t price)
{
  const level_list_t *list     = &gen->shadow->books[book].levels[side];
  int                 position = level_search(list, price_key(side, price));

  return position >= 0 ? (int)list->items[position].count : 0;
}

/* -----------------------------------------------------------------------------
 * Mixed flow
 * -------------------------------------------------------------------------- */
static int gen_mixed_add(gen_t *gen, int book, int crossing, gen_event_t *event)
{
  int     side = (int)gen_below(gen, 2);
  int32_t price;

  if (!gen_add_price(gen, book, side, crossing, &price)) {
    side ^= 1;
    if (!gen_add_price(gen, book, side, crossing, &price))
      return 0;
  }
  gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), price, gen_quantity(gen));
  return 1;
}

static int gen_mixed_remove(gen_t *gen, int book, int execute, gen_event_t *event)
{
  int            side  = (int)gen_below(gen, 2);
  const order_t *order = gen_pick_order(gen, book, side, execute);
  uint32_t       amount;
  int            empties;

  if (!order) {
    side ^= 1;
    order = gen_pick_order(gen, book, side, execute);
    if (!order)
      return 0;
  }

  amount = order->qty;
  if (execute && order->qty > 1 && gen_below(gen, 2))
    amount = 1 + gen_below(gen, order->qty - 1);
  empties = amount == order->qty && gen_level_count(gen, book, side, order->price) == 1;
  if (!gen_touch_allowed(gen, book, side, price_key(side, order->price), empties, 0, 0))
    return 0;

  gen_event(event, execute ? EV_EXECUTE : EV_DELETE, book, side, order->id, 0, execute ? amount : 0);
  return 1;
}

static int gen_mixed_modify(gen_t *gen, int book, int crossing, int move, gen_event_t *event)
{
  int            side  = (int)gen_below(gen, 2);
  const order_t *order = gen_pick_order(gen, book, side, 0);
  int32_t        price;
  int            empties;

  if (!order) {
    side ^= 1;
    order = gen_pick_order(gen, book, side, 0);
    if (!order)
      return 0;
  }

  price = order->price;
  if (move) {
    if (!gen_add_price(gen, book, side, crossing, &price))
      return 0;
    empties = price != order->price && gen_level_count(gen, book, side, order->price) == 1;
    if (!gen_touch_allowed(gen, book, side, price_key(side, order->price), empties, 1,
                           price_key(side, price)))
      return 0;
  }
  gen_event(event, EV_MODIFY, book, side, order->id, price, gen_quantity(gen));
  return 1;
}

static void gen_mixed_normal(gen_t *gen, int book, int crossing, gen_event_t *event)
{
  int      orders = gen_book_orders(gen, book);
  uint32_t share  = orders < 40 ? 70 : orders > 2 * MIXED_TARGET ? 25 : orders > MIXED_TARGET ? 40 : 50;
  uint32_t draw   = gen_below(gen, 100);
  int      made   = 0;

  gen_walk_mid(gen, book);

  if (draw < share) {
    made = gen_mixed_add(gen, book, crossing, event);
  } else {
    draw = gen_below(gen, 100);
    if (draw < 40)
      made = gen_mixed_remove(gen, book, 0, event);
    else if (draw < 65)
      made = gen_mixed_remove(gen, book, 1, event);
    else if (draw < 85)
      made = gen_mixed_modify(gen, book, crossing, 1, event);
    else
      made = gen_mixed_modify(gen, book, crossing, 0, event);
  }

  /* Fallbacks that are always legal */
  if (!made)
    made = gen_mixed_add(gen, book, 0, event);
  if (!made)
    made = gen_mixed_modify(gen, book, 0, 0, event);
  if (!made)
    gen_event(event, EV_ADD, book, (int)gen_below(gen, 2), gen_fresh_id(gen, book),
              (int32_t)gen->books[book].mid, gen_quantity(gen));
}

/* -----------------------------------------------------------------------------
 * Error injection
 * -------------------------------------------------------------------------- */
static void gen_burst_start(gen_t *gen, int book)
{
  int32_t price;
  int     side = (int)gen_below(gen, 2);

  if (!gen_add_price(gen, book, side, 0, &price)) {
    side ^= 1;
    if (!gen_add_price(gen, book, side, 0, &price))
      return;
  }
  gen->burst_book  = book;
  gen->burst_left  = BURST_ADDS;
  gen->burst_index = 0;
  gen->burst_side  = side;
  gen->burst_price = price;
  gen->burst_base  = (BURST_ID_TAG << 56) | ((gen_random(gen) & 0xFFFFFFFFFFull) << 8);
}

/* Flipping bits i and i + 13 (i = 0 to 3, 17 to 27) leaves both set hashes unchanged, so these IDs
 * all share one set in each half. */
static uint64_t gen_burst_id(const gen_t *gen, int index)
{
  static const uint64_t kernel[5] = {
    0x2001ull, 0x4002ull, 0x8004ull, 0x10008ull, 0x2001ull << 17
  };
  uint64_t id = gen->burst_base;
  int      bit;

  for (bit = 0; bit < 5; bit++)
    if (index & (1 << bit))
      id ^= kernel[bit];
  return id;
}

static int gen_inject(gen_t *gen, int book, gen_event_t *event)
{
  const book_state_t *state  = &gen->shadow->books[book];
  gen_book_t         *entry  = &gen->books[book];
  int                 budget = entry->clears < MAX_CLEARS;
  uint32_t            kind   = gen_below(gen, 100);
  int                 side   = (int)gen_below(gen, 2);
  const order_t      *order  = gen_pick_order(gen, book, side, 0);
  int32_t             price;

  if (!budget || kind >= 96) {
    gen_event(event, gen_below(gen, 3) == 0 ? EV_NONE : 6 + (int)gen_below(gen, 2), book, side,
              gen_random(gen), (int32_t)gen_random(gen), (uint32_t)gen_random(gen));
    return 1;
  }

  entry->recover = (int)gen_below(gen, 4);
  if (kind < 12) {
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), (int32_t)entry->mid, gen_quantity(gen));
    event->seq_set = 1;
    event->seq     = state->armed ? state->expected + (gen_below(gen, 4) ? 1 + gen_below(gen, 1000) : (uint32_t)-1)
                                  : entry->arm_seq;
    if (!state->armed)
      return 0;
    return 1;
  }
  if (kind < 24 && order) {
    gen_event(event, EV_ADD, book, (int)gen_below(gen, 2), order->id, order->price, gen_quantity(gen));
    return 1;
  }
  if (kind < 36) {
    static const int types[3] = {EV_MODIFY, EV_DELETE, EV_EXECUTE};

    gen_event(event, types[gen_below(gen, 3)], book, side, (UNKNOWN_ID_TAG << 56) | (gen_random(gen) >> 8),
              (int32_t)entry->mid, gen_quantity(gen));
    return 1;
  }
  if (kind < 48) {
    if (order && gen_below(gen, 3)) {
      gen_event(event, gen_below(gen, 2) ? EV_MODIFY : EV_EXECUTE, book, side, order->id, order->price, 0);
      return 1;
    }
    if (gen_add_price(gen, book, side, 0, &price)) {
      gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), price, 0);
      return 1;
    }
    return 0;
  }
  if (kind < 60 && order) {
    gen_event(event, EV_EXECUTE, book, side, order->id, 0, order->qty + 1 + gen_below(gen, 50));
    return 1;
  }
  if (kind < 72 && state->anchored[side]) {
    int64_t key = gen_below(gen, 2) ? state->anchor[side] + WINDOW_KEYS + gen_below(gen, 100)
                                    : state->anchor[side] - 1 - gen_below(gen, 100);

    if (order && gen_below(gen, 2))
      gen_event(event, EV_MODIFY, book, side, order->id, key_price(side, key), gen_quantity(gen));
    else
      gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, key), gen_quantity(gen));
    return 1;
  }
  if (kind < 80 && order) {
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), order->price, UINT32_MAX - gen_below(gen, 4));
    return 1;
  }
  if (kind < 84) {
    gen_burst_start(gen, book);
    return 0;
  }
  if (kind < 90 && entry->clears < MAX_CLEARS - 1) {
    gen_event(event, EV_CLEAR, book, side, 0, 0, 0);
    return 1;
  }
  return 0;
}

/* A stale book sees a few dropped events, then a clear, while its clear budget lasts */
static int gen_recover(gen_t *gen, int book, gen_event_t *event)
{
  gen_book_t *entry = &gen->books[book];

  if (!gen->shadow->books[book].stale)
    return 0;
  if (entry->recover > 0 || entry->clears >= MAX_CLEARS) {
    if (entry->recover > 0)
      entry->recover--;
    gen_event(event, EV_ADD, book, (int)gen_below(gen, 2), gen_fresh_id(gen, book), (int32_t)entry->mid,
              gen_quantity(gen));
    return 1;
  }
  gen_event(event, EV_CLEAR, book, (int)gen_below(gen, 2), 0, 0, 0);
  return 1;
}

static int gen_pick_book(gen_t *gen)
{
  int book;

  do
    book = (int)gen_below(gen, NUM_BOOKS);
  while (!(gen->books_mask & (1u << book)));
  return book;
}

static void gen_mixed(gen_t *gen, gen_event_t *event)
{
  int book;
  int crossing = 0;

  /* Stash burst in progress */
  if (gen->burst_left > 0) {
    book = gen->burst_book;
    if (!gen->shadow->books[book].stale) {
      gen_event(event, EV_ADD, book, gen->burst_side, gen_burst_id(gen, gen->burst_index++), gen->burst_price,
                gen_quantity(gen));
      gen->burst_left--;
      return;
    }
    gen->burst_left = 0;
  }

  book = gen_pick_book(gen);
  if (gen->profile == GEN_CROSSED && gen_below(gen, 2) && (gen->books_mask & (1u << gen->focus_book)))
    book = gen->focus_book;
  crossing = gen->profile == GEN_CROSSED && book == gen->focus_book;

  if (gen_recover(gen, book, event))
    return;
  if (gen->profile == GEN_ERRORS && gen_below(gen, 200) == 0 && gen_inject(gen, book, event))
    return;
  if (gen->burst_left > 0) {
    gen_mixed(gen, event);
    return;
  }
  gen_mixed_normal(gen, book, crossing, event);
}

/* -----------------------------------------------------------------------------
 * Drain and modify stream
 * -------------------------------------------------------------------------- */
static void gen_plan_drain(gen_t *gen)
{
  int     side  = gen->focus_side;
  int64_t first = price_key(side, (int32_t)(side == ASK ? gen->base + 1 + gen_below(gen, 3)
                                                         : gen->base - 1 - gen_below(gen, 3)));
  int     level;

  gen->plan_size     = 0;
  gen->plan_position = 0;
  for (level = 0; level < PLAN_LEVELS; level++) {
    int64_t key    = first + 7 * level + (level ? (int64_t)gen_below(gen, 7) - 3 : 0);
    int     orders = 1 + (int)gen_below(gen, 3);

    while (orders--) {
      plan_order_t *order = &gen->plan[gen->plan_size++];

      order->price = key_price(side, key);
      order->id    = gen_fresh_id(gen, gen->focus_book);
      order->qty   = gen_quantity(gen);
    }
  }
}

static void gen_plan_ladder(gen_t *gen)
{
  int     side = gen->focus_side;
  int64_t key  = price_key(side, (int32_t)(side == ASK ? gen->base + 1 : gen->base - 1));
  int     level;

  gen->ring_head = 0;
  gen->ring_size = LADDER_ORDERS;
  gen->plan_position = 0;
  for (level = 0; level < LADDER_ORDERS; level++) {
    gen->plan[level].price = key_price(side, key);
    gen->plan[level].id    = gen_fresh_id(gen, gen->focus_book);
    gen->plan[level].qty   = gen_quantity(gen);
    key += 1 + gen_below(gen, 3);
  }
}

/* The opposite side holds one level for the whole run, placed clear of the focus side */
static void gen_opposite(gen_t *gen, gen_event_t *event)
{
  int     side  = gen->focus_side ^ 1;
  int32_t price = (int32_t)(side == ASK ? gen->base + 200 : gen->base - 200);

  gen_event(event, EV_ADD, gen->focus_book, side, gen_fresh_id(gen, gen->focus_book), price, gen_quantity(gen));
}

static int gen_single_recover(gen_t *gen, gen_event_t *event)
{
  int book = gen->focus_book;

  if (!gen->shadow->books[book].stale || gen->books[book].clears >= MAX_CLEARS)
    return 0;
  gen_event(event, EV_CLEAR, book, 0, 0, 0, 0);
  gen->phase = 0;
  return 1;
}

static void gen_drain(gen_t *gen, gen_event_t *event)
{
  int           book = gen->focus_book;
  plan_order_t *order;

  if (gen_single_recover(gen, event))
    return;

  if (gen->phase == 0) {
    gen_opposite(gen, event);
    gen_plan_drain(gen);
    gen->phase = 1;
    return;
  }

  order = &gen->plan[gen->plan_position++];
  if (gen->phase == 1)
    gen_event(event, EV_ADD, book, gen->focus_side, order->id, order->price, order->qty);
  else
    gen_event(event, EV_DELETE, book, gen->focus_side, order->id, 0, 0);

  if (gen->plan_position == gen->plan_size) {
    gen->plan_position = 0;
    if (gen->phase == 2) {
      gen->base = gen->books[book].mid + (int64_t)gen_below(gen, 41) - 20;
      gen_plan_drain(gen);
    }
    gen->phase = gen->phase == 1 ? 2 : 1;
  }
}

static void gen_modify_stream(gen_t *gen, gen_event_t *event)
{
  int                 book  = gen->focus_book;
  int                 side  = gen->focus_side;
  const book_state_t *state = &gen->shadow->books[book];
  plan_order_t       *head;
  plan_order_t       *tail;
  int64_t             key;

  if (gen_single_recover(gen, event))
    return;

  switch (gen->phase) {
  case 0:
    gen_opposite(gen, event);
    gen_plan_ladder(gen);
    gen->phase = 1;
    return;

  case 1:
    head = &gen->plan[gen->plan_position++];
    gen_event(event, EV_ADD, book, side, head->id, head->price, head->qty);
    if (gen->plan_position == LADDER_ORDERS)
      gen->phase = 2;
    return;

  case 2:
    head = &gen->plan[gen->ring_head];
    tail = &gen->plan[(gen->ring_head + gen->ring_size - 1) % LADDER_ORDERS];
    key  = price_key(side, tail->price) + 1 + gen_below(gen, 3);
    if (key <= state->anchor[side] + WINDOW_KEYS - 1) {
      head->price = key_price(side, key);
      head->qty   = gen_quantity(gen);
      gen_event(event, EV_MODIFY, book, side, head->id, head->price, head->qty);
      gen->ring_head = (gen->ring_head + 1) % LADDER_ORDERS;
      return;
    }
    gen->phase = 3;
    /* fall through */

  default:
    head = &gen->plan[gen->ring_head];
    gen_event(event, EV_DELETE, book, side, head->id, 0, 0);
    gen->ring_head = (gen->ring_head + 1) % LADDER_ORDERS;
    if (--gen->ring_size == 0) {
      gen->base = gen->books[book].mid + (int64_t)gen_below(gen, 41) - 20;
      gen_plan_ladder(gen);
      gen->phase = 1;
    }
    return;
  }
}

/* -----------------------------------------------------------------------------
 * Fill
 * -------------------------------------------------------------------------- */
static void gen_fill(gen_t *gen, gen_event_t *event)
{
  int book = gen_pick_book(gen);
  int side = (int)gen_below(gen, 2);
  int tries;

  if (gen_recover(gen, book, event))
    return;

  if (gen_total_orders(gen) < FILL_TARGET) {
    const level_t *own   = gen_best(gen, book, side);
    int64_t        depth = own ? gen_below(gen, 1200) : 0;
    int64_t        mid   = gen->books[book].mid;

    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book),
              (int32_t)(side == ASK ? mid + 1 + depth : mid - 1 - depth), gen_quantity(gen));
    return;
  }

  for (tries = 0; gen_book_orders(gen, book) == 0 && tries < 64; tries++)
    book = gen_pick_book(gen);
  if (gen->books[book].live[side].size == 0)
    side ^= 1;
  if (gen->books[book].live[side].size == 0) {
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), (int32_t)gen->books[book].mid, gen_quantity(gen));
    return;
  }
  gen_event(event, EV_DELETE, book, side, gen_pick_order(gen, book, side, 0)->id, 0, 0);
}

/* -----------------------------------------------------------------------------
 * Walk flow
 * -------------------------------------------------------------------------- */
static const order_t *gen_order_at(gen_t *gen, int book, int side, int64_t key)
{
  const id_list_t *list = &gen->books[book].live[side];
  int              index;

  for (index = list->size - 1; index >= 0; index--) {
    const order_t *order = map_find(&gen->shadow->books[book].orders, list->ids[index]);

    if (price_key(side, order->price) == key)
      return order;
  }
  return NULL;
}

static const order_t *gen_pick_far(gen_t *gen, int book, int side)
{
  const order_t *worst = NULL;
  int            tries;

  if (gen->books[book].live[side].size == 0)
    return NULL;
  for (tries = 0; tries < 3; tries++) {
    const order_t *order = gen_pick_order(gen, book, side, 0);

    if (!worst || price_key(side, order->price) > price_key(side, worst->price))
      worst = order;
  }
  return worst;
}

static int32_t gen_walk_price(gen_t *gen, int book, int side)
{
  int64_t  mid   = gen->books[book].mid;
  uint32_t draw  = gen_below(gen, 16);
  int64_t  depth = draw < 12 ? gen_below(gen, 6) : draw < 15 ? gen_below(gen, 40) : gen_below(gen, 400);

  /* Now and then a level far enough out to land in overflow */
  if (draw == 15 && gen_below(gen, 8) == 0)
    depth = WALK_FAR + gen_below(gen, 1500);

  return (int32_t)(side == ASK ? mid + 1 + depth : mid - 1 - depth);
}

/* The mid drifts with a trend that turns now and then, and each touch follows
 * it, so the guard band is crossed without any regard for the anchors. */
static void gen_walk_step(gen_t *gen, int book, gen_event_t *event)
{
  const book_state_t *state = &gen->shadow->books[book];
  gen_book_t         *entry = &gen->books[book];
  int                 first = (int)gen_below(gen, 2);
  const order_t      *order;
  int                 orders;
  int                 pass;
  int                 side;
  uint32_t            share;
  uint32_t            draw;
  uint32_t            amount;

  /* Mid price */
  if (gen_below(gen, WALK_TURN) == 0)
    entry->trend = -entry->trend;
  if (entry->mid > entry->home + WALK_RANGE)
    entry->trend = -1;
  else if (entry->mid < entry->home - WALK_RANGE)
    entry->trend = 1;
  if (gen_below(gen, 2))
    entry->mid += entry->trend;

  /* Orders through the mid trade */
  for (pass = 0; pass < 2; pass++) {
    const level_t *best = gen_best(gen, book, first ^ pass);
    int64_t        price;

    side = first ^ pass;
    if (!best)
      continue;
    price = key_price(side, best->key);
    if (side == BID ? price < entry->mid : price > entry->mid)
      continue;
    order = gen_order_at(gen, book, side, best->key);
    if (order) {
      gen_event(event, EV_EXECUTE, book, side, order->id, 0, order->qty);
      return;
    }
  }

  /* Overflow levels are cancelled to keep the shared store far from full */
  for (pass = 0; pass < 2; pass++) {
    side = first ^ pass;
    if (state->ovf_levels[side] <= WALK_DEEP)
      continue;
    order = gen_order_at(gen, book, side, state->levels[side].items[0].key);
    if (order) {
      gen_event(event, EV_DELETE, book, side, order->id, 0, 0);
      return;
    }
  }

  /* Normal flow */
  orders = gen_book_orders(gen, book);
  share  = orders < 40 ? 70 : orders > 2 * WALK_TARGET ? 25 : orders > WALK_TARGET ? 40 : 50;
  side   = first;
  if (orders == 0 || gen_below(gen, 100) < share) {
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), gen_walk_price(gen, book, side),
              gen_quantity(gen));
    return;
  }

  if (entry->live[side].size == 0)
    side ^= 1;
  draw = gen_below(gen, 100);
  if (draw < 35) {
    order = gen_pick_far(gen, book, side);
    gen_event(event, EV_DELETE, book, side, order->id, 0, 0);
  } else if (draw < 60) {
    order  = gen_pick_order(gen, book, side, 1);
    amount = order->qty;
    if (order->qty > 1 && gen_below(gen, 2))
      amount = 1 + gen_below(gen, order->qty - 1);
    gen_event(event, EV_EXECUTE, book, side, order->id, 0, amount);
  } else if (draw < 80) {
    order = gen_pick_order(gen, book, side, 0);
    gen_event(event, EV_MODIFY, book, side, order->id, gen_walk_price(gen, book, side), gen_quantity(gen));
  } else {
    order = gen_pick_order(gen, book, side, 0);
    gen_event(event, EV_MODIFY, book, side, order->id, order->price, gen_quantity(gen));
  }
}

static void gen_walk(gen_t *gen, gen_event_t *event)
{
  int book = gen_pick_book(gen);

  if (gen_recover(gen, book, event))
    return;
  gen_walk_step(gen, book, event);
}

/* -----------------------------------------------------------------------------
 * Limit move
 * -------------------------------------------------------------------------- */
static void gen_plan_add(gen_t *gen, int side, int32_t price)
{
  plan_order_t *order = &gen->plan[gen->plan_size++];

  order->side  = side;
  order->price = price;
  order->key   = price_key(side, price);
  order->id    = gen_fresh_id(gen, gen->focus_book);
  order->qty   = gen_quantity(gen);
}

/* A far opposite side, one lone order at the touch, then a body of levels
 * that starts MOVE_TICKS deeper and runs past the window */
static void gen_plan_move(gen_t *gen)
{
  int     side  = gen->focus_side;
  int64_t mid   = gen->books[gen->focus_book].mid;
  int32_t touch = (int32_t)(side == ASK ? mid + 1 : mid - 1);
  int64_t key   = price_key(side, touch) + MOVE_TICKS;
  int     level;

  gen->plan_size     = 0;
  gen->plan_position = 0;
  for (level = 0; level < MOVE_OPPOSITE; level++)
    gen_plan_add(gen, side ^ 1, side == ASK ? touch - MOVE_GAP - 3 * level : touch + MOVE_GAP + 3 * level);

  gen_plan_add(gen, side, touch);
  gen->jump_id = gen->plan[gen->plan_size - 1].id;

  for (level = 0; level < MOVE_BODY; level++) {
    int orders = 1 + (int)gen_below(gen, 2);

    while (orders--)
      gen_plan_add(gen, side, key_price(side, key));
    key += 1 + gen_below(gen, 16);
  }
}

static void gen_limit_move(gen_t *gen, gen_event_t *event)
{
  int            book  = gen->focus_book;
  int            side  = gen->focus_side;
  gen_book_t    *entry = &gen->books[book];
  const level_t *best;
  plan_order_t  *order;
  int32_t        price;

  if (gen_single_recover(gen, event))
    return;

  switch (gen->phase) {
  case 0:
    gen_plan_move(gen);
    gen->phase = 1;
    /* fall through */

  case 1:
    order = &gen->plan[gen->plan_position++];
    gen_event(event, EV_ADD, book, order->side, order->id, order->price, order->qty);
    if (gen->plan_position == gen->plan_size)
      gen->phase = 2;
    return;

  case 2:
    gen_event(event, EV_DELETE, book, side, gen->jump_id, 0, 0);
    entry->mid   = gen->plan[MOVE_OPPOSITE + 1].price + (side == BID ? 1 : -1);
    gen->phase   = 3;
    gen->counter = 0;
    return;

  case 3:
  case 5:
    gen_walk_step(gen, book, event);
    if (++gen->counter == (gen->phase == 3 ? MOVE_SETTLE : MOVE_FLOW))
      gen->phase++;
    return;

  case 4:
    best = gen_best(gen, book, side);
    gen->phase   = 5;
    gen->counter = 0;
    if (!best) {
      gen_walk_step(gen, book, event);
      return;
    }
    price = key_price(side, best->key - MOVE_TICKS);
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), price, gen_quantity(gen));
    entry->mid = price + (side == BID ? 1 : -1);
    return;

  default:
    if (entry->live[side].size == 0)
      side ^= 1;
    if (entry->live[side].size == 0) {
      gen->phase = 0;
      gen_limit_move(gen, event);
      return;
    }
    gen_event(event, EV_DELETE, book, side, entry->live[side].ids[entry->live[side].size - 1], 0, 0);
    return;
  }
}

/* -----------------------------------------------------------------------------
 * Overflow fill
 * -------------------------------------------------------------------------- */
static void gen_ovf_fill(gen_t *gen, gen_event_t *event)
{
  const book_state_t *state;
  const level_list_t *list;
  int64_t             key;
  int                 side;
  int                 tries;

  if (gen->phase == 0) {
    gen_mixed(gen, event);
    if (++gen->counter >= FILL_WARMUP) {
      gen->phase       = 1;
      gen->fill_book   = gen->focus_book;
      gen->fill_count  = 0;
      gen->fill_errors = gen->shadow->ovf_losses;
    }
    return;
  }

  if (gen->phase == 1 && gen->shadow->ovf_losses != gen->fill_errors) {
    gen->phase      = 2;
    gen->counter    = 0;
    gen->fill_book  = (gen->fill_book + 1) % NUM_BOOKS;
    gen->fill_count = 0;
  }
  if (gen->phase == 2) {
    gen_mixed(gen, event);
    if (++gen->counter >= FILL_RESUME) {
      gen->phase       = 1;
      gen->fill_errors = gen->shadow->ovf_losses;
    }
    return;
  }

  /* One book at a time, so no two slides race for the last entries */
  for (tries = 0; tries < NUM_BOOKS; tries++) {
    if (gen->fill_count < FILL_QUOTA && !gen->shadow->books[gen->fill_book].stale &&
        (gen->books_mask & (1u << gen->fill_book)))
      break;
    gen->fill_book  = (gen->fill_book + 1) % NUM_BOOKS;
    gen->fill_count = 0;
  }
  if (tries == NUM_BOOKS) {
    gen_mixed(gen, event);
    return;
  }

  state = &gen->shadow->books[gen->fill_book];
  side  = gen->fill_count & 1;
  if (!state->anchored[side])
    side ^= 1;
  if (!state->anchored[side]) {
    gen_mixed_normal(gen, gen->fill_book, 0, event);
    return;
  }

  list = &state->levels[side];
  key  = list->items[0].key > window_end(state, side) ? list->items[0].key : window_end(state, side);
  key += 1 + gen_below(gen, FILL_STEP);
  gen_event(event, EV_ADD, gen->fill_book, side, gen_fresh_id(gen, gen->fill_book), key_price(side, key),
            gen_quantity(gen));
  gen->fill_count++;
}

/* -----------------------------------------------------------------------------
 * Jumps of 1,500 ticks on both sides of one book
 * -------------------------------------------------------------------------- */
/* A random live order of one side with its key in [low, high], or NULL */
static const order_t *gen_pick_between(gen_t *gen, int book, int side, int64_t low, int64_t high)
{
  const id_list_t *list = &gen->books[book].live[side];
  int              start;
  int              step;

  if (list->size == 0)
    return NULL;
  start = (int)gen_below(gen, (uint32_t)list->size);
  for (step = 0; step < list->size; step++) {
    const order_t *order = map_find(&gen->shadow->books[book].orders, list->ids[(start + step) % list->size]);
    int64_t        key   = price_key(side, order->price);

    if (key >= low && key <= high)
      return order;
  }
  return NULL;
}

static int gen_levels_between(const gen_t *gen, int book, int side, int64_t low, int64_t high)
{
  const level_list_t *list  = &gen->shadow->books[book].levels[side];
  int                 count = 0;
  int                 index;

  for (index = 0; index < list->size; index++)
    count += list->items[index].key >= low && list->items[index].key <= high;
  return count;
}

/* Each side gets a lone order at the touch, a body whose best level lies
 * exactly JUMP_TICKS deeper, and up to JUMP_DEEP levels in the keys that a
 * slide between the two touches moves to or from overflow. */
static void gen_plan_jump(gen_t *gen)
{
  int64_t mid = gen->books[gen->focus_book].mid;
  int     side;

  gen->plan_size     = 0;
  gen->plan_position = 0;
  for (side = 0; side < NUM_SIDES; side++) {
    int32_t touch = (int32_t)(side == ASK ? mid + 1 + gen_below(gen, 4) : mid - 1 - gen_below(gen, 4));
    int64_t key   = price_key(side, touch);
    int64_t body  = key + JUMP_TICKS;
    int     level;
    int     deep  = (int)gen_below(gen, JUMP_DEEP + 1);

    gen->jumped[side]       = 0;
    gen->jump_touch[side]   = key;
    gen->jump_end[side]     = floor_step(key) - ANCHOR_OFFSET + WINDOW_KEYS - 1;
    gen->jump_new_end[side] = floor_step(body) - ANCHOR_OFFSET + WINDOW_KEYS - 1;

    gen_plan_add(gen, side, touch);
    gen->plan[gen->plan_size - 1].qty = JUMP_BIG_QTY + gen_below(gen, JUMP_BIG_QTY);
    for (level = 0; level < JUMP_BODY + (int)gen_below(gen, JUMP_BODY); level++) {
      gen_plan_add(gen, side, key_price(side, body));
      if (level == 0 || gen_below(gen, 3) == 0)
        gen_plan_add(gen, side, key_price(side, body));
      body += 1 + gen_below(gen, 60);
    }
    for (level = 0; level < deep; level++)
      gen_plan_add(gen, side, key_price(side, gen->jump_end[side] + 1 +
                                                   gen_below(gen, (uint32_t)(gen->jump_new_end[side] - gen->jump_end[side]))));
    for (level = (int)gen_below(gen, 3); level > 0; level--)
      gen_plan_add(gen, side, key_price(side, gen->jump_new_end[side] + 1 + gen_below(gen, 500)));
  }
}

/* The touch of one side moves exactly JUMP_TICKS in one event: worse by
 * removing the lone order, better by placing one back at the old touch. */
static void gen_jump_move(gen_t *gen, int side, gen_event_t *event)
{
  int            book  = gen->focus_book;
  int64_t        body  = gen->jump_touch[side] + JUMP_TICKS;
  const order_t *order;

  if (!gen->jumped[side]) {
    order = gen_pick_between(gen, book, side, gen->jump_touch[side], gen->jump_touch[side]);
    switch (gen_below(gen, 3)) {
    case 0:
      gen_event(event, EV_DELETE, book, side, order->id, 0, 0);
      break;
    case 1:
      gen_event(event, EV_EXECUTE, book, side, order->id, 0, order->qty);
      break;
    default:
      gen_event(event, EV_MODIFY, book, side, order->id, key_price(side, body + 1 + gen_below(gen, 300)),
                gen_quantity(gen));
      break;
    }
    gen->jumped[side] = 1;
    return;
  }

  order = gen_pick_between(gen, book, side, body + 1, body + 600);
  if (order && gen_below(gen, 3) == 0)
    gen_event(event, EV_MODIFY, book, side, order->id, key_price(side, gen->jump_touch[side]),
              JUMP_BIG_QTY + gen_below(gen, JUMP_BIG_QTY));
  else
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, gen->jump_touch[side]),
              JUMP_BIG_QTY + gen_below(gen, JUMP_BIG_QTY));
  gen->jumped[side] = 0;
}

/* Flow between jumps that leaves each touch where it is */
static void gen_jump_churn(gen_t *gen, gen_event_t *event)
{
  int            book = gen->focus_book;
  int            side = (int)gen_below(gen, 2);
  int64_t        body = gen->jump_touch[side] + JUMP_TICKS;
  int64_t        low  = gen->jump_end[side] + 1;
  int64_t        high = gen->jump_new_end[side];
  uint32_t       draw = gen_below(gen, 100);
  const order_t *order;
  int64_t        touch = gen->jumped[side] ? body : gen->jump_touch[side];

  if (draw < 30) {
    order = gen_pick_between(gen, book, side, touch, touch);
    if (order && order->qty > 2) {
      gen_event(event, EV_EXECUTE, book, side, order->id, 0, 1 + gen_below(gen, order->qty - 2 < 50 ? order->qty - 2 : 50));
      return;
    }
  } else if (draw < 60) {
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, body + 1 + gen_below(gen, 600)),
              gen_quantity(gen));
    return;
  } else if (draw < 80) {
    if (gen_levels_between(gen, book, side, body + 1, body + 600) > JUMP_BODY) {
      order = gen_pick_between(gen, book, side, body + 1, body + 600);
      if (order) {
        if (gen_below(gen, 2))
          gen_event(event, EV_DELETE, book, side, order->id, 0, 0);
        else
          gen_event(event, EV_MODIFY, book, side, order->id, key_price(side, body + 1 + gen_below(gen, 600)),
                    gen_quantity(gen));
        return;
      }
    }
  } else {
    if (gen_levels_between(gen, book, side, low, high) < (int)gen_below(gen, JUMP_DEEP + 1)) {
      gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book),
                key_price(side, low + gen_below(gen, (uint32_t)(high - low + 1))), gen_quantity(gen));
      return;
    }
    order = gen_pick_between(gen, book, side, low, high);
    if (order) {
      gen_event(event, EV_DELETE, book, side, order->id, 0, 0);
      return;
    }
  }
  gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, body + 1 + gen_below(gen, 600)),
            gen_quantity(gen));
}

static void gen_jump(gen_t *gen, gen_event_t *event)
{
  int         book  = gen->focus_book;
  gen_book_t *entry = &gen->books[book];
  int         other;

  if (gen_below(gen, JUMP_SHARE) != 0) {
    do
      other = gen_pick_book(gen);
    while (other == book && gen->books_mask != (1u << book));
    if (other != book) {
      if (!gen_recover(gen, other, event))
        gen_mixed_normal(gen, other, 0, event);
      return;
    }
  }

  if (gen_single_recover(gen, event)) {
    gen->jump_built   = 0;
    gen->jump_planned = 0;
    return;
  }

  /* Rebuild at a new price after a while, by clear */
  if (gen->jump_built && gen->jump_events >= JUMP_REBUILD && entry->clears < MAX_CLEARS - 1) {
    gen_event(event, EV_CLEAR, book, 0, 0, 0, 0);
    entry->mid += (gen_below(gen, 2) ? 1 : -1) * (int64_t)(3000 + gen_below(gen, 50000));
    if (entry->mid > entry->home + 1000000 || entry->mid < entry->home - 1000000)
      entry->mid = entry->home;
    gen->jump_built   = 0;
    gen->jump_planned = 0;
    return;
  }

  if (!gen->jump_built) {
    plan_order_t *order;

    if (!gen->jump_planned)
      gen_plan_jump(gen);
    gen->jump_planned = 1;
    order = &gen->plan[gen->plan_position++];
    gen_event(event, EV_ADD, book, order->side, order->id, order->price, order->qty);
    if (gen->plan_position == gen->plan_size) {
      gen->jump_built   = 1;
      gen->jump_planned = 0;
      gen->jump_events  = 0;
      gen->jump_wait    = 5 + (int)gen_below(gen, 40);
    }
    return;
  }

  gen->jump_events++;
  if (--gen->jump_wait <= 0) {
    gen->jump_wait = 5 + (int)gen_below(gen, 40);
    gen_jump_move(gen, (int)gen_below(gen, 2), event);
    return;
  }
  gen_jump_churn(gen, event);
}

/* -----------------------------------------------------------------------------
 * Guard-band walk over all books
 * -------------------------------------------------------------------------- */
/* Like the walk flow, with a faster mid and a few levels kept around the far
 * end of each window, so slides move one to a few levels each. */
static void gen_band_step(gen_t *gen, int book, gen_event_t *event)
{
  const book_state_t *state = &gen->shadow->books[book];
  gen_book_t         *entry = &gen->books[book];
  int                 first = (int)gen_below(gen, 2);
  const order_t      *order;
  int                 pass;
  int                 side;

  /* Mid price */
  if (gen_below(gen, BAND_TURN) == 0)
    entry->trend = -entry->trend;
  if (entry->mid > entry->home + WALK_RANGE)
    entry->trend = -1;
  else if (entry->mid < entry->home - WALK_RANGE)
    entry->trend = 1;
  if (gen_below(gen, 4) != 0)
    entry->mid += entry->trend;

  /* Orders through the mid trade */
  for (pass = 0; pass < 2; pass++) {
    const level_t *best;
    int64_t        price;

    side = first ^ pass;
    best = gen_best(gen, book, side);
    if (!best)
      continue;
    price = key_price(side, best->key);
    if (side == BID ? price < entry->mid : price > entry->mid)
      continue;
    order = gen_order_at(gen, book, side, best->key);
    if (order) {
      gen_event(event, EV_EXECUTE, book, side, order->id, 0, order->qty);
      return;
    }
  }

  /* Levels around the far end of the window */
  for (pass = 0; pass < 2; pass++) {
    const level_list_t *list;
    int64_t             end;

    side = first ^ pass;
    list = &state->levels[side];
    if (!state->anchored[side] || list->size == 0)
      continue;
    end = window_end(state, side);
    if (state->ovf_levels[side] > BAND_OVF || list->items[0].key > end + BAND_DROP) {
      order = gen_order_at(gen, book, side, list->items[0].key);
      if (order) {
        gen_event(event, EV_DELETE, book, side, order->id, 0, 0);
        return;
      }
    }
    if (gen_levels_between(gen, book, side, end - BAND_REACH + 1, end + BAND_REACH) < BAND_FAR &&
        gen_below(gen, 6) == 0) {
      gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book),
                key_price(side, end - BAND_REACH + 1 + gen_below(gen, 2 * BAND_REACH)), gen_quantity(gen));
      return;
    }
  }

  gen_walk_step(gen, book, event);
}

static void gen_band_walk(gen_t *gen, gen_event_t *event)
{
  int book = gen_pick_book(gen);

  if (gen_recover(gen, book, event))
    return;
  gen_band_step(gen, book, event);
}

/* The band walk with most events on the focus book, so its slides meet a
 * stream of its own events at the full input rate */
static void gen_flow_book(gen_t *gen, gen_event_t *event)
{
  int book = gen->focus_book;

  if (gen_below(gen, 100) >= FLOW_SHARE) {
    do
      book = gen_pick_book(gen);
    while (book == gen->focus_book && gen->books_mask != (1u << book));
  }
  if (gen_recover(gen, book, event))
    return;
  gen_band_step(gen, book, event);
}

/* -----------------------------------------------------------------------------
 * Overflow fill by one book at a time
 * -------------------------------------------------------------------------- */
/* Mixed flow on every book but the filling one */
static void gen_share_other(gen_t *gen, gen_event_t *event)
{
  int book;

  do
    book = gen_pick_book(gen);
  while (book == gen->fill_book && gen->books_mask != (1u << book));
  if (!gen_recover(gen, book, event))
    gen_mixed_normal(gen, book, 0, event);
}

static void gen_share_start(gen_t *gen)
{
  gen->phase         = 1;
  gen->fill_count    = 0;
  gen->fill_errors   = gen->shadow->ovf_losses;
  gen->share_side    = (int)gen_below(gen, 2);
  gen->share_tail    = 0;
  gen->share_margin  = gen->share_variant ? 4 + (int)gen_below(gen, 16) : 0;
  gen->share_after   = 0;
}

/* Warm-up leaves a few overflow levels with the other books. Then one book
 * fills the rest: by deep adds alone in one round, and in the next by deep
 * adds up to a margin and a better slide that spills a tail of window levels
 * into the last entries. The book stays stale while the others trade, then
 * it is cleared and the next book fills. */
static void gen_ovf_book(gen_t *gen, gen_event_t *event)
{
  const book_state_t *state = &gen->shadow->books[gen->fill_book];
  int                 book  = gen->fill_book;
  int                 side  = gen->share_side;
  int64_t             end;
  int64_t             key;

  if (gen->phase == 0) {
    int other = gen_pick_book(gen);
    const book_state_t *view = &gen->shadow->books[other];
    int                 hand = (int)gen_below(gen, 2);

    if (other != book && view->anchored[hand] && view->ovf_levels[hand] < SHARE_STATIC &&
        gen_below(gen, 20) == 0 && !view->stale) {
      gen_event(event, EV_ADD, other, hand, gen_fresh_id(gen, other),
                key_price(hand, window_end(view, hand) + 1 + gen_below(gen, 2000)), gen_quantity(gen));
    } else if (!gen_recover(gen, other, event)) {
      gen_mixed_normal(gen, other, 0, event);
    }
    if (++gen->counter >= SHARE_WARMUP)
      gen_share_start(gen);
    return;
  }

  if (gen->phase == 1 && gen->shadow->ovf_losses != gen->fill_errors)
    gen->phase = 2;

  if (gen_below(gen, 2)) {
    gen_share_other(gen, event);
    return;
  }

  /* Full: a few dropped events, the others trade, then a clear */
  if (gen->phase == 2) {
    if (gen->share_after < SHARE_DROPS) {
      gen->share_after++;
      gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), (int32_t)gen->books[book].mid, gen_quantity(gen));
      return;
    }
    if (++gen->share_after < SHARE_AFTER / 2 || gen->books[book].clears >= MAX_CLEARS) {
      gen_share_other(gen, event);
      return;
    }
    gen_event(event, EV_CLEAR, book, 0, 0, 0, 0);
    gen->fill_book     = (book + 1) % NUM_BOOKS;
    gen->share_variant ^= 1;
    gen_share_start(gen);
    return;
  }

  if (state->stale || !state->anchored[side]) {
    if (!gen_recover(gen, book, event))
      gen_mixed_normal(gen, book, 0, event);
    return;
  }
  end = window_end(state, side);

  /* Tail of window levels that the final slide spills */
  if (gen->share_variant && gen->share_tail < SHARE_TAIL) {
    gen->share_tail++;
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, end - 299 + gen_below(gen, 300)),
              gen_quantity(gen));
    return;
  }

  /* Deep adds, then in the spill round a new best 400 to 599 ticks better */
  if (!gen->share_variant || gen->shadow->ovf_used < OVF_ENTRIES - gen->share_margin) {
    const level_list_t *list = &state->levels[side];

    key = list->items[0].key > end ? list->items[0].key : end;
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, key + 1 + gen_below(gen, FILL_STEP)),
              gen_quantity(gen));
    gen->fill_count++;
    return;
  }
  key = level_best(&state->levels[side])->key - 400 - gen_below(gen, 200);
  gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), key_price(side, key), gen_quantity(gen));
  gen->share_margin = -1;
}

/* -----------------------------------------------------------------------------
 * Clear and replay
 * -------------------------------------------------------------------------- */
static int gen_replay_order(const void *left, const void *right)
{
  const plan_order_t *a = (const plan_order_t *)left;
  const plan_order_t *b = (const plan_order_t *)right;

  if (a->side != b->side)
    return a->side - b->side;
  if (a->key != b->key)
    return a->key < b->key ? -1 : 1;
  return a->id < b->id ? -1 : a->id > b->id;
}

/* Orders are replayed best first, so the first add sets the anchor at the
 * touch. Without sliding an order outside that window would be an error, so
 * it is left out of the replay. */
static void gen_replay_capture(gen_t *gen, int book)
{
  const order_map_t *orders = &gen->shadow->books[book].orders;
  uint32_t           slot;
  int                index;
  int                kept = 0;
  int64_t            anchor[NUM_SIDES];
  int                anchored[NUM_SIDES] = {0, 0};

  if (orders->size > gen->replay_capacity) {
    gen->replay_capacity = orders->size * 2;
    gen->replay = (plan_order_t *)realloc(gen->replay, (size_t)gen->replay_capacity * sizeof(plan_order_t));
    if (!gen->replay) {
      fprintf(stderr, "sdw_gen: out of memory\n");
      abort();
    }
  }

  gen->replay_size = 0;
  for (slot = 0; slot <= orders->mask; slot++) {
    const order_t *order = &orders->slots[slot];
    plan_order_t  *entry;

    if (!order->used)
      continue;
    entry        = &gen->replay[gen->replay_size++];
    entry->side  = order->side;
    entry->price = order->price;
    entry->key   = price_key(order->side, order->price);
    entry->id    = order->id;
    entry->qty   = order->qty;
  }
  qsort(gen->replay, (size_t)gen->replay_size, sizeof(plan_order_t), gen_replay_order);

  for (index = 0; index < gen->replay_size; index++) {
    plan_order_t *entry = &gen->replay[index];

    if (!anchored[entry->side]) {
      anchored[entry->side] = 1;
      anchor[entry->side]   = floor_step(entry->key) - ANCHOR_OFFSET;
    }
    if (sliding_on || entry->key <= anchor[entry->side] + WINDOW_KEYS - 1)
      gen->replay[kept++] = *entry;
  }
  gen->replay_size     = kept;
  gen->replay_position = 0;
}

static void gen_replay_done(gen_t *gen)
{
  gen->replay_book  = -1;
  gen->replay_phase = REPLAY_IDLE;
  gen->quiet        = 0;
}

static int gen_replay_step(gen_t *gen, gen_event_t *event)
{
  int           book = gen->replay_book;
  plan_order_t *order;

  if (book < 0)
    return 0;

  if (gen->replay_phase == REPLAY_DROP) {
    if (gen->replay_drops > 0 && gen->shadow->books[book].stale) {
      gen->replay_drops--;
      gen_event(event, EV_ADD, book, (int)gen_below(gen, 2), gen_fresh_id(gen, book), (int32_t)gen->books[book].mid,
                gen_quantity(gen));
      return 1;
    }
    gen->replay_phase = REPLAY_CLEAR;
  }

  if (gen->replay_phase == REPLAY_CLEAR) {
    gen_replay_capture(gen, book);
    gen_event(event, EV_CLEAR, book, (int)gen_below(gen, 2), 0, 0, 0);
    gen->replay_phase = REPLAY_ADD;
    if (gen->replay_size == 0)
      gen_replay_done(gen);
    return 1;
  }

  order = &gen->replay[gen->replay_position++];
  gen_event(event, EV_ADD, book, order->side, order->id, order->price, order->qty);
  if (gen->replay_position == gen->replay_size)
    gen_replay_done(gen);
  return 1;
}

/* Errors a feed handler recovers from by clear and replay */
static int gen_recovery_inject(gen_t *gen, int book, gen_event_t *event)
{
  static const int    types[3] = {EV_MODIFY, EV_DELETE, EV_EXECUTE};
  const book_state_t *state    = &gen->shadow->books[book];
  int                 side     = (int)gen_below(gen, 2);
  const order_t      *order    = gen_pick_order(gen, book, side, 0);
  int32_t             mid      = (int32_t)gen->books[book].mid;
  uint32_t            kind     = gen_below(gen, 6);

  if ((kind == 0 && !state->armed) || ((kind == 1 || kind == 4) && !order))
    kind = 5;

  switch (kind) {
  case 0:
    gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), mid, gen_quantity(gen));
    event->seq_set = 1;
    event->seq     = state->expected + 1 + gen_below(gen, 1000);
    break;
  case 1:
    gen_event(event, EV_ADD, book, (int)gen_below(gen, 2), order->id, order->price, gen_quantity(gen));
    break;
  case 2:
    gen_event(event, types[gen_below(gen, 3)], book, side, (UNKNOWN_ID_TAG << 56) | (gen_random(gen) >> 8), mid,
              gen_quantity(gen));
    break;
  case 3:
    if (order && gen_below(gen, 2))
      gen_event(event, gen_below(gen, 2) ? EV_MODIFY : EV_EXECUTE, book, side, order->id, order->price, 0);
    else
      gen_event(event, EV_ADD, book, side, gen_fresh_id(gen, book), mid, 0);
    break;
  case 4:
    gen_event(event, EV_EXECUTE, book, side, order->id, 0, order->qty + 1 + gen_below(gen, 50));
    break;
  default:
    gen_event(event, gen_below(gen, 3) == 0 ? EV_NONE : 6 + (int)gen_below(gen, 2), book, side, gen_random(gen),
              (int32_t)gen_random(gen), (uint32_t)gen_random(gen));
    break;
  }
  return 1;
}

static void gen_replay_start(gen_t *gen, int book, int phase, int drops)
{
  gen->replay_book  = book;
  gen->replay_phase = phase;
  gen->replay_drops = drops;
}

static void gen_recovery(gen_t *gen, gen_event_t *event)
{
  int book;
  int focus = gen->focus_book;

  /* Replay shares the input with the other books */
  if (gen->replay_book >= 0 &&
      (gen_below(gen, 2) || gen->books_mask == (1u << gen->replay_book)) && gen_replay_step(gen, event))
    return;

  /* A book found stale outside an injection is recovered the same way */
  for (book = 0; book < NUM_BOOKS && gen->replay_book < 0; book++)
    if (gen->shadow->books[book].stale && (gen->books_mask & (1u << book))) {
      gen_replay_start(gen, book, REPLAY_DROP, 0);
      gen_replay_step(gen, event);
      return;
    }

  if (gen->profile == GEN_MANY_CLEARS && gen->replay_book < 0 && gen->many_clears < MANY_CLEARS &&
      gen->quiet >= CLEAR_QUIET && gen_book_orders(gen, focus) >= CLEAR_ORDERS) {
    gen->many_clears++;
    gen_replay_start(gen, focus, REPLAY_CLEAR, 0);
    gen_replay_step(gen, event);
    return;
  }

  do
    book = gen_pick_book(gen);
  while (book == gen->replay_book);
  if (gen->profile == GEN_MANY_CLEARS && gen->replay_book != focus && (gen->books_mask & (1u << focus)) &&
      gen_below(gen, 3) == 0)
    book = focus;
  if (book == focus)
    gen->quiet++;

  if (gen->profile == GEN_RECOVERY && gen->replay_book < 0 && gen_below(gen, RECOVERY_RATE) == 0 &&
      gen_recovery_inject(gen, book, event)) {
    gen_replay_start(gen, book, REPLAY_DROP, (int)gen_below(gen, 3));
    return;
  }
  gen_mixed_normal(gen, book, 0, event);
}

/* -----------------------------------------------------------------------------
 * Generator API
 * -------------------------------------------------------------------------- */
static void gen_setup_books(gen_t *gen)
{
  int book;
  int side;

  for (book = 0; book < NUM_BOOKS; book++) {
    gen_book_t *entry = &gen->books[book];

    for (side = 0; side < NUM_SIDES; side++)
      entry->live[side].size = 0;
    entry->clears  = 0;
    entry->recover = 0;
    entry->arm_seq = book == 0 ? 0xFFFFFF00u + gen_below(gen, 0x80) : (uint32_t)gen_random(gen);
    if (!entry->next_id)
      entry->next_id = ((gen_random(gen) & 0xFFFFFull) << 24) | gen_below(gen, 1u << 20);

    /* Books 14 and 15 trade at negative prices and book 13 crosses zero */
    if (book == 13)
      entry->mid = 20;
    else if (book >= 14)
      entry->mid = -3000 - 500 * (book - 14) - (int64_t)gen_below(gen, 100);
    else
      entry->mid = 20000 + 1000 * book + (int64_t)gen_below(gen, 100);
    entry->home  = entry->mid;
    entry->trend = (book & 1) ? 1 : -1;
  }

  gen->phase        = 0;
  gen->burst_left   = 0;
  gen->base         = gen->books[gen->focus_book].mid;
  gen->counter      = 0;
  gen->fill_book    = gen->focus_book;
  gen->fill_count   = 0;
  gen->fill_errors  = 0;
  gen->many_clears  = 0;
  gen->quiet        = 0;
  gen->jump_built   = 0;
  gen->jump_planned = 0;
  gen->jump_wait    = 0;
  gen->jump_events  = 0;
  gen->share_variant = 0;
  gen_replay_done(gen);
}

static void gen_restart(void)
{
  if (!gen_main)
    return;
  model_release(gen_main->shadow);
  model_init(gen_main->shadow);
  gen_setup_books(gen_main);
}

void sdw_gen_init(unsigned seed, int profile)
{
  gen_t *gen = gen_main;
  int    book;
  int    side;

  if (!gen) {
    gen = (gen_t *)calloc(1, sizeof(gen_t));
    if (!gen) {
      fprintf(stderr, "sdw_gen: out of memory\n");
      abort();
    }
    gen->shadow = model_create();
    gen_main    = gen;
  } else {
    model_release(gen->shadow);
    model_init(gen->shadow);
    for (book = 0; book < NUM_BOOKS; book++) {
      for (side = 0; side < NUM_SIDES; side++)
        gen->books[book].live[side].size = 0;
      gen->books[book].next_id = 0;
    }
  }

  gen->rng        = 0x5DEECE66Dull ^ ((uint64_t)seed << 17) ^ seed;
  gen->profile    = profile;
  gen->books_mask = 0xFFFF;
  gen->stamp      = 1000000000ull + gen_below(gen, 1000000);
  gen->focus_book = (int)(seed & 15);
  gen->focus_side = (int)((seed >> 4) & 1);
  gen_setup_books(gen);

  if (!sliding_on && (profile == GEN_LIMIT_MOVE || profile == GEN_WALK || profile == GEN_OVF_FILL ||
                      profile == GEN_JUMP || profile == GEN_BAND_WALK || profile == GEN_OVF_BOOK ||
                      profile == GEN_FLOW_BOOK))
    fprintf(stderr, "sdw_gen: profile %d needs sdw_model_set_sliding(1)\n", profile);
}

void sdw_gen_next(svBitVecVal *beat)
{
  gen_event_t event;

  if (!gen_main)
    sdw_gen_init(1, GEN_MIXED);

  switch (gen_main->profile) {
  case GEN_DRAIN:
    gen_drain(gen_main, &event);
    break;
  case GEN_MODIFY_STREAM:
    gen_modify_stream(gen_main, &event);
    break;
  case GEN_FILL:
    gen_fill(gen_main, &event);
    break;
  case GEN_LIMIT_MOVE:
    gen_limit_move(gen_main, &event);
    break;
  case GEN_WALK:
    gen_walk(gen_main, &event);
    break;
  case GEN_OVF_FILL:
    gen_ovf_fill(gen_main, &event);
    break;
  case GEN_RECOVERY:
  case GEN_MANY_CLEARS:
    gen_recovery(gen_main, &event);
    break;
  case GEN_JUMP:
    gen_jump(gen_main, &event);
    break;
  case GEN_BAND_WALK:
    gen_band_walk(gen_main, &event);
    break;
  case GEN_FLOW_BOOK:
    gen_flow_book(gen_main, &event);
    break;
  case GEN_OVF_BOOK:
    gen_ovf_book(gen_main, &event);
    break;
  default:
    gen_mixed(gen_main, &event);
    break;
  }
  gen_commit(gen_main, &event, beat);
}

void sdw_gen_set_rate_hint(int books_mask)
{
  if (!gen_main)
    sdw_gen_init(1, GEN_MIXED);
  gen_main->books_mask = (unsigned)books_mask & 0xFFFF;
  if (!gen_main->books_mask)
    gen_main->books_mask = 0xFFFF;
}

int sdw_gen_live_orders(void)
{
  return gen_main ? gen_total_orders(gen_main) : 0;
}

int sdw_gen_replay_book(void)
{
  return gen_main ? gen_main->replay_book : -1;
}
