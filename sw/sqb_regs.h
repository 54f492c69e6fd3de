/* Snoqualmie-BNN register map */

#ifndef SQB_REGS_H
#define SQB_REGS_H

#include <stdint.h>

/* Register offsets */
#define SQB_ID                 0x0000u
#define SQB_CTRL               0x0004u
#define SQB_STATUS             0x0008u
#define SQB_INT_STATUS         0x000Cu
#define SQB_INT_ENABLE         0x0010u
#define SQB_JOB_BASE           0x0014u
#define SQB_JOB_SIZE           0x0018u
#define SQB_JOB_PROD           0x001Cu
#define SQB_JOB_CONS           0x0020u
#define SQB_JOB_FETCH          0x0024u
#define SQB_EVQ_BASE           0x0028u
#define SQB_EVQ_SIZE           0x002Cu
#define SQB_EVQ_PROD           0x0030u
#define SQB_FRAME_THRESH       0x0034u
#define SQB_FRAME_COUNT        0x0038u
#define SQB_COAL_TIMEOUT       0x003Cu
#define SQB_RETRY              0x0040u
#define SQB_WT_BASE            0x0044u
#define SQB_CAND_THRESH        0x0048u
#define SQB_LAST_ERROR         0x004Cu
#define SQB_DBG_ADDR           0x0050u
#define SQB_DBG_DATA           0x0054u
#define SQB_BUILD              0x0058u
#define SQB_PERF_TOTAL         0x0080u
#define SQB_PERF_ISSUE         0x0084u
#define SQB_PERF_STALL_WEIGHT  0x0088u
#define SQB_PERF_STALL_INPUT   0x008Cu
#define SQB_PERF_STALL_CREDIT  0x0090u
#define SQB_PERF_STALL_BANK    0x0094u
#define SQB_PERF_MAX_GAP       0x0098u
#define SQB_PERF_LAYERS        0x009Cu
#define SQB_PERF_LAYER(i)      (0x0100u + 4u * (uint32_t)(i))

#define SQB_ID_VALUE           0x53514231u

/* Table windows */
#define SQB_OPC_WINDOW         0x1000u
#define SQB_OPC_ENTRIES        64u
#define SQB_OPC_WORDS          4u
#define SQB_OPC_WORD(e, w)     (SQB_OPC_WINDOW + 16u * (uint32_t)(e) + 4u * (uint32_t)(w))
#define SQB_THR_WINDOW         0x2000u
#define SQB_THR_ENTRIES        2048u
#define SQB_THR_ENTRY(i)       (SQB_THR_WINDOW + 4u * (uint32_t)(i))

/* CTRL */
#define SQB_CTRL_ENABLE        (1u << 0)
#define SQB_CTRL_ABORT         (1u << 1)
#define SQB_CTRL_EVQ_RESTART   (1u << 2)
#define SQB_CTRL_SOFT_RESET    (1u << 3)

/* STATUS */
#define SQB_STATUS_BUSY        (1u << 0)
#define SQB_STATUS_HALTED      (1u << 1)
#define SQB_STATUS_EVQ_STOPPED (1u << 2)
#define SQB_STATUS_EVQ_OVERFLOW (1u << 3)
#define SQB_STATUS_FRAME_OPEN  (1u << 4)
#define SQB_STATUS_SOFT_RESET  (1u << 5)

/* INT_STATUS and INT_ENABLE */
#define SQB_INT_FRAME          (1u << 0)
#define SQB_INT_ERROR          (1u << 1)
#define SQB_INT_EVQ_OVERFLOW   (1u << 2)
#define SQB_INT_EVQ_FAULT      (1u << 3)
#define SQB_INT_ALL            0xFu

/* Ring and queue registers */
#define SQB_JOB_BASE_MASK      0xFFFFFFE0u
#define SQB_JOB_SIZE_MASK      0x1FFu
#define SQB_JOB_INDEX_MASK     0xFFu
#define SQB_JOB_SIZE_MIN       2u
#define SQB_JOB_SIZE_MAX       256u
#define SQB_JOB_POSTED(size, prod, cons) \
  (((uint32_t)(prod) + (uint32_t)(size) - (uint32_t)(cons)) % (uint32_t)(size))
#define SQB_JOB_FREE(size, prod, cons) \
  ((uint32_t)(size) - 1u - SQB_JOB_POSTED(size, prod, cons))
#define SQB_EVQ_BASE_MASK      0xFFFFFFF0u
#define SQB_EVQ_SIZE_MASK      0x1FFFu
#define SQB_EVQ_PROD_MASK      0xFFFu
#define SQB_EVQ_SIZE_MIN       2u
#define SQB_EVQ_SIZE_MAX       4096u
#define SQB_FRAME_THRESH_MASK  0xFFFFu
#define SQB_FRAME_COUNT_MASK   0xFFFFu
#define SQB_RETRY_MASK         0xFFFFu
#define SQB_RETRY_MIN          1u
#define SQB_RETRY_RESET        64u
#define SQB_CAND_THRESH_MASK   0xFFFFu

/*
 * The block refuses a write to CTRL, JOB_BASE, JOB_SIZE, JOB_PROD, EVQ_BASE, EVQ_SIZE,
 * RETRY, WT_BASE or CAND_THRESH that breaks its rule in the interface specification
 * (Register map, Changing settings, Refused writes). The write completes with
 * SQB_RESP_SLVERR and the register keeps its value. A CTRL write that sets
 * SQB_CTRL_ENABLE without SQB_CTRL_SOFT_RESET is refused while JOB_SIZE is below
 * SQB_JOB_SIZE_MIN or EVQ_SIZE is below SQB_EVQ_SIZE_MIN, so program both before you
 * enable the block. A JOB_PROD write that moves the index on by more than
 * SQB_JOB_FREE(JOB_SIZE, JOB_PROD, JOB_CONS) slots is refused, so read JOB_CONS before
 * you post.
 */

/* LAST_ERROR */
#define SQB_LAST_ERROR_INDEX_SHIFT  0
#define SQB_LAST_ERROR_INDEX_MASK   0xFFu
#define SQB_LAST_ERROR_CLIENT_SHIFT 8
#define SQB_LAST_ERROR_CLIENT_MASK  0x7u
#define SQB_LAST_ERROR_RESP_SHIFT   12
#define SQB_LAST_ERROR_RESP_MASK    0x3u
#define SQB_LAST_ERROR_SET          (1u << 31)

/* DMA clients reported in LAST_ERROR */
#define SQB_CLIENT_SLOT        1u
#define SQB_CLIENT_EVENT       4u

/* AXI responses */
#define SQB_RESP_OKAY          0u
#define SQB_RESP_EXOKAY        1u
#define SQB_RESP_SLVERR        2u
#define SQB_RESP_DECERR        3u

/* DBG_ADDR */
#define SQB_DBG_BANK           (1u << 15)
#define SQB_DBG_WORD_MASK      0x7FFFu
#define SQB_DBG_WORD_ADDR(bank, line, sub_bank) \
  ((((uint32_t)(bank) & 1u) << 15) | (8u * (uint32_t)(line) + ((uint32_t)(sub_bank) & 7u)))

/* BUILD */
#define SQB_BUILD_LANES(v)      ((uint32_t)(v) & 0xFFu)
#define SQB_BUILD_VEC_WORDS(v)  (((uint32_t)(v) >> 8) & 0xFFu)
#define SQB_BUILD_SPAD_DEPTH(v) (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Opcode entry fields, bit positions in the 128-bit entry */
#define SQB_OPC_OPCODE_LSB     0
#define SQB_OPC_OPCODE_WIDTH   4
#define SQB_OPC_K_LSB          4
#define SQB_OPC_K_WIDTH        3
#define SQB_OPC_S_LSB          7
#define SQB_OPC_S_WIDTH        2
#define SQB_OPC_POOL_LSB       9
#define SQB_OPC_POOL_WIDTH     2
#define SQB_OPC_CIN_LSB        11
#define SQB_OPC_CIN_WIDTH      9
#define SQB_OPC_COUT_LSB       20
#define SQB_OPC_COUT_WIDTH     9
#define SQB_OPC_SRC_BIT        29
#define SQB_OPC_DST_BIT        30
#define SQB_OPC_WT_LSB         32
#define SQB_OPC_WT_WIDTH       20
#define SQB_OPC_THR_LSB        52
#define SQB_OPC_THR_WIDTH      12
#define SQB_OPC_CAND_BIT       64
#define SQB_OPC_LAST_BIT       65

/* Opcodes */
#define SQB_OP_CONV_PLANE8     1u
#define SQB_OP_CONV_BIN        2u
#define SQB_OP_SCORE           3u

#define SQB_BANK_A             0u
#define SQB_BANK_B             1u
#define SQB_POOL_NONE          0u
#define SQB_POOL_2X2           2u

/* Pack the four words of an opcode entry, in window order */
#define SQB_OPC_W0(op, k, s, pool, cin, cout, src, dst)                     \
  (((uint32_t)(op) & 0xFu) | (((uint32_t)(k) & 0x7u) << 4) |                \
   (((uint32_t)(s) & 0x3u) << 7) | (((uint32_t)(pool) & 0x3u) << 9) |       \
   (((uint32_t)(cin) & 0x1FFu) << 11) | (((uint32_t)(cout) & 0x1FFu) << 20) | \
   (((uint32_t)(src) & 1u) << 29) | (((uint32_t)(dst) & 1u) << 30))
#define SQB_OPC_W1(wt, thr) \
  (((uint32_t)(wt) & 0xFFFFFu) | (((uint32_t)(thr) & 0xFFFu) << 20))
#define SQB_OPC_W2(cand, last) \
  (((uint32_t)(cand) & 1u) | (((uint32_t)(last) & 1u) << 1))
#define SQB_OPC_W3             0u

/* Threshold entry */
#define SQB_THR_VALUE_MASK     0xFFFFu
#define SQB_THR_FLIP           (1u << 16)
#define SQB_THR(value, flip) \
  (((uint32_t)(uint16_t)(int16_t)(value)) | ((flip) ? SQB_THR_FLIP : 0u))

/* Layer reject reasons */
#define SQB_REJ_OPCODE          1u
#define SQB_REJ_KERNEL          2u
#define SQB_REJ_STRIDE          3u
#define SQB_REJ_POOL            4u
#define SQB_REJ_CIN             5u
#define SQB_REJ_COUT            6u
#define SQB_REJ_WINDOW          7u
#define SQB_REJ_WBUF_ROWS       8u
#define SQB_REJ_PLANE_NOT_FIRST 9u
#define SQB_REJ_SCORE_NOT_LAST  10u
#define SQB_REJ_SRC_EQ_DST      11u
#define SQB_REJ_SRC_CHAIN       12u
#define SQB_REJ_CIN_CHAIN       13u
#define SQB_REJ_THR_RANGE       14u
#define SQB_REJ_NO_LAST         15u
#define SQB_REJ_EMPTY_MAP       16u
#define SQB_REJ_BANK_FIT        17u

/* Job descriptor, eight little-endian words */
#define SQB_DESC_BYTES          32u
#define SQB_DESC_WORDS          8u
#define SQB_DESC_WORD_FRAME_BASE  0
#define SQB_DESC_WORD_DIMS        1
#define SQB_DESC_WORD_LINE_STRIDE 2
#define SQB_DESC_WORD_CONTROL     3
#define SQB_DESC_WORD_CAND_BASE   4
#define SQB_DESC_DIMS(width, height) \
  (((uint32_t)(width) & 0xFFFFu) | (((uint32_t)(height) & 0xFFFFu) << 16))
#define SQB_DESC_CONTROL(table_start, scale, frame_start)          \
  (((uint32_t)(table_start) & 0xFFu) | (((uint32_t)(scale) & 0xFFu) << 8) | \
   (((uint32_t)(frame_start) & 1u) << 16))
#define SQB_DESC_FRAME_START    (1u << 16)
#define SQB_MAX_WIDTH           640u
#define SQB_MAX_HEIGHT          1023u

/* Descriptor fault codes */
#define SQB_FAULT_WIDTH         1u
#define SQB_FAULT_HEIGHT        2u
#define SQB_FAULT_TABLE_START   3u
#define SQB_FAULT_CAND_ALIGN    4u

/* Event entry */
#define SQB_EVT_VALID           (1u << 31)
#define SQB_EVT_WRAP            (1u << 30)
#define SQB_EVT_TYPE(e)         (((uint32_t)(e) >> 28) & 0x3u)
#define SQB_EVT_INDEX(e)        (((uint32_t)(e) >> 20) & 0xFFu)
#define SQB_EVT_PAYLOAD(e)      ((uint32_t)(e) & 0xFFFFFu)
#define SQB_EVT_SLOT(i)         (4u * (uint32_t)(i))

#define SQB_EVT_DONE            0u
#define SQB_EVT_JOB_ERROR       1u
#define SQB_EVT_ABORTED         2u
#define SQB_EVT_REJECTED        3u

/* Job done payload */
#define SQB_EVT_COUNT(e)        ((uint32_t)(e) & 0x7FFu)
#define SQB_EVT_TRUNC           (1u << 11)

/* Job error payload */
#define SQB_EVT_SOURCE(e)       ((uint32_t)(e) & 0xFu)
#define SQB_EVT_RESP(e)         (((uint32_t)(e) >> 4) & 0x3u)
#define SQB_EVT_FAULT(e)        (((uint32_t)(e) >> 8) & 0xFu)

#define SQB_SRC_DESC_READ       0u
#define SQB_SRC_LUMA_READ       1u
#define SQB_SRC_WEIGHT_READ     2u
#define SQB_SRC_CAND_WRITE      3u
#define SQB_SRC_DESC_CHECK      4u
#define SQB_SRC_FRAME_CLOSED    5u

/* Layer rejected payload */
#define SQB_EVT_ENTRY(e)        ((uint32_t)(e) & 0x3Fu)
#define SQB_EVT_REASON(e)       (((uint32_t)(e) >> 8) & 0x1Fu)

/* Candidate record, sixteen little-endian words */
#define SQB_CAND_BYTES          64u
#define SQB_CAND_WORDS          16u
#define SQB_CAND_CAP            1024u
#define SQB_CAND_X(w0)          ((uint32_t)(w0) & 0xFFFFu)
#define SQB_CAND_Y(w0)          (((uint32_t)(w0) >> 16) & 0xFFFFu)
#define SQB_CAND_SCALE(w1)      ((uint32_t)(w1) & 0xFFu)
#define SQB_CAND_COUT(w1)       (((uint32_t)(w1) >> 8) & 0xFFu)
#define SQB_CAND_SCORE_WORD(ch) (2u + (uint32_t)(ch) / 2u)
#define SQB_CAND_SCORE(rec, ch) \
  ((int16_t)(uint16_t)((rec)[SQB_CAND_SCORE_WORD(ch)] >> (16u * ((uint32_t)(ch) & 1u))))

#endif
