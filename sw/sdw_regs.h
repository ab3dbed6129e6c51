/* =============================================================================
 * sdw_regs.h : Sandalwood-OBB register offsets and fields
 * ============================================================================= */

#ifndef SDW_REGS_H
#define SDW_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Offsets from the APB base
 * -------------------------------------------------------------------------- */
#define SDW_ID                  0x000u
#define SDW_VERSION             0x004u
#define SDW_STATUS              0x008u
#define SDW_STALE               0x00Cu
#define SDW_ERR_STATUS          0x010u
#define SDW_IRQ_ENABLE          0x014u
#define SDW_IRQ_STATUS          0x018u
#define SDW_COUNTER_CLEAR       0x01Cu
#define SDW_SNAP_CTRL           0x020u
#define SDW_SNAP_STATUS         0x024u
#define SDW_OVF_LEVEL           0x028u
#define SDW_STASH_LEVEL         0x02Cu
#define SDW_SCRUB_STATUS        0x030u
#define SDW_EPOCH_LO            0x034u
#define SDW_EPOCH_HI            0x038u
#define SDW_CNT_EVENTS          0x040u
#define SDW_CNT_RECORDS         0x044u
#define SDW_CNT_ADD             0x048u
#define SDW_CNT_MODIFY          0x04Cu
#define SDW_CNT_DELETE          0x050u
#define SDW_CNT_EXECUTE         0x054u
#define SDW_CNT_CLEAR           0x058u
#define SDW_CNT_REFILL          0x05Cu
#define SDW_CNT_ERR(n)          (0x060u + 4u * (uint32_t)(n))
#define SDW_CNT_SLIDE           0x090u
#define SDW_CNT_SNAPSHOT        0x094u

/* -----------------------------------------------------------------------------
 * Fixed values
 * -------------------------------------------------------------------------- */
#define SDW_ID_VALUE            0x53445742u
#define SDW_VERSION_VALUE       0x00010000u
#define SDW_NUM_BOOKS           16u

/* -----------------------------------------------------------------------------
 * STATUS
 * -------------------------------------------------------------------------- */
#define SDW_STATUS_INIT_DONE    (1u << 0)
#define SDW_STATUS_SNAP_ACTIVE  (1u << 1)
#define SDW_STATUS_CLEAR_WAIT   (1u << 2)

/* -----------------------------------------------------------------------------
 * Error bits of ERR_STATUS, IRQ_ENABLE, IRQ_STATUS and CNT_ERR(n)
 * -------------------------------------------------------------------------- */
#define SDW_ERR_SEQ_GAP         1u
#define SDW_ERR_TYPE            2u
#define SDW_ERR_DUP_ADD         3u
#define SDW_ERR_UNKNOWN         4u
#define SDW_ERR_ZERO_QTY        5u
#define SDW_ERR_OVER_EXEC       6u
#define SDW_ERR_STASH_FULL      7u
#define SDW_ERR_OVF_FULL        8u
#define SDW_ERR_QTY_OVF         9u
#define SDW_ERR_WINDOW          10u
#define SDW_ERR_SNAP_BUSY       11u
#define SDW_ERR_FIRST           SDW_ERR_SEQ_GAP
#define SDW_ERR_LAST            SDW_ERR_SNAP_BUSY

#define SDW_ERR_BIT(n)          (1u << (n))
#define SDW_ERR_ALL             0x00000FFEu

/* -----------------------------------------------------------------------------
 * IRQ_ENABLE and IRQ_STATUS
 * -------------------------------------------------------------------------- */
#define SDW_IRQ_STALE           (1u << 16)
#define SDW_IRQ_ALL             (SDW_ERR_ALL | SDW_IRQ_STALE)

/* -----------------------------------------------------------------------------
 * COUNTER_CLEAR
 * -------------------------------------------------------------------------- */
#define SDW_COUNTER_CLEAR_ALL   (1u << 0)

/* -----------------------------------------------------------------------------
 * SNAP_CTRL and SNAP_STATUS
 * -------------------------------------------------------------------------- */
#define SDW_SNAP_CTRL_BOOK(b)   ((uint32_t)(b) & 0xFu)
#define SDW_SNAP_CTRL_START     (1u << 8)
#define SDW_SNAP_STATUS_BUSY    (1u << 0)
#define SDW_SNAP_STATUS_BOOK(v) (((v) >> 4) & 0xFu)

/* -----------------------------------------------------------------------------
 * Level registers
 * -------------------------------------------------------------------------- */
#define SDW_OVF_LEVEL_OCCUPANCY(v)    ((v) & 0x1FFu)
#define SDW_OVF_LEVEL_HIGH_WATER(v)   (((v) >> 16) & 0x1FFu)
#define SDW_STASH_LEVEL_OCCUPANCY(v)  ((v) & 0x1Fu)
#define SDW_STASH_LEVEL_HIGH_WATER(v) (((v) >> 16) & 0x1Fu)
#define SDW_SCRUB_STATUS_PASSES(v)    ((v) & 0xFFFFu)

/* -----------------------------------------------------------------------------
 * Epoch of one book from EPOCH_LO (books 0 to 7) or EPOCH_HI (books 8 to 15)
 * -------------------------------------------------------------------------- */
#define SDW_EPOCH_REG(b)        ((b) < 8u ? SDW_EPOCH_LO : SDW_EPOCH_HI)
#define SDW_EPOCH_FIELD(v, b)   (((v) >> (4u * ((b) & 7u))) & 0xFu)

#endif
