/* Ulva-SWA register map and memory formats */
#ifndef UV_SWA_REGS_H
#define UV_SWA_REGS_H

#include <stdint.h>

/* Global registers */
#define UV_ID               0x000u
#define UV_CTRL             0x004u
#define UV_STATUS           0x008u
#define UV_IRQ_STATUS       0x010u
#define UV_IRQ_ENABLE       0x014u
#define UV_ERR_INFO         0x018u
#define UV_SPILL_LO         0x020u
#define UV_SPILL_HI         0x024u
#define UV_SPILL_SIZE       0x028u
#define UV_SCR_LO           0x030u
#define UV_SCR_HI           0x034u
#define UV_SCR_SIZE         0x038u

/* Queue registers */
#define UV_NUM_QUEUES       4u
#define UV_QUEUE_BASE(q)    (0x100u + 0x20u * (q))
#define UV_SQ_BASE_LO(q)    (UV_QUEUE_BASE(q) + 0x00u)
#define UV_SQ_BASE_HI(q)    (UV_QUEUE_BASE(q) + 0x04u)
#define UV_SQ_SIZE(q)       (UV_QUEUE_BASE(q) + 0x08u)
#define UV_SQ_TAIL(q)       (UV_QUEUE_BASE(q) + 0x0Cu)
#define UV_SQ_HEAD(q)       (UV_QUEUE_BASE(q) + 0x10u)
#define UV_Q_STATUS(q)      (UV_QUEUE_BASE(q) + 0x14u)
#define UV_Q_CTRL(q)        (UV_QUEUE_BASE(q) + 0x18u)
#define UV_Q_DONE(q)        (UV_QUEUE_BASE(q) + 0x1Cu)

/* Performance counters, 64-bit ones read low word first */
#define UV_PERF_BUSY_LO     0x200u
#define UV_PERF_BUSY_HI     0x204u
#define UV_PERF_ADV_LO      0x208u
#define UV_PERF_ADV_HI      0x20Cu
#define UV_PERF_CELLS_LO    0x210u
#define UV_PERF_CELLS_HI    0x214u
#define UV_PERF_STALL_IN    0x218u
#define UV_PERF_STALL_OUT   0x21Cu
#define UV_PERF_SETUP       0x220u
#define UV_PERF_SEQS        0x224u
#define UV_PERF_HITS        0x228u
#define UV_PERF_TB          0x22Cu
#define UV_PERF_CTRL        0x230u

/* Register fields */
#define UV_ID_VERSION(v)        ((v) & 0xFFu)
#define UV_ID_NUCLEOTIDE        (1u << 8)
#define UV_ID_PES(v)            (((v) >> 16) & 0xFFFFu)
#define UV_CTRL_ENABLE          (1u << 0)
#define UV_STATUS_BUSY          (1u << 0)
#define UV_STATUS_QUEUE(v)      (((v) >> 1) & 0x3u)
#define UV_STATUS_HALTED(v)     (((v) >> 4) & 0xFu)
#define UV_STATUS_PENDING(v)    (((v) >> 8) & 0xFu)
#define UV_IRQ_DONE(q)          (1u << (q))
#define UV_IRQ_HALT(q)          (1u << (4u + (q)))
#define UV_ERR_INFO_CODE(v)     ((v) & 0xFFu)
#define UV_ERR_INFO_QUEUE(v)    (((v) >> 8) & 0x3u)
#define UV_ERR_INFO_CLIENT(v)   (((v) >> 12) & 0xFu)
#define UV_ERR_INFO_INDEX(v)    (((v) >> 16) & 0xFFFFu)
#define UV_Q_STATUS_CODE(v)     ((v) & 0xFFu)
#define UV_Q_STATUS_HALTED      (1u << 8)
#define UV_Q_STATUS_INDEX(v)    (((v) >> 16) & 0xFFFFu)
#define UV_Q_CTRL_ABORT         (1u << 0)
#define UV_Q_CTRL_RESUME        (1u << 1)
#define UV_PERF_CTRL_CLEAR      (1u << 0)

/* Completion codes */
#define UV_CODE_OK              0x00u
#define UV_CODE_BAD_DESCRIPTOR  0x01u
#define UV_CODE_BAD_LENGTH      0x02u
#define UV_CODE_INVALID_RESIDUE 0x03u
#define UV_CODE_BUS_ERROR       0x04u
#define UV_CODE_SPILL_OVERFLOW  0x05u
#define UV_CODE_RING_OVERFLOW   0x06u
#define UV_CODE_ABORTED         0x07u

/* Failing client in ERR_INFO */
#define UV_CLIENT_COMMAND       0u
#define UV_CLIENT_PROFILE       1u
#define UV_CLIENT_STREAM_HDR    2u
#define UV_CLIENT_STREAM_A      3u
#define UV_CLIENT_STREAM_B      4u
#define UV_CLIENT_REFILL        5u
#define UV_CLIENT_TB_READ       6u
#define UV_CLIENT_SPILL         8u
#define UV_CLIENT_TB_WRITE      9u
#define UV_CLIENT_RESULT        10u

/* Job descriptor, 64 bytes */
#define UV_TB_NONE              0u
#define UV_TB_HITS              1u
#define UV_TB_TOPLIST           2u

typedef struct {
  uint32_t ctrl;        /* 1:0 TB_SEL, 2 FWD, 3 REV, 4 PACKED, 13:8 ALPHA, 29:16 QLEN */
  uint32_t gaps;        /* 5:0 GAP_OPEN, 13:8 GAP_EXT, 25:16 THRESHOLD */
  uint32_t nuc_scores;  /* 5:0 MATCH, 13:8 MISMATCH, 21:16 NSCORE */
  uint32_t tag;
  uint64_t query;       /* 47:0 query or query table address, 51:48 QCOUNT */
  uint64_t segs;        /* 47:0 address, 63:48 NSEGS */
  uint64_t matrix;
  uint64_t ring;
  uint32_t ring_size;   /* 23:0 slots of 32 bytes */
  uint32_t reserved[3];
} uv_desc_t;

#define UV_DESC_CTRL(tb_sel, fwd, rev, alpha, qlen) \
  (((uint32_t)(tb_sel) & 0x3u) | ((fwd) ? 0x4u : 0u) | ((rev) ? 0x8u : 0u) | \
   (((uint32_t)(alpha) & 0x3Fu) << 8) | (((uint32_t)(qlen) & 0x3FFFu) << 16))
#define UV_DESC_GAPS(open, ext, threshold) \
  (((uint32_t)(open) & 0x3Fu) | (((uint32_t)(ext) & 0x3Fu) << 8) | \
   (((uint32_t)(threshold) & 0x3FFu) << 16))
#define UV_DESC_NUC(match, mismatch, nscore) \
  (((uint32_t)(match) & 0x3Fu) | (((uint32_t)(mismatch) & 0x3Fu) << 8) | \
   (((uint32_t)(nscore) & 0x3Fu) << 16))
#define UV_DESC_SEGS(addr, count) \
  (((uint64_t)(addr) & 0xFFFFFFFFFFFFull) | ((uint64_t)(count) << 48))

/* Packed jobs: PACKED in ctrl, and query holds the table address and QCOUNT */
#define UV_MAX_QUERIES          8u
#define UV_DESC_PACKED          (1u << 4)
#define UV_DESC_TABLE(addr, count) \
  (((uint64_t)(addr) & 0xFFFFFFFFFFFFull) | (((uint64_t)(count) & 0xFull) << 48))

/* Query table entry k at the table address plus 16 k */
typedef struct {
  uint64_t addr;        /* 47:0 */
  uint16_t len;
  uint16_t reserved0;
  uint16_t threshold;   /* 9:0 */
  uint16_t reserved1;
} uv_query_entry_t;

/* Segment list entry, 16 bytes */
typedef struct {
  uint64_t addr;
  uint32_t bytes;
  uint32_t reserved;
} uv_seg_t;

/* Result ring records, 32 bytes */
#define UV_REC_HIT              0x01u
#define UV_REC_LIST             0x02u
#define UV_REC_TRANSCRIPT       0x03u
#define UV_REC_OPS              0x04u
#define UV_REC_COMPLETION       0x80u

typedef struct {
  uint8_t  type;
  uint8_t  code;
  uint16_t queue;       /* 1:0 */
  uint32_t tag;
  uint32_t records;
  uint32_t hits;
  uint16_t index;
  uint8_t  reserved[14];
} uv_completion_t;

typedef struct {
  uint8_t  type;
  uint8_t  flags;       /* 0 STRAND, 1 SAT, 6:4 QUERY */
  uint16_t score;       /* 9:0 */
  uint32_t index;
  uint16_t end_col;
  uint16_t len;
  uint8_t  rank;
  uint8_t  reserved0[3];
  uint64_t addr;        /* 47:0 */
  uint32_t tag;
  uint32_t reserved1;
} uv_hit_t;

#define UV_HIT_STRAND           (1u << 0)
#define UV_HIT_SAT              (1u << 1)
#define UV_HIT_QUERY(flags)     (((flags) >> 4) & 0x7u)

typedef struct {
  uint8_t  type;
  uint8_t  flags;       /* 0 STRAND, 1 BAND, 2 LIMIT, 6:4 QUERY */
  uint16_t score;
  uint32_t index;
  uint16_t start_col;
  uint16_t end_col;
  uint16_t start_row;   /* 13:0 */
  uint16_t end_row;     /* 13:0 */
  uint32_t ops;
  uint32_t reserved0;
  uint32_t tag;
  uint32_t reserved1;
} uv_transcript_t;

#define UV_TX_STRAND            (1u << 0)
#define UV_TX_BAND              (1u << 1)
#define UV_TX_LIMIT             (1u << 2)
#define UV_TX_QUERY(flags)      (((flags) >> 4) & 0x7u)

typedef struct {
  uint8_t  type;
  uint8_t  count;
  uint16_t runs[15];    /* 15:14 operation, 13:0 length */
} uv_ops_t;

#define UV_OP_MATCH             0u
#define UV_OP_INSERT            1u
#define UV_OP_DELETE            2u
#define UV_RUN_OP(r)            (((r) >> 14) & 0x3u)
#define UV_RUN_LEN(r)           ((r) & 0x3FFFu)

#endif
