/* Snoqualmie-BNN HDR block register map */

#ifndef SQB_HDR_REGS_H
#define SQB_HDR_REGS_H

#include <stdint.h>

/* Register offsets */
#define SQB_HDR_ID                0x0000u
#define SQB_HDR_CONFIG            0x0004u
#define SQB_HDR_CTRL              0x0008u
#define SQB_HDR_STATUS            0x000Cu
#define SQB_HDR_INT_STATUS        0x0010u
#define SQB_HDR_INT_ENABLE        0x0014u
#define SQB_HDR_PUSH              0x0018u
#define SQB_HDR_PUSH_STATUS       0x001Cu
#define SQB_HDR_ERR_STATUS        0x0020u
#define SQB_HDR_DONE_STATUS       0x0024u
#define SQB_HDR_PERF_CYCLES       0x0030u
#define SQB_HDR_PERF_WAIT_E0      0x0034u
#define SQB_HDR_PERF_WAIT_E1      0x0038u
#define SQB_HDR_PERF_WAIT_E2      0x003Cu
#define SQB_HDR_PERF_WAIT_REF     0x0040u
#define SQB_HDR_PERF_WAIT_OUT     0x0044u
#define SQB_HDR_PERF_WAIT(stream) (0x0034u + 4u * (uint32_t)(stream))

/* Frame registers */
#define SQB_HDR_FRAME_WIDTH       0x0100u
#define SQB_HDR_FRAME_HEIGHT      0x0104u
#define SQB_HDR_FRAME_MODE        0x0108u
#define SQB_HDR_FRAME_ID          0x010Cu
#define SQB_HDR_E0_BASE           0x0110u
#define SQB_HDR_E0_STRIDE         0x0114u
#define SQB_HDR_E1_BASE           0x0118u
#define SQB_HDR_E1_STRIDE         0x011Cu
#define SQB_HDR_E2_BASE           0x0120u
#define SQB_HDR_E2_STRIDE         0x0124u
#define SQB_HDR_REF_BASE          0x0128u
#define SQB_HDR_REF_STRIDE        0x012Cu
#define SQB_HDR_OUT_BASE          0x0130u
#define SQB_HDR_OUT_STRIDE        0x0134u
#define SQB_HDR_BASE(stream)      (0x0110u + 8u * (uint32_t)(stream))
#define SQB_HDR_STRIDE(stream)    (0x0114u + 8u * (uint32_t)(stream))
#define SQB_HDR_STATS_BASE        0x0138u
#define SQB_HDR_E1_RATIO          0x013Cu
#define SQB_HDR_E2_RATIO          0x0140u

/* Global settings */
#define SQB_HDR_BLACK_R           0x0200u
#define SQB_HDR_BLACK_GR          0x0204u
#define SQB_HDR_BLACK_GB          0x0208u
#define SQB_HDR_BLACK_B           0x020Cu
#define SQB_HDR_BLACK(channel)    (0x0200u + 4u * (uint32_t)(channel))
#define SQB_HDR_SAT_LEVEL         0x0210u
#define SQB_HDR_DARK_LEVEL        0x0214u
#define SQB_HDR_SIGMA_K           0x0218u

#define SQB_HDR_ID_VALUE          0x51484452u

/* CONFIG */
#define SQB_HDR_CONFIG_MAX_WIDTH(v)    ((uint32_t)(v) & 0x1FFFu)
#define SQB_HDR_CONFIG_STREAM_BEATS(v) (((uint32_t)(v) >> 16) & 0xFFu)

/* CTRL */
#define SQB_HDR_CTRL_ENABLE       (1u << 0)
#define SQB_HDR_CTRL_ABORT        (1u << 1)
#define SQB_HDR_CTRL_RESUME       (1u << 2)

/* STATUS */
#define SQB_HDR_STATUS_BUSY       (1u << 0)
#define SQB_HDR_STATUS_HALTED     (1u << 1)
#define SQB_HDR_STATUS_ABORTING   (1u << 2)
#define SQB_HDR_STATUS_LEVEL_SHIFT 4
#define SQB_HDR_STATUS_LEVEL_MASK 0x3u
#define SQB_HDR_STATUS_LEVEL(v)   (((uint32_t)(v) >> 4) & 0x3u)
#define SQB_HDR_QUEUE_DEPTH       2u

/* INT_STATUS and INT_ENABLE */
#define SQB_HDR_INT_FRAME_DONE    (1u << 0)
#define SQB_HDR_INT_FRAME_ERROR   (1u << 1)
#define SQB_HDR_INT_PUSH_REFUSED  (1u << 2)
#define SQB_HDR_INT_ABORT_DONE    (1u << 3)
#define SQB_HDR_INT_ALL           0xFu

/* PUSH and PUSH_STATUS */
#define SQB_HDR_PUSH_GO           (1u << 0)
#define SQB_HDR_PUSH_REASON(v)    ((uint32_t)(v) & 0xFu)
#define SQB_HDR_PUSH_FRAME_ID(v)  (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Push reasons, in the order the checks apply */
#define SQB_HDR_PUSH_OK           0u
#define SQB_HDR_PUSH_FULL         1u
#define SQB_HDR_PUSH_WIDTH        2u
#define SQB_HDR_PUSH_HEIGHT       3u
#define SQB_HDR_PUSH_EXPOSURES    4u
#define SQB_HDR_PUSH_RATIO        5u
#define SQB_HDR_PUSH_ALIGN        6u
#define SQB_HDR_PUSH_STRIDE       7u

/* ERR_STATUS */
#define SQB_HDR_ERR_STREAM(v)     ((uint32_t)(v) & 0x7u)
#define SQB_HDR_ERR_RESP(v)       (((uint32_t)(v) >> 4) & 0x3u)
#define SQB_HDR_ERR_VALID         (1u << 8)
#define SQB_HDR_ERR_FRAME_ID(v)   (((uint32_t)(v) >> 16) & 0xFFFFu)

/* DONE_STATUS */
#define SQB_HDR_DONE_FRAME_ID(v)  ((uint32_t)(v) & 0xFFFFu)
#define SQB_HDR_DONE_COUNT(v)     (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Streams */
#define SQB_HDR_STREAM_E0         0u
#define SQB_HDR_STREAM_E1         1u
#define SQB_HDR_STREAM_E2         2u
#define SQB_HDR_STREAM_REF        3u
#define SQB_HDR_STREAM_OUT        4u
#define SQB_HDR_STREAM_STATS      5u

/* AXI responses */
#define SQB_HDR_RESP_SLVERR       2u
#define SQB_HDR_RESP_DECERR       3u

/* FRAME_MODE */
#define SQB_HDR_MODE_CFA_SHIFT    0
#define SQB_HDR_MODE_CFA_MASK     0x3u
#define SQB_HDR_MODE_EXP_SHIFT    4
#define SQB_HDR_MODE_EXP_MASK     0x7u
#define SQB_HDR_MODE_REF_ENABLE   (1u << 8)
#define SQB_HDR_MODE_BANK_SHIFT   12
#define SQB_HDR_MODE_BANK         (1u << 12)
#define SQB_HDR_MODE(cfa, exposures, ref_enable, bank)                      \
  (((uint32_t)(cfa) & 0x3u) | (((uint32_t)(exposures) & 0x7u) << 4) |        \
   ((ref_enable) ? SQB_HDR_MODE_REF_ENABLE : 0u) | (((uint32_t)(bank) & 1u) << 12))

#define SQB_HDR_CFA_RGGB          0u
#define SQB_HDR_CFA_GRBG          1u
#define SQB_HDR_CFA_GBRG          2u
#define SQB_HDR_CFA_BGGR          3u

/* Field masks of the frame registers and global settings */
#define SQB_HDR_DIM_MASK          0x1FFFu
#define SQB_HDR_FRAME_ID_MASK     0xFFFFu
#define SQB_HDR_RATIO_MASK        0xFFFFu
#define SQB_HDR_RATIO_ONE         0x100u
#define SQB_HDR_LEVEL_MASK        0xFFFu
#define SQB_HDR_SIGMA_K_MASK      0xFFu

/* Frame limits and alignment */
#define SQB_HDR_MIN_WIDTH         16u
#define SQB_HDR_MIN_HEIGHT        8u
#define SQB_HDR_MAX_HEIGHT        4096u
#define SQB_HDR_ADDR_ALIGN        16u
#define SQB_HDR_STATS_ALIGN       512u

/* Reset values */
#define SQB_HDR_RATIO_RESET       0x100u
#define SQB_HDR_SAT_LEVEL_RESET   0xFFFu
#define SQB_HDR_SIGMA_K_RESET     0x20u

/* Statistics record */
#define SQB_HDR_STATS_BYTES       272u
#define SQB_HDR_STATS_BINS        64u
#define SQB_HDR_STATS_BIN(i)      (4u * (uint32_t)(i))
#define SQB_HDR_STATS_FRAME_ID    256u
#define SQB_HDR_STATS_SATURATED   260u
#define SQB_HDR_STATS_DARK        264u
#define SQB_HDR_STATS_PIXELS      268u

/* Curve banks, one 32-bit word a knot */
#define SQB_HDR_BANK(bank)        (0x1000u * ((uint32_t)(bank) + 1u))
#define SQB_HDR_CURVE_WEIGHT      0x000u
#define SQB_HDR_CURVE_GHOST       0x080u
#define SQB_HDR_CURVE_TONE        0x100u
#define SQB_HDR_CURVE_SIGMA       0x300u
#define SQB_HDR_CURVE_MOTION      0x400u
#define SQB_HDR_KNOT(bank, curve, knot) \
  (SQB_HDR_BANK(bank) + (uint32_t)(curve) + 4u * (uint32_t)(knot))

#define SQB_HDR_WEIGHT_KNOTS      17u
#define SQB_HDR_GHOST_KNOTS       17u
#define SQB_HDR_TONE_KNOTS        74u
#define SQB_HDR_SIGMA_KNOTS       33u
#define SQB_HDR_MOTION_KNOTS      17u

/* Knot fields */
#define SQB_HDR_WEIGHT_MASK       0x1FFu
#define SQB_HDR_WEIGHT_ONE        256u
#define SQB_HDR_GHOST_MASK        0xFFFu
#define SQB_HDR_TONE_MASK         0xFFFu
#define SQB_HDR_SIGMA_MASK        0xFFFu
#define SQB_HDR_INV_SIGMA_SHIFT   16
#define SQB_HDR_INV_SIGMA_MASK    0xFFFFu
#define SQB_HDR_SIGMA_KNOT(sigma, inv_sigma) \
  (((uint32_t)(sigma) & 0xFFFu) | (((uint32_t)(inv_sigma) & 0xFFFFu) << 16))
#define SQB_HDR_MOTION_MASK       0x7Fu
#define SQB_HDR_ALPHA_ONE         64u

#endif
