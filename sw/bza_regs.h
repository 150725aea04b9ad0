#ifndef BZA_REGS_H
#define BZA_REGS_H

#include <stdint.h>

#ifdef __cplusplus
#define BZA_STATIC_ASSERT static_assert
#else
#define BZA_STATIC_ASSERT _Static_assert
#endif

/* register offsets */
#define BZA_ID              0x000u
#define BZA_CTRL            0x004u
#define BZA_STATUS          0x008u
#define BZA_DESC_BASE_LO    0x010u
#define BZA_DESC_BASE_HI    0x014u
#define BZA_DESC_SIZE       0x018u
#define BZA_DESC_PROD       0x01Cu
#define BZA_DESC_CONS       0x020u
#define BZA_CPL_BASE_LO     0x030u
#define BZA_CPL_BASE_HI     0x034u
#define BZA_CPL_SIZE        0x038u
#define BZA_CPL_PROD        0x03Cu
#define BZA_CPL_CONS        0x040u
#define BZA_IRQ_STATUS      0x050u
#define BZA_IRQ_ENABLE      0x054u
#define BZA_IRQ_COAL_COUNT  0x058u
#define BZA_IRQ_COAL_TIMER  0x05Cu
#define BZA_PART_LEN        0x060u
#define BZA_SOFTMAX_SCALE   0x064u
#define BZA_POOL_BASE_LO    0x068u
#define BZA_POOL_BASE_HI    0x06Cu
#define BZA_POOL_PAGES      0x070u
#define BZA_SCALE_BASE_LO   0x074u
#define BZA_SCALE_BASE_HI   0x078u
#define BZA_KV_HEADS        0x07Cu
#define BZA_ABORT           0x080u
#define BZA_SEQ_CLEAR       0x084u
#define BZA_ERR_CODE        0x100u
#define BZA_ERR_DESC        0x104u
#define BZA_ERR_ADDR_LO     0x108u
#define BZA_ERR_ADDR_HI     0x10Cu
#define BZA_ERR_CLEAR       0x110u
#define BZA_CNT(n)          (0x200u + 4u * (n))
#define BZA_SEQ_FAILED(n)   (0x300u + 4u * (n))
#define BZA_JOB_STATUS(n)   (0x400u + 4u * (n))

#define BZA_ID_VALUE        0x425A4131u

/* CTRL and STATUS */
#define BZA_CTRL_ENABLE     (1u << 0)
#define BZA_CTRL_RING_RESET (1u << 1)
#define BZA_STATUS_IDLE     (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define BZA_IRQ_COMPLETION  (1u << 0)
#define BZA_IRQ_JOB_ERROR   (1u << 1)
#define BZA_IRQ_RING_ERROR  (1u << 2)

/* counters */
#define BZA_CNT_JOBS_DONE    0u
#define BZA_CNT_JOBS_FAILED  1u
#define BZA_CNT_KV_TOKENS    2u
#define BZA_CNT_BUSY_CYCLES  3u
#define BZA_CNT_SATURATIONS  4u
#define BZA_CNT_READ_ERRORS  5u
#define BZA_CNT_WRITE_ERRORS 6u
#define BZA_CNT_ABORTS       7u

/* JOB_STATUS fields */
#define BZA_JOB_DESC(v)     ((v) & 0xFFFFu)
#define BZA_JOB_CODE(v)     (((v) >> 16) & 0xFFu)
#define BZA_JOB_STATE(v)    (((v) >> 24) & 0x7u)
#define BZA_JOB_VALID(v)    (((v) >> 31) & 0x1u)

enum bza_job_state {
  BZA_JOB_FREE = 0,
  BZA_JOB_QUEUED = 1,
  BZA_JOB_RUNNING = 2,
  BZA_JOB_ENDING = 3,
  BZA_JOB_DONE = 4
};

enum bza_status {
  BZA_ST_OK = 0x00,
  BZA_ST_DESC_INVALID = 0x01,
  BZA_ST_TABLE_FAULT = 0x02,
  BZA_ST_SCALE_FAULT = 0x03,
  BZA_ST_READ_ERROR = 0x04,
  BZA_ST_WRITE_ERROR = 0x05,
  BZA_ST_QUERY_INVALID = 0x06,
  BZA_ST_SOURCE_INVALID = 0x07,
  BZA_ST_DEPENDENCY = 0x08,
  BZA_ST_ABORTED = 0x09
};

/* memory formats */
#define BZA_DESC_BYTES         64u
#define BZA_CPL_BYTES          16u
#define BZA_PAGE_BYTES         2048u
#define BZA_PAGE_TOKENS        16u
#define BZA_Q_ROW_BYTES        256u
#define BZA_OUT_ROW_BYTES      256u
#define BZA_LSE_OFFSET         8192u
#define BZA_SRC_TOKEN_BYTES    512u
#define BZA_TABLE_INVALID      (1u << 31)

/* scratch records, partition p of row r of a job with P partitions at
   scratch_ptr + BZA_SCRATCH_RECORD(P, p, r) */
#define BZA_SCRATCH_RECORD_BYTES 1088u
#define BZA_SCRATCH_SUM          8u
#define BZA_SCRATCH_OVERALL_MAX  16u
#define BZA_SCRATCH_ACC          64u
#define BZA_SCRATCH_RECORD(parts, part, row) \
  ((uint64_t)BZA_SCRATCH_RECORD_BYTES * ((uint64_t)(parts) * (row) + (part)))
#define BZA_SCRATCH_BYTES(qtok, parts) ((uint64_t)BZA_SCRATCH_RECORD_BYTES * 8u * (qtok) * (parts))

struct bza_desc {
  uint8_t seq;
  uint8_t kv_head;
  uint8_t qtok;
  uint8_t flags;
  uint32_t len;
  uint32_t tag;
  uint32_t reserved0;
  uint64_t table_ptr;
  uint64_t query_ptr;
  uint64_t out_ptr;
  uint64_t scratch_ptr;
  uint64_t source_ptr;
  uint64_t reserved1;
};

BZA_STATIC_ASSERT(sizeof(struct bza_desc) == BZA_DESC_BYTES, "descriptor size");

#define BZA_DESC_APPEND (1u << 0)

struct bza_cpl {
  uint16_t desc_index;
  uint8_t status;
  uint8_t flags;
  uint32_t tag;
  uint32_t saturations;
  uint32_t reserved;
};

BZA_STATIC_ASSERT(sizeof(struct bza_cpl) == BZA_CPL_BYTES, "completion record size");

#define BZA_CPL_APPEND_COMMITTED (1u << 0)
#define BZA_CPL_PHASE            (1u << 7)

#endif
