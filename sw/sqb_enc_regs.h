/* Snoqualmie-BNN encoder block register map */

#ifndef SQB_ENC_REGS_H
#define SQB_ENC_REGS_H

#include <stdint.h>

/* Register offsets */
#define SQB_ENC_ID                0x0000u
#define SQB_ENC_CONFIG            0x0004u
#define SQB_ENC_CTRL              0x0008u
#define SQB_ENC_STATUS            0x000Cu
#define SQB_ENC_INT_STATUS        0x0010u
#define SQB_ENC_INT_ENABLE        0x0014u
#define SQB_ENC_PUSH              0x0018u
#define SQB_ENC_PUSH_STATUS       0x001Cu
#define SQB_ENC_ERR_STATUS        0x0020u
#define SQB_ENC_ERR_MB            0x0024u

/* Done record */
#define SQB_ENC_DONE_STATUS       0x0028u
#define SQB_ENC_DONE_BYTES        0x002Cu
#define SQB_ENC_DONE_SKIP         0x0030u
#define SQB_ENC_DONE_INTER        0x0034u
#define SQB_ENC_DONE_I16          0x0038u
#define SQB_ENC_DONE_I4           0x003Cu
#define SQB_ENC_DONE_PCM          0x0040u
#define SQB_ENC_DONE_COST         0x0044u

/* Performance counters */
#define SQB_ENC_PERF_CYCLES       0x0050u
#define SQB_ENC_PERF_WAIT_FETCH   0x0054u
#define SQB_ENC_PERF_WAIT_STREAM  0x0058u
#define SQB_ENC_PERF_DROPPED      0x005Cu

/* Frame registers */
#define SQB_ENC_FRAME_TYPE        0x0100u
#define SQB_ENC_FRAME_QP          0x0104u
#define SQB_ENC_FRAME_NUM         0x0108u
#define SQB_ENC_FRAME_IDR         0x010Cu
#define SQB_ENC_FRAME_SLICE       0x0110u
#define SQB_ENC_FRAME_MODES       0x0114u
#define SQB_ENC_FRAME_WIDTH       0x0118u
#define SQB_ENC_FRAME_HEIGHT      0x011Cu
#define SQB_ENC_FRAME_ID          0x0120u
#define SQB_ENC_SRC_LUMA          0x0124u
#define SQB_ENC_SRC_CHROMA        0x0128u
#define SQB_ENC_SRC_STRIDE        0x012Cu
#define SQB_ENC_REF_LUMA          0x0130u
#define SQB_ENC_REF_CHROMA        0x0134u
#define SQB_ENC_REF_STRIDE        0x0138u
#define SQB_ENC_REC_LUMA          0x013Cu
#define SQB_ENC_REC_CHROMA        0x0140u
#define SQB_ENC_REC_STRIDE        0x0144u
#define SQB_ENC_SIDE_BASE         0x0148u
#define SQB_ENC_SIDE_CTRL         0x014Cu
#define SQB_ENC_OUT_BASE          0x0150u
#define SQB_ENC_OUT_SIZE          0x0154u

#define SQB_ENC_ID_VALUE          0x51454E43u

/* CONFIG */
#define SQB_ENC_CONFIG_MAX_WIDTH(v) ((uint32_t)(v) & 0x1FFFu)

/* CTRL */
#define SQB_ENC_CTRL_ENABLE       (1u << 0)
#define SQB_ENC_CTRL_ABORT        (1u << 1)
#define SQB_ENC_CTRL_RESUME       (1u << 2)

/* STATUS */
#define SQB_ENC_STATUS_BUSY       (1u << 0)
#define SQB_ENC_STATUS_HALTED     (1u << 1)
#define SQB_ENC_STATUS_ABORTING   (1u << 2)
#define SQB_ENC_STATUS_LEVEL_SHIFT 4
#define SQB_ENC_STATUS_LEVEL_MASK 0x3u
#define SQB_ENC_STATUS_LEVEL(v)   (((uint32_t)(v) >> 4) & 0x3u)
#define SQB_ENC_QUEUE_DEPTH       2u

/* INT_STATUS and INT_ENABLE */
#define SQB_ENC_INT_FRAME_DONE    (1u << 0)
#define SQB_ENC_INT_FRAME_ERROR   (1u << 1)
#define SQB_ENC_INT_PUSH_REFUSED  (1u << 2)
#define SQB_ENC_INT_ABORT_DONE    (1u << 3)
#define SQB_ENC_INT_ALL           0xFu

/* PUSH and PUSH_STATUS */
#define SQB_ENC_PUSH_GO           (1u << 0)
#define SQB_ENC_PUSH_REASON(v)    ((uint32_t)(v) & 0xFu)
#define SQB_ENC_PUSH_FRAME_ID(v)  (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Push reasons, in the order the checks apply */
#define SQB_ENC_PUSH_OK           0u
#define SQB_ENC_PUSH_FULL         1u
#define SQB_ENC_PUSH_WIDTH        2u
#define SQB_ENC_PUSH_HEIGHT       3u
#define SQB_ENC_PUSH_TYPE         4u
#define SQB_ENC_PUSH_QP           5u
#define SQB_ENC_PUSH_FRAME_NUM    6u
#define SQB_ENC_PUSH_ALIGN        7u
#define SQB_ENC_PUSH_STRIDE       8u
#define SQB_ENC_PUSH_OVERLAP      9u
#define SQB_ENC_PUSH_OUT_SIZE     10u

/* ERR_STATUS */
#define SQB_ENC_ERR_STREAM(v)     ((uint32_t)(v) & 0x7u)
#define SQB_ENC_ERR_RESP(v)       (((uint32_t)(v) >> 4) & 0x3u)
#define SQB_ENC_ERR_OVERFLOW      (1u << 6)
#define SQB_ENC_ERR_VALID         (1u << 8)
#define SQB_ENC_ERR_FRAME_ID(v)   (((uint32_t)(v) >> 16) & 0xFFFFu)

/* ERR_MB */
#define SQB_ENC_ERR_MB_ADDR(v)    ((uint32_t)(v) & 0xFFFFu)

/* DONE_STATUS */
#define SQB_ENC_DONE_FRAME_ID(v)  ((uint32_t)(v) & 0xFFFFu)
#define SQB_ENC_DONE_COUNT(v)     (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Streams */
#define SQB_ENC_STREAM_SIDE       0u
#define SQB_ENC_STREAM_SRC        1u
#define SQB_ENC_STREAM_REF        2u
#define SQB_ENC_STREAM_REC        3u
#define SQB_ENC_STREAM_OUT        4u

/* AXI responses */
#define SQB_ENC_RESP_NONE         0u
#define SQB_ENC_RESP_SLVERR       2u
#define SQB_ENC_RESP_DECERR       3u

/* FRAME_TYPE */
#define SQB_ENC_TYPE_MASK         0x3u
#define SQB_ENC_TYPE_IDR          0u
#define SQB_ENC_TYPE_I            1u
#define SQB_ENC_TYPE_P            2u

/* FRAME_QP */
#define SQB_ENC_QP_SHIFT          0
#define SQB_ENC_QP_MASK           0x3Fu
#define SQB_ENC_CHROMA_OFFSET_SHIFT 8
#define SQB_ENC_CHROMA_OFFSET_MASK 0x1Fu
#define SQB_ENC_FRAME_QP_VALUE(qp, chroma_offset)                            \
  (((uint32_t)(qp) & 0x3Fu) | (((uint32_t)(chroma_offset) & 0x1Fu) << 8))
#define SQB_ENC_QP_MAX            51u
#define SQB_ENC_CHROMA_OFFSET_MIN (-12)
#define SQB_ENC_CHROMA_OFFSET_MAX 12

/* FRAME_NUM */
#define SQB_ENC_FRAME_NUM_SHIFT   0
#define SQB_ENC_FRAME_NUM_MASK    0xFFFFu
#define SQB_ENC_LOG2_MAX_FRAME_NUM_SHIFT 16
#define SQB_ENC_LOG2_MAX_FRAME_NUM_MASK 0x1Fu
#define SQB_ENC_FRAME_NUM_VALUE(frame_num, log2_max)                         \
  (((uint32_t)(frame_num) & 0xFFFFu) | (((uint32_t)(log2_max) & 0x1Fu) << 16))
#define SQB_ENC_LOG2_MAX_FRAME_NUM_MIN 4u
#define SQB_ENC_LOG2_MAX_FRAME_NUM_MAX 16u

/* FRAME_IDR */
#define SQB_ENC_IDR_PIC_ID_SHIFT  0
#define SQB_ENC_IDR_PIC_ID_MASK   0xFFFFu
#define SQB_ENC_PPS_ID_SHIFT      16
#define SQB_ENC_PPS_ID_MASK       0xFFu
#define SQB_ENC_FRAME_IDR_VALUE(idr_pic_id, pps_id)                          \
  (((uint32_t)(idr_pic_id) & 0xFFFFu) | (((uint32_t)(pps_id) & 0xFFu) << 16))

/* FRAME_SLICE */
#define SQB_ENC_SLICE_ROWS_MASK   0xFFu

/* FRAME_MODES */
#define SQB_ENC_MODE_I4X4_INTRA   (1u << 0)
#define SQB_ENC_MODE_I4X4_INTER   (1u << 1)
#define SQB_ENC_MODE_I16X16_ALL   (1u << 2)
#define SQB_ENC_MODE_EXTERNAL     (1u << 3)
#define SQB_ENC_MODE_ENABLE_MASK  0xFu
#define SQB_ENC_INTRA_PENALTY_SHIFT 16
#define SQB_ENC_INTRA_PENALTY_MASK 0xFFFFu
#define SQB_ENC_FRAME_MODES_VALUE(enables, intra_penalty)                    \
  (((uint32_t)(enables) & 0xFu) | (((uint32_t)(intra_penalty) & 0xFFFFu) << 16))
#define SQB_ENC_FRAME_MODES_RESET 0xFu

/* SIDE_CTRL */
#define SQB_ENC_SIDE_ENABLE       (1u << 0)

/* Field masks of the frame registers */
#define SQB_ENC_DIM_MASK          0x1FFFu
#define SQB_ENC_FRAME_ID_MASK     0xFFFFu

/* Frame limits and alignment */
#define SQB_ENC_MB_SIZE           16u
#define SQB_ENC_MIN_WIDTH         16u
#define SQB_ENC_MIN_HEIGHT        16u
#define SQB_ENC_MAX_HEIGHT        2048u
#define SQB_ENC_ADDR_ALIGN        64u
#define SQB_ENC_MIN_OUT_SIZE      64u
#define SQB_ENC_MB_COLUMNS(width) ((uint32_t)(width) / 16u)
#define SQB_ENC_MB_ROWS(height)   (((uint32_t)(height) + 15u) / 16u)

/* Side-information record, one per MB in raster order */
#define SQB_ENC_SIDE_RECORD_BYTES 8u
#define SQB_ENC_SIDE_MV_X         0u
#define SQB_ENC_SIDE_MV_Y         2u
#define SQB_ENC_SIDE_QP_OFFSET    4u
#define SQB_ENC_SIDE_FLAGS        5u
#define SQB_ENC_SIDE_CANDIDATE    (1u << 0)
#define SQB_ENC_SIDE_FORCE_INTRA  (1u << 1)
#define SQB_ENC_SIDE_RECORD(base, mb_addr) \
  ((uint32_t)(base) + 8u * (uint32_t)(mb_addr))

/* Candidate vector reach in quarter samples */
#define SQB_ENC_MV_X_MIN          (-128)
#define SQB_ENC_MV_X_MAX          127
#define SQB_ENC_MV_Y_MIN          (-96)
#define SQB_ENC_MV_Y_MAX          95

/* Stream */
#define SQB_ENC_NAL_IDR_SLICE     0x65u
#define SQB_ENC_NAL_SLICE         0x61u
#define SQB_ENC_SLICE_TYPE_P      5u
#define SQB_ENC_SLICE_TYPE_I      7u

#endif
