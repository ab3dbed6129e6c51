/* =============================================================================
 * sdw_model.h : reference model and event generator API
 * ============================================================================= */

#ifndef SDW_MODEL_H
#define SDW_MODEL_H

#ifdef SDW_DPI
#include "svdpi.h"
#else
#include <stdint.h>
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Sizes and encodings
 * -------------------------------------------------------------------------- */
#define SDW_BEAT_WORDS     8
#define SDW_NUM_BOOKS      16
#define SDW_MAX_ORDERS     32768

#define SDW_EV_ADD         1
#define SDW_EV_MODIFY      2
#define SDW_EV_DELETE      3
#define SDW_EV_EXECUTE     4
#define SDW_EV_CLEAR       5

#define SDW_SIDE_BID       0
#define SDW_SIDE_ASK       1

#define SDW_ERR_SEQ_GAP    1
#define SDW_ERR_TYPE       2
#define SDW_ERR_DUP_ADD    3
#define SDW_ERR_UNKNOWN    4
#define SDW_ERR_ZERO_QTY   5
#define SDW_ERR_OVER_EXEC  6
#define SDW_ERR_STASH_FULL 7
#define SDW_ERR_OVF_FULL   8
#define SDW_ERR_QTY_OVF    9
#define SDW_ERR_WINDOW     10
#define SDW_ERR_SNAP_BUSY  11

/* Counter register byte offsets */
#define SDW_CNT_EVENTS     0x040
#define SDW_CNT_RECORDS    0x044
#define SDW_CNT_ADD        0x048
#define SDW_CNT_MODIFY     0x04C
#define SDW_CNT_DELETE     0x050
#define SDW_CNT_EXECUTE    0x054
#define SDW_CNT_CLEAR      0x058
#define SDW_CNT_ERR_BASE   0x060
#define SDW_OVF_LEVEL      0x028
#define SDW_CNT_SLIDE      0x090

/* Returned by sdw_model_counter for a register the model does not predict */
#define SDW_UNMODELED      0xFFFFFFFFu

/* Generator profiles */
#define GEN_MIXED          0
#define GEN_DRAIN          1
#define GEN_MODIFY_STREAM  2
#define GEN_ERRORS         3
#define GEN_CROSSED        4
#define GEN_FILL           5
#define GEN_LIMIT_MOVE     6
#define GEN_WALK           7
#define GEN_OVF_FILL       8
#define GEN_RECOVERY       9
#define GEN_MANY_CLEARS    10
#define GEN_JUMP           20
#define GEN_BAND_WALK      21
#define GEN_OVF_BOOK       22
#define GEN_FLOW_BOOK      23

/* Consumer beat checks */
#define SDW_BEAT_OK           0
#define SDW_BEAT_BAD_KIND     1
#define SDW_BEAT_BAD_RESERVED 2
#define SDW_BEAT_BAD_FIELD    3
#define SDW_BEAT_BAD_ORDER    4

/* Consumer level lookup */
#define SDW_LEVEL_ABSENT      0
#define SDW_LEVEL_PRESENT     1
#define SDW_LEVEL_NO_COUNT    2

/* -----------------------------------------------------------------------------
 * Model
 * -------------------------------------------------------------------------- */
/* A reset also empties the generator's books, so a beat drawn before the reset
 * and not yet accepted must be dropped rather than offered again. */
void     sdw_model_reset(void);
int      sdw_model_apply(const svBitVecVal *beat, svBitVecVal *rec0, svBitVecVal *rec1);
int      sdw_model_stale(int book);
int      sdw_model_epoch(int book);
unsigned sdw_model_err_count(int bit);
unsigned sdw_model_err_status(void);
unsigned sdw_model_counter(int offset);
int      sdw_model_level_count(int book, int side);
void     sdw_model_level(int book, int side, int index, int *price, unsigned *qty, unsigned *count);
int      sdw_model_live_orders(void);
int      sdw_model_anchor(int book, int side, long long *anchor);

/* APB write mirrors, called only while no event is in flight */
void     sdw_model_err_clear(unsigned mask);
void     sdw_model_counter_clear(void);

/* Internal consistency walk, returns the number of faults found */
int      sdw_model_audit(void);

/* Order table candidate sets of one order ID */
void     sdw_model_hash(int book, unsigned long long order_id, unsigned *set0, unsigned *set1);

/* Anchor sliding and the overflow store. The switch is kept across
 * sdw_model_reset and must only change while every book is empty. */
void     sdw_model_set_sliding(int on);
int      sdw_model_sliding(void);
int      sdw_model_ovf_occupancy(void);
int      sdw_model_ovf_high_water(void);
int      sdw_model_ovf_levels(int book, int side);
unsigned sdw_model_slides(void);

/* The last event's book as its record shows it, after the event's changes and
 * before its own slide: overflow levels of both sides, and levels of one side */
int      sdw_model_record_ovf(void);
int      sdw_model_record_levels(int side);

/* Beat 0 of the last event with the order's side instead of the beat's:
 * returns 1 for a modify, delete or execute dropped by the stale or sequence
 * check whose order the book still holds, else 0 */
int      sdw_model_order_top(svBitVecVal *rec0);

/* Anchor move of one side made by the last applied event: returns 1 when that
 * side slid, with the levels it moved to or from overflow (a spill that found
 * the store full counts) and the anchors before and after. */
int      sdw_model_last_slide(int side, int *levels, long long *from, long long *to);

/* -----------------------------------------------------------------------------
 * Consumer book
 * -------------------------------------------------------------------------- */
void     sdw_consumer_reset(void);
int      sdw_consumer_apply(const svBitVecVal *beat);
int      sdw_consumer_level(int book, int side, int price, unsigned *qty, unsigned *count);
int      sdw_consumer_equals_model(int book);

/* -----------------------------------------------------------------------------
 * Generator
 * -------------------------------------------------------------------------- */
void     sdw_gen_init(unsigned seed, int profile);
void     sdw_gen_next(svBitVecVal *beat);
void     sdw_gen_set_rate_hint(int books_mask);

/* Live orders in the generator's own copy of the books */
int      sdw_gen_live_orders(void);

/* Book being cleared and replayed, or -1 */
int      sdw_gen_replay_book(void);

#ifdef __cplusplus
}
#endif

#endif
