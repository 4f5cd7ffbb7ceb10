#ifndef HDP_REGS_H
#define HDP_REGS_H

#include <stdint.h>

/* Global registers */
#define HDP_ID                  0x000u
#define HDP_BUILD               0x004u
#define HDP_VERSION             0x008u
#define HDP_CMD_WORD0           0x010u
#define HDP_CMD_WORD1           0x014u
#define HDP_QUEUE_STATUS        0x018u
#define HDP_COMPLETION          0x01Cu
#define HDP_IRQ_STATUS          0x020u
#define HDP_IRQ_ENABLE          0x024u
#define HDP_CONV_THRESHOLD      0x030u
#define HDP_SINGULAR_THRESHOLD  0x034u
#define HDP_VERIFY_MARGIN       0x038u
#define HDP_WAIT_TIMEOUT        0x03Cu
#define HDP_LEASE_TIMEOUT       0x040u
#define HDP_ALIGN_CORR_LEN      0x044u
#define HDP_ALIGN_MIN_PEAK      0x048u
#define HDP_VERIFY_FLOOR        0x04Cu
#define HDP_EP_PEAK             0x050u
#define HDP_WIDE_MODE           0x054u  /* builds with WIDE_MODE 1 only */
#define HDP_PAIRING(c)          (0x080u + 4u * (c))  /* builds with cross terms only */

#define HDP_ID_VALUE            0x48445031u
#define HDP_VERSION_VALUE       0x00010001u  /* release 1.1 */
#define HDP_VERSION_MAJOR(v)    (((v) >> 16) & 0xFFFFu)
#define HDP_VERSION_MINOR(v)    ((v) & 0xFFFFu)

/* Reset values */
#define HDP_CONV_THRESHOLD_RESET     0x3A800000u
#define HDP_SINGULAR_THRESHOLD_RESET 0x37800000u
#define HDP_VERIFY_MARGIN_RESET      0x3F600000u
#define HDP_WAIT_TIMEOUT_RESET       0x00100000u
#define HDP_LEASE_TIMEOUT_RESET      0x00010000u
#define HDP_ALIGN_CORR_LEN_RESET     256u
#define HDP_ALIGN_MIN_PEAK_RESET     0x3F000000u
#define HDP_VERIFY_FLOOR_RESET       0x33D6BF95u
#define HDP_EP_PEAK_RESET            0x00002E00u
#define HDP_SETTLE_RESET             256u
#define HDP_CFR_THRESHOLD_RESET      0x80008000u
#define HDP_CFR_WINDOW_RESET         0x00000404u
#define HDP_PLIM_THRESHOLD_RESET     0xFFFFFFFFu

/* BUILD fields */
#define HDP_BUILD_CHANNELS(v)      ((v) & 0xFu)
#define HDP_BUILD_POLY_ORDER(v)    (((v) >> 4) & 0xFu)
#define HDP_BUILD_MEMORY_DEPTH(v)  (((v) >> 8) & 0xFu)
#define HDP_BUILD_LUT_NODES(v)     (((v) >> 12) & 0x7Fu)
#define HDP_BUILD_CROSS_TERMS(v)   (((v) >> 20) & 0x7u)
#define HDP_BUILD_WIDE             (1u << 24)

/* WIDE_MODE bits: pair k joins channels 2k and 2k+1 */
#define HDP_WIDE_PAIR(k)           (1u << (k))
#define HDP_WIDE_PAIR_OF(c)        ((c) >> 1)
#define HDP_WIDE_EVEN(k)           (2u * (k))

/* QUEUE_STATUS fields */
#define HDP_QUEUE_COUNT(v)         ((v) & 0x1Fu)
#define HDP_COMPL_COUNT(v)         (((v) >> 8) & 0x1Fu)
#define HDP_QUEUE_OVERFLOW         (1u << 16)

/* COMPLETION fields */
#define HDP_COMPL_STATUS(v)        ((v) & 0xFu)
#define HDP_COMPL_OPCODE(v)        (((v) >> 4) & 0xFu)
#define HDP_COMPL_CHANNEL(v)       (((v) >> 8) & 0x7u)
#define HDP_COMPL_TAG(v)           (((v) >> 16) & 0xFFu)
#define HDP_COMPL_VALID            (1u << 31)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define HDP_IRQ_COMPLETION         (1u << 0)
#define HDP_IRQ_OVERFLOW           (1u << 1)
#define HDP_IRQ_FAULT              (1u << 2)
#define HDP_IRQ_COMPL_FULL         (1u << 3)

/* PAIRING fields, cross term j in byte j */
#define HDP_CROSS_TERMS_MAX        4u
#define HDP_XTERM_OFFSET_LEAD      (-1)
#define HDP_XTERM_OFFSET_LAG_MAX   3
#define HDP_XTERM(j, delay, offset) \
  ((1u | (((uint32_t)(delay) & 0x7u) << 1) | (((uint32_t)(offset) & 0x7u) << 4)) << (8u * (j)))
#define HDP_XTERM_ENABLE(j)        (1u << (8u * (j)))
#define HDP_XTERM_DELAY(v, j)      (((v) >> (8u * (j) + 1u)) & 0x7u)
#define HDP_XTERM_OFFSET(v, j)     ((int)(((v) >> (8u * (j) + 4u)) & 0x7u) - \
                                    (int)((((v) >> (8u * (j) + 6u)) & 0x1u) << 3))

/* Channel registers, channel c at HDP_CHAN(c) + offset */
#define HDP_CHAN(c)                (0x100u + 0x40u * (c))
#define HDP_CH_STATUS              0x00u
#define HDP_CH_EP                  0x04u
#define HDP_CH_SNAP_STATUS         0x08u
#define HDP_CH_SNAP_EP             0x0Cu
#define HDP_CH_LOOP_DELAY          0x10u
#define HDP_CH_SETTLE              0x14u
#define HDP_CH_CFR_THRESHOLD       0x18u
#define HDP_CH_CFR_WINDOW          0x1Cu
#define HDP_CH_PULSE_ADDR          0x20u
#define HDP_CH_PULSE_DATA          0x24u
#define HDP_CH_PLIM_THRESHOLD      0x28u
#define HDP_CH_PLIM_CONFIG         0x2Cu
#define HDP_CH_METER_IN            0x30u
#define HDP_CH_METER_OUT           0x34u
#define HDP_CH_SAT_COUNT           0x38u
#define HDP_CH_CFR_SKIPPED         0x3Cu

/* STATUS and SNAP_STATUS fields */
#define HDP_STATUS_STATE(v)        ((v) & 0x7u)
#define HDP_STATUS_ROUND(v)        (((v) >> 8) & 0xFFu)
#define HDP_STATUS_CONVERGED       (1u << 16)
#define HDP_STATUS_FAULT           (1u << 17)
#define HDP_STATUS_POLY_STAGED     (1u << 18)
#define HDP_STATUS_TABLE_STAGED    (1u << 19)
#define HDP_STATUS_COMMIT_ARMED    (1u << 20)
#define HDP_STATUS_LEASE_HELD      (1u << 21)
#define HDP_STATUS_VALID_CAPTURE   (1u << 22)
#define HDP_STATUS_ALIGNED         (1u << 23)

/* Channel configuration fields */
#define HDP_CFR_THRESHOLD(stage1, stage2) (((uint32_t)(stage2) << 16) | ((stage1) & 0xFFFFu))
#define HDP_CFR_WINDOW(stage1, stage2)    ((((stage2) & 0xFu) << 8) | ((stage1) & 0xFu))
#define HDP_PULSE_ADDR(stage, tap)        ((((stage) & 1u) << 8) | ((tap) & 0x3Fu))
#define HDP_PULSE_DATA(q, i)              (((uint32_t)((q) & 0xFFFF) << 16) | ((i) & 0xFFFFu))
#define HDP_PLIM_BLOCK_LOG2(b)            ((b) & 0xFu)
#define HDP_PLIM_ENABLE                   (1u << 8)
#define HDP_PLIM_METER_LOG2(p)            (((p) & 0xFu) << 12)

/* Memory windows */
#define HDP_WIN_REF(a)             (0x10000u + 4u * (a))
#define HDP_WIN_OBS(a)             (0x14000u + 4u * (a))
#define HDP_WIN_COEF(c)            (0x18000u + 0x1000u * (c))
#define HDP_COEF_POLY_ACTIVE(j)    (0x000u + 8u * (j))
#define HDP_COEF_POLY_SHADOW(j)    (0x100u + 8u * (j))
#define HDP_COEF_LUT_ACTIVE(i)     (0x200u + 8u * (i))
#define HDP_COEF_LUT_SHADOW(i)     (0x400u + 8u * (i))
#define HDP_COEF_CROSS_ACTIVE(i)   (0x600u + 8u * (i))
#define HDP_COEF_CROSS_SHADOW(i)   (0x700u + 8u * (i))
#define HDP_COEF_PAIRING_ACTIVE    0x800u  /* PAIRING format */
#define HDP_COEF_PAIRING_SHADOW    0x804u
/* Cross coefficient of term j and order k (2 to K) */
#define HDP_CROSS_INDEX(j, k, order) ((j) * ((order) - 1u) + (k) - 2u)

/* Command word 0 */
#define HDP_CMD(op, ch, tag, arg)  (((uint32_t)(arg) << 16) | (((tag) & 0xFFu) << 8) | \
                                    (((ch) & 0xFu) << 4) | ((op) & 0xFu))

/* Opcodes */
#define HDP_OP_CAPTURE             1u
#define HDP_OP_ALIGN               2u
#define HDP_OP_SOLVE               3u
#define HDP_OP_LMS                 4u
#define HDP_OP_COMMIT              5u
#define HDP_OP_VERIFY              6u
#define HDP_OP_STATUS              7u
#define HDP_OP_CLEAR               8u

/* Argument A fields */
#define HDP_CAPTURE_LEN(len)       ((len) & 0x1FFFu)
#define HDP_CAPTURE_LEN_MIN        64u
#define HDP_CAPTURE_LEN_MAX(cross_terms) ((cross_terms) ? 3956u : 3960u)
#define HDP_ALIGN_WIN(win)         ((win) & 0x7Fu)
#define HDP_ALIGN_WIN_MAX          64u
#define HDP_STAGE_POLY             0u
#define HDP_STAGE_LUT              1u
#define HDP_SOLVE_ILA              (0u << 4)
#define HDP_SOLVE_TWO_PASS         (1u << 4)
#define HDP_EXPONENT(e)            (((e) & 0x3Fu) << 8)   /* lambda or mu = 2^-e */
#define HDP_LAMBDA_EXPONENT_MAX    63u
#define HDP_MU_EXPONENT_MIN        4u
#define HDP_MU_EXPONENT_MAX        31u
#define HDP_AT_NOW                 0u
#define HDP_AT_SAMPLE              1u
#define HDP_AT_NEXT_TDD            2u

/* Argument B fields */
#define HDP_TRIG_NOW               0u
#define HDP_TRIG_TDD_ON            1u
#define HDP_LMS_SWEEPS(n)          ((n) & 0xFFu)
#define HDP_LMS_SWEEPS_MAX         255u
#define HDP_COMMIT_AHEAD_MAX       (1u << 24)

/* Status codes */
#define HDP_ST_OK                  0u
#define HDP_ST_ROLLED_BACK         1u
#define HDP_ST_BAD_COMMAND         2u
#define HDP_ST_BAD_CHANNEL         3u
#define HDP_ST_STATE               4u
#define HDP_ST_NOT_CONVERGED       5u
#define HDP_ST_NO_CAPTURE          6u
#define HDP_ST_STALE_CAPTURE       7u
#define HDP_ST_NOT_ALIGNED         8u
#define HDP_ST_ALIGN_RANGE         9u
#define HDP_ST_CAPTURE_ABORT       10u
#define HDP_ST_SINGULAR            11u
#define HDP_ST_NOTHING_STAGED      12u
#define HDP_ST_LATE                13u
#define HDP_ST_TIMEOUT             14u
#define HDP_ST_FAULT               15u

/* Channel states */
#define HDP_STATE_IDLE             0u
#define HDP_STATE_POLY             1u
#define HDP_STATE_TABLE            2u
#define HDP_STATE_TRACKING         3u
#define HDP_STATE_FAULT            4u

/* Queue depths */
#define HDP_CMD_QUEUE_DEPTH        16u
#define HDP_COMPL_FIFO_DEPTH       16u

#endif
