#ifndef MCS_REGS_H
#define MCS_REGS_H

#include <stdint.h>

/* register offsets */
#define MCS_REG_ID 0x000u
#define MCS_REG_VERSION 0x004u
#define MCS_REG_CTRL 0x008u
#define MCS_REG_STATUS 0x00Cu
#define MCS_REG_IRQ_STATUS 0x010u
#define MCS_REG_IRQ_ENABLE 0x014u
#define MCS_REG_IRQ_COALESCE 0x018u
#define MCS_REG_WATCHDOG 0x01Cu
#define MCS_REG_SQ_BASE_LO 0x020u
#define MCS_REG_SQ_BASE_HI 0x024u
#define MCS_REG_SQ_TAIL 0x028u
#define MCS_REG_SQ_HEAD 0x02Cu
#define MCS_REG_CQ_BASE_LO 0x030u
#define MCS_REG_CQ_BASE_HI 0x034u
#define MCS_REG_CQ_HEAD 0x038u
#define MCS_REG_CQ_TAIL 0x03Cu
#define MCS_REG_RR_BASE_LO 0x040u
#define MCS_REG_RR_BASE_HI 0x044u
#define MCS_REG_RR_SIZE 0x048u
#define MCS_REG_RR_HEAD 0x04Cu
#define MCS_REG_RR_TAIL 0x050u
#define MCS_REG_QL_BASE_LO 0x058u
#define MCS_REG_QL_BASE_HI 0x05Cu
#define MCS_REG_QL_SIZE 0x060u
#define MCS_REG_QL_HEAD 0x064u
#define MCS_REG_QL_TAIL 0x068u
#define MCS_REG_QL_DROPS 0x06Cu
#define MCS_REG_ABORT 0x070u
#define MCS_REG_JOBS_DONE 0x074u

/* identification */
#define MCS_ID_VALUE 0x4553434Du
#define MCS_VERSION_VALUE 0x00010000u

/* CTRL */
#define MCS_CTRL_ENABLE (1u << 0)

/* STATUS */
#define MCS_STATUS_BUSY (1u << 0)
#define MCS_STATUS_MEM_TIMEOUT (1u << 1)
#define MCS_STATUS_CQ_WRITE_ERROR (1u << 2)
#define MCS_STATUS_HALTED (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define MCS_IRQ_COMPLETION (1u << 0)
#define MCS_IRQ_FATAL (1u << 1)
#define MCS_IRQ_QLOG_DROP (1u << 2)

/* IRQ_COALESCE */
#define MCS_IRQ_COALESCE_COUNT_SHIFT 0
#define MCS_IRQ_COALESCE_COUNT_MASK 0x000000FFu
#define MCS_IRQ_COALESCE_TIMEOUT_SHIFT 8
#define MCS_IRQ_COALESCE_TIMEOUT_MASK 0xFFFFFF00u
#define MCS_IRQ_COALESCE(count, timeout) \
  ((((uint32_t)(count)) & 0xFFu) | (((uint32_t)(timeout)) << MCS_IRQ_COALESCE_TIMEOUT_SHIFT))

/* WATCHDOG */
#define MCS_WATCHDOG_RESET 0x00100000u

/* base address alignment, low bits read as zero */
#define MCS_SQ_BASE_ALIGN 256u
#define MCS_CQ_BASE_ALIGN 64u
#define MCS_RR_BASE_ALIGN 32u
#define MCS_QL_BASE_ALIGN 16u

/* submission and completion rings */
#define MCS_RING_ENTRIES 64u
#define MCS_RING_INDEX_MASK 0x3Fu
#define MCS_RING_PHASE (1u << 6)
#define MCS_RING_PTR_MASK 0x7Fu

/* result ring and quarantine log pointers */
#define MCS_BIG_RING_INDEX_MASK 0x00FFFFFFu
#define MCS_BIG_RING_PHASE (1u << 24)
#define MCS_BIG_RING_PTR_MASK 0x01FFFFFFu
#define MCS_RR_SIZE_MIN 32769u

/* ABORT */
#define MCS_ABORT_COMMAND (1u << 31)
#define MCS_ABORT_INDEX_MASK 0x3Fu
#define MCS_ABORT(index) (MCS_ABORT_COMMAND | ((uint32_t)(index) & MCS_ABORT_INDEX_MASK))

/* job descriptor */
#define MCS_DESC_BYTES 256u
#define MCS_DESC_JOB_ID 0x00u
#define MCS_DESC_FLAGS 0x02u
#define MCS_DESC_VERSION 0x03u
#define MCS_DESC_TAG 0x04u
#define MCS_DESC_WINDOW_BASE 0x08u
#define MCS_DESC_WINDOW_SIZE 0x10u
#define MCS_DESC_DIRECTORY 0x18u
#define MCS_DESC_BLOCK_COUNT 0x20u
#define MCS_DESC_BUCKET_COUNT 0x24u
#define MCS_DESC_TERM_COUNT 0x26u
#define MCS_DESC_PRODUCT_COUNT 0x27u
#define MCS_DESC_BUCKET_ORIGIN 0x28u
#define MCS_DESC_BUCKET_WIDTH 0x30u
#define MCS_DESC_STATUS_ADDR 0x38u
#define MCS_DESC_AGGREGATE_ADDR 0x40u
#define MCS_DESC_JOIN_DESC 0x48u
#define MCS_DESC_PATTERN_EXT 0x48u
#define MCS_DESC_PRODUCTS 0x50u
#define MCS_DESC_TERMS 0x60u

#define MCS_DESC_VERSION_VALUE 1u
#define MCS_FLAG_VALUE_INT (1u << 0)
#define MCS_FLAG_NAN_ORDERED (1u << 1)
#define MCS_FLAG_ABORT_ON_ERROR (1u << 2)
#define MCS_FLAG_JOIN (1u << 3)
#define MCS_FLAG_PATTERN (1u << 4)

#define MCS_MAX_BLOCKS 65536u
#define MCS_MAX_BUCKETS 1024u
#define MCS_MAX_TERMS 8u
#define MCS_MAX_PRODUCTS 8u

#define MCS_TERM_VALUE 0u
#define MCS_TERM_TIME 1u
#define MCS_TERM_QUALITY 2u

/* join B descriptor */
#define MCS_JDESC_FLAGS 0x02u
#define MCS_JDESC_VERSION 0x03u
#define MCS_JDESC_TAG 0x04u
#define MCS_JDESC_WINDOW_BASE 0x08u
#define MCS_JDESC_WINDOW_SIZE 0x10u
#define MCS_JDESC_DIRECTORY 0x18u
#define MCS_JDESC_BLOCK_COUNT 0x20u
#define MCS_JDESC_TERM_COUNT 0x26u
#define MCS_JDESC_PRODUCT_COUNT 0x27u
#define MCS_JDESC_JOIN_BASE 0x28u
#define MCS_JDESC_JOIN_SIZE 0x30u
#define MCS_JDESC_STATUS_ADDR 0x38u
#define MCS_JDESC_ASOF_LIMIT 0x40u
#define MCS_JDESC_PRODUCTS 0x50u
#define MCS_JDESC_TERMS 0x60u

#define MCS_JDESC_ALIGN 256u
#define MCS_JDESC_FLAGS_MASK 0x03u
#define MCS_JOIN_BASE_ALIGN 32u
#define MCS_JOIN_WINDOW_BYTES 16u
#define MCS_ASOF_NO_LIMIT 0xFFFFFFFFFFFFFFFFull

/* pattern extension */
#define MCS_PEXT_HOLD_MIN 0x00u
#define MCS_PEXT_RECOVERY_WAIT 0x08u
#define MCS_PEXT_RECOVERY_MASK 0x10u
#define MCS_PEXT_BYTES 32u
#define MCS_PEXT_ALIGN 64u
#define MCS_PATTERN_NO_LIMIT 0xFFFFFFFFFFFFFFFFull

/* directory entry */
#define MCS_BLOCK_MAGIC 0x4253434Du
#define MCS_VALUE_FLOAT 0u
#define MCS_VALUE_INT 1u

/* block status codes */
#define MCS_ST_OK 0x01u
#define MCS_ST_PRUNED 0x02u
#define MCS_ST_ABORTED 0x03u
#define MCS_ST_DIR_READ_ERROR 0x10u
#define MCS_ST_BAD_MAGIC 0x11u
#define MCS_ST_HEADER_CRC 0x12u
#define MCS_ST_WRONG_TAG 0x13u
#define MCS_ST_BAD_VALUE_TYPE 0x14u
#define MCS_ST_BOUNDS 0x15u
#define MCS_ST_ORDER 0x16u
#define MCS_ST_WINDOW 0x17u
#define MCS_ST_LAYOUT 0x18u
#define MCS_ST_HEADER_READ_ERROR 0x20u
#define MCS_ST_HEADER_CHANGED 0x21u
#define MCS_ST_PAYLOAD_READ_ERROR 0x28u
#define MCS_ST_JOIN_WINDOWS 0x29u
#define MCS_ST_UNKNOWN_SEGMENT 0x30u
#define MCS_ST_TRUNCATED 0x31u
#define MCS_ST_BAD_VARINT 0x32u
#define MCS_ST_ZERO_COUNT 0x33u
#define MCS_ST_COUNT_OVERFLOW 0x34u
#define MCS_ST_ZERO_STEP 0x35u
#define MCS_ST_VALUE_RANGE 0x36u
#define MCS_ST_QUALITY_RANGE 0x37u
#define MCS_ST_TIME_ORDER 0x38u
#define MCS_ST_SAMPLE_COUNT 0x39u
#define MCS_ST_TRAILING_BYTES 0x3Au
#define MCS_ST_BAD_XOR 0x3Bu
#define MCS_ST_CRC_MISMATCH 0x40u
#define MCS_ST_WATCHDOG 0x48u
#define MCS_ST_FLAGGED(status) ((status) >= MCS_ST_DIR_READ_ERROR)

/* completion codes */
#define MCS_CC_OK 0x00u
#define MCS_CC_DESCRIPTOR_ERROR 0x01u
#define MCS_CC_CONFIG_ERROR 0x02u
#define MCS_CC_ABORTED 0x03u
#define MCS_CC_POLICY_ABORTED 0x04u
#define MCS_CC_WRITE_ERROR 0x05u
#define MCS_CC_READ_ERROR 0x06u
#define MCS_CC_JOIN_OVERFLOW 0x07u
#define MCS_CC_WINDOW_READ_ERROR 0x08u

/* payload segment tags */
#define MCS_TAG_RUN 0x01u
#define MCS_TAG_LITERAL 0x02u
#define MCS_TAG_STEP 0x03u
#define MCS_TAG_QUALITY 0x04u
#define MCS_TAG_XOR 0x05u
#define MCS_TAG_LINEAR 0x06u
#define MCS_TAG_END 0x0Fu

/* memory layouts, little-endian */
#pragma pack(push, 1)

struct mcs_product {
  uint8_t use_mask;
  uint8_t negate_mask;
};

struct mcs_term {
  uint8_t kind;
  uint8_t reserved[3];
  uint64_t low;
  uint64_t high;
};

struct mcs_descriptor {
  uint16_t job_id;
  uint8_t flags;
  uint8_t version;
  uint32_t tag;
  uint64_t window_base;
  uint64_t window_size;
  uint64_t directory;
  uint32_t block_count;
  uint16_t bucket_count;
  uint8_t term_count;
  uint8_t product_count;
  uint64_t bucket_origin;
  uint64_t bucket_width;
  uint64_t status_addr;
  uint64_t aggregate_addr;
  uint64_t join_desc;
  struct mcs_product products[MCS_MAX_PRODUCTS];
  struct mcs_term terms[MCS_MAX_TERMS];
};

struct mcs_join_descriptor {
  uint16_t reserved0;
  uint8_t flags;
  uint8_t version;
  uint32_t tag;
  uint64_t window_base;
  uint64_t window_size;
  uint64_t directory;
  uint32_t block_count;
  uint16_t reserved1;
  uint8_t term_count;
  uint8_t product_count;
  uint64_t join_base;
  uint64_t join_size;
  uint64_t status_addr;
  uint64_t asof_limit;
  uint64_t reserved2;
  struct mcs_product products[MCS_MAX_PRODUCTS];
  struct mcs_term terms[MCS_MAX_TERMS];
};

struct mcs_dir_entry {
  uint32_t magic;
  uint32_t tag;
  uint64_t base_time;
  uint32_t sample_count;
  uint8_t value_type;
  uint8_t quality_low;
  uint8_t quality_high;
  uint8_t reserved0;
  uint32_t min_value;
  uint32_t max_value;
  uint64_t payload_offset;
  uint32_t payload_length;
  uint32_t block_crc;
  uint32_t header_crc;
  uint8_t reserved1[12];
};

struct mcs_completion {
  uint16_t job_id;
  uint8_t code;
  uint8_t phase;
  uint16_t sq_index;
  uint16_t reserved0;
  uint32_t block_count;
  uint32_t blocks_ok;
  uint32_t blocks_pruned;
  uint32_t blocks_flagged;
  uint32_t blocks_aborted;
  uint32_t records_written;
  uint32_t records_dropped;
  uint32_t qlog_written;
  uint64_t payload_bytes;
  uint64_t header_bytes;
  uint32_t windows_written;
  uint32_t b_blocks_flagged;
};

struct mcs_result_record {
  uint64_t start_time;
  uint64_t end_time;
  uint32_t first_block;
  uint32_t last_block;
  uint32_t sample_count;
  uint16_t job_id;
  uint16_t reserved;
};

struct mcs_window {
  uint64_t start_time;
  uint64_t end_time;
};

struct mcs_pattern_ext {
  uint64_t hold_min;
  uint64_t recovery_wait;
  uint8_t recovery_mask;
  uint8_t reserved[15];
};

struct mcs_episode_record {
  uint64_t hold_start;
  uint64_t hold_end;
  uint64_t recovery_start;
  uint32_t hold_samples;
  uint16_t job_id;
  uint16_t flags;
};

struct mcs_aggregate {
  uint64_t count;
  uint64_t time_in_range;
  uint32_t min_value;
  uint32_t max_value;
  uint64_t first_time;
  uint32_t first_value;
  uint32_t last_value;
  uint64_t last_time;
  int64_t sum;
  uint32_t flags;
  uint32_t reserved;
};

struct mcs_bucket {
  uint64_t count;
  uint64_t time_in_range;
  uint32_t min_value;
  uint32_t max_value;
  uint64_t reserved;
};

struct mcs_qlog_entry {
  uint16_t job_id;
  uint8_t status;
  uint8_t flags;
  uint32_t block_index;
  uint32_t offset;
  uint32_t reserved1;
};

#pragma pack(pop)

#define MCS_COMPLETION_PHASE (1u << 0)
#define MCS_COMPLETION_JOIN (1u << 1)
#define MCS_QLOG_TAG_B (1u << 0)
#define MCS_AGG_SUM_OVERFLOW (1u << 0)
#define MCS_AGG_ANY_MATCH (1u << 1)
#define MCS_EPISODE_RECORD (1u << 0)
#define MCS_EPISODE_JOINED (1u << 1)

#ifdef __cplusplus
static_assert(sizeof(struct mcs_descriptor) == 256, "descriptor size");
static_assert(sizeof(struct mcs_join_descriptor) == 256, "join descriptor size");
static_assert(sizeof(struct mcs_window) == 16, "window size");
static_assert(sizeof(struct mcs_pattern_ext) == 32, "pattern extension size");
static_assert(sizeof(struct mcs_episode_record) == 32, "episode record size");
static_assert(sizeof(struct mcs_dir_entry) == 64, "directory entry size");
static_assert(sizeof(struct mcs_completion) == 64, "completion entry size");
static_assert(sizeof(struct mcs_result_record) == 32, "result record size");
static_assert(sizeof(struct mcs_aggregate) == 64, "aggregate area size");
static_assert(sizeof(struct mcs_bucket) == 32, "bucket entry size");
static_assert(sizeof(struct mcs_qlog_entry) == 16, "quarantine entry size");
#else
_Static_assert(sizeof(struct mcs_descriptor) == 256, "descriptor size");
_Static_assert(sizeof(struct mcs_join_descriptor) == 256, "join descriptor size");
_Static_assert(sizeof(struct mcs_window) == 16, "window size");
_Static_assert(sizeof(struct mcs_pattern_ext) == 32, "pattern extension size");
_Static_assert(sizeof(struct mcs_episode_record) == 32, "episode record size");
_Static_assert(sizeof(struct mcs_dir_entry) == 64, "directory entry size");
_Static_assert(sizeof(struct mcs_completion) == 64, "completion entry size");
_Static_assert(sizeof(struct mcs_result_record) == 32, "result record size");
_Static_assert(sizeof(struct mcs_aggregate) == 64, "aggregate area size");
_Static_assert(sizeof(struct mcs_bucket) == 32, "bucket entry size");
_Static_assert(sizeof(struct mcs_qlog_entry) == 16, "quarantine entry size");
#endif

#endif
