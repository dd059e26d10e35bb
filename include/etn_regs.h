/* ==========================================================================
 * etn_regs.h : Etna-BDT register map
 * ========================================================================== */

#ifndef ETN_REGS_H
#define ETN_REGS_H

/* Offsets */
#define ETN_ID              0x000u
#define ETN_VERSION         0x004u
#define ETN_BUILD           0x008u
#define ETN_CTRL            0x010u
#define ETN_STATUS          0x014u
#define ETN_MODEL_BASE      0x020u
#define ETN_MODEL_LEN       0x024u
#define ETN_MODEL_LINE      0x028u
#define ETN_MODEL_STRIDE    0x02Cu
#define ETN_MODEL_CRC       0x030u
#define ETN_SWAP_ORBIT      0x034u
#define ETN_ORBIT_LEN       0x040u
#define ETN_BX_STATUS       0x044u
#define ETN_ORBIT_COUNT     0x048u
#define ETN_PRESCALE(c)     (0x050u + 4u * (c))
#define ETN_RATE_WINDOW     0x060u
#define ETN_RATE_SEQ        0x064u
#define ETN_RATE_COUNT(c)   (0x070u + 4u * (c))
#define ETN_ERR_SHORT       0x080u
#define ETN_ERR_LONG        0x084u
#define ETN_ERR_LATE        0x088u
#define ETN_ERR_MISSING     0x08Cu
#define ETN_ERR_EXTRA       0x090u
#define ETN_ERR_STRAY       0x094u
#define ETN_ERR_ORBIT       0x098u
#define ETN_ERR_PLAY        0x09Cu
#define ETN_IRQ_STATUS      0x0A0u
#define ETN_IRQ_ENABLE      0x0A4u
#define ETN_SPY_BASE        0x100u
#define ETN_SPY_STRIDE      0x104u
#define ETN_SPY_LINES       0x108u
#define ETN_SPY_FRAMES      0x10Cu
#define ETN_SPY_PARK        0x110u
#define ETN_SPY_FRAME       0x114u
#define ETN_SPY_SKIPPED     0x118u
#define ETN_SPY_STAT_BASE   0x11Cu
#define ETN_PLAY_BASE       0x140u
#define ETN_PLAY_STRIDE     0x144u
#define ETN_PLAY_LINES      0x148u
#define ETN_PLAY_FRAMES     0x14Cu
#define ETN_PLAY_PARK       0x150u
#define ETN_PLAY_FRAME      0x154u
#define ETN_SCRUB           0x180u
#define ETN_SCRUB_STEP      0x184u
#define ETN_SCRUB_PASS      0x188u
#define ETN_ERR_PARITY      0x18Cu
#define ETN_PERR_INFO       0x190u
#define ETN_PERR_ORBIT      0x194u
#define ETN_PARITY_INJECT   0x198u

/* Values */
#define ETN_ID_VALUE        0x45544E41u
#define ETN_VERSION_VALUE   0x00010002u

/* BUILD fields */
#define ETN_BUILD_FEATURES(v)  ((v) & 0xFFu)
#define ETN_BUILD_ENGINES(v)   (((v) >> 8) & 0x1Fu)
#define ETN_BUILD_DEPTH(v)     (((v) >> 16) & 0xFu)
#define ETN_BUILD_CLASSES(v)   (((v) >> 24) & 0x7u)

/* CTRL bits */
#define ETN_CTRL_RUN        (1u << 0)
#define ETN_CTRL_LOAD       (1u << 1)
#define ETN_CTRL_ABORT      (1u << 2)
#define ETN_CTRL_SWAP       (1u << 3)
#define ETN_CTRL_SPY_EN     (1u << 4)
#define ETN_CTRL_SPY_SCORE  (1u << 5)
#define ETN_CTRL_SPY_PARK   (1u << 6)
#define ETN_CTRL_PLAY_EN    (1u << 8)
#define ETN_CTRL_PLAY_PARK  (1u << 9)

/* STATUS bits */
#define ETN_STATUS_MODEL_OK   (1u << 0)
#define ETN_STATUS_BUSY       (1u << 1)
#define ETN_STATUS_DRAIN      (1u << 2)
#define ETN_STATUS_LOAD_WAIT  (1u << 3)
#define ETN_STATUS_CAUSE(v)   (((v) >> 4) & 0xFu)
#define ETN_STATUS_LOCKED     (1u << 8)
#define ETN_STATUS_SPY_BUSY   (1u << 9)
#define ETN_STATUS_PLAY_SRC   (1u << 10)
#define ETN_STATUS_PLAY_BUSY  (1u << 11)
#define ETN_STATUS_ACTIVE     (1u << 12)
#define ETN_STATUS_VALID0     (1u << 13)
#define ETN_STATUS_VALID1     (1u << 14)
#define ETN_STATUS_VALID(b)   (1u << (13 + (b)))
#define ETN_STATUS_SWAP_PEND  (1u << 15)
#define ETN_STATUS_SWAP_CAUSE(v)  (((v) >> 16) & 0xFu)
#define ETN_STATUS_PERR0      (1u << 20)
#define ETN_STATUS_PERR1      (1u << 21)
#define ETN_STATUS_PERR(b)    (1u << (20 + (b)))

/* Load causes */
#define ETN_CAUSE_NONE      0u
#define ETN_CAUSE_OK        1u
#define ETN_CAUSE_SLVERR    2u
#define ETN_CAUSE_DECERR    3u
#define ETN_CAUSE_CRC       4u
#define ETN_CAUSE_HEADER    5u
#define ETN_CAUSE_LENGTH    6u
#define ETN_CAUSE_ABORT     7u
#define ETN_CAUSE_PARAM     8u
#define ETN_CAUSE_SWAP      9u

/* Swap causes */
#define ETN_SWAP_NONE        0u
#define ETN_SWAP_DONE        1u
#define ETN_SWAP_NO_SHADOW   2u
#define ETN_SWAP_LOAD_BUSY   3u
#define ETN_SWAP_ACTIVATING  4u
#define ETN_SWAP_UNLOCKED    5u
#define ETN_SWAP_WITH_LOAD   6u
#define ETN_SWAP_PENDING     7u
#define ETN_SWAP_TARGET      8u
#define ETN_SWAP_ABORT       9u

/* Interrupt bits */
#define ETN_IRQ_LOAD_DONE   (1u << 0)
#define ETN_IRQ_LOAD_ERR    (1u << 1)
#define ETN_IRQ_INPUT_ERR   (1u << 2)
#define ETN_IRQ_ORBIT_ERR   (1u << 3)
#define ETN_IRQ_SPY_START   (1u << 4)
#define ETN_IRQ_SPY_DONE    (1u << 5)
#define ETN_IRQ_SPY_ERR     (1u << 6)
#define ETN_IRQ_PLAY_START  (1u << 7)
#define ETN_IRQ_PLAY_DONE   (1u << 8)
#define ETN_IRQ_PLAY_ERR    (1u << 9)
#define ETN_IRQ_SWAP_DONE   (1u << 10)
#define ETN_IRQ_SWAP_ERR    (1u << 11)
#define ETN_IRQ_PERR        (1u << 12)

/* SCRUB fields */
#define ETN_SCRUB_EN                 (1u << 31)
#define ETN_SCRUB_WINDOW(first, last) (((first) & 0xFFFu) | (((last) & 0xFFFu) << 16))
#define ETN_SCRUB_STEP_OF(v, b)      (((v) >> (8 * (b))) & 0xFFu)
#define ETN_SCRUB_PASS_OF(v, b)      (((v) >> (16 * (b))) & 0xFFFFu)

/* PERR_INFO fields */
#define ETN_PERR_INFO_BX(v)     ((v) & 0xFFFu)
#define ETN_PERR_INFO_PERR(v)   (((v) >> 12) & 0xFu)
#define ETN_PERR_INFO_BANK(v)   (((v) >> 16) & 0x1u)
#define ETN_PERR_INFO_SCRUB(v)  (((v) >> 17) & 0x1u)
#define ETN_PERR_INFO_STEP(v)   (((v) >> 24) & 0xFFu)

/* PARITY_INJECT fields */
#define ETN_INJECT_ARM               (1u << 31)
#define ETN_INJECT(word, lanes)      (((word) & 0xFFFFu) | (((lanes) & 0xFFu) << 16))

/* Trigger word PERR field, bit number in the 128-bit word, and the scrub event status */
#define ETN_WORD_PERR        116
#define ETN_EVENT_SCRUB      6u

/* Reset values */
#define ETN_RST_MODEL_LINE    4096u
#define ETN_RST_MODEL_STRIDE  4096u
#define ETN_RST_ORBIT_LEN     3564u
#define ETN_RST_PRESCALE      1u
#define ETN_RST_RATE_WINDOW   40000000u

#endif /* ETN_REGS_H */
