/* Abadan-CDE registers and memory structures */

#ifndef ABZ_REGS_H
#define ABZ_REGS_H

#include <stdint.h>

/* Geometry */
#define ABZ_NUM_QUEUES        8u
#define ABZ_NUM_TAGS          16u
#define ABZ_QUEUE_JOB_LIMIT   8u
#define ABZ_RING_LOG2_MIN     1u
#define ABZ_RING_LOG2_MAX     16u
#define ABZ_NUM_MEMS          6u
#define ABZ_REG_SPACE_BYTES   0x1000u

/* Engine registers */
#define ABZ_ID                0x000u
#define ABZ_CAP               0x004u
#define ABZ_CTRL              0x008u
#define ABZ_STATUS            0x00Cu
#define ABZ_IRQ               0x010u
#define ABZ_ECC_INJECT        0x020u
#define ABZ_ECC_COUNT(m)      (0x040u + 4u * (uint32_t)(m))

#define ABZ_ID_VALUE          0x41425A01u

#define ABZ_CAP_QUEUES_SHIFT  0u
#define ABZ_CAP_QUEUES_MASK   0x000000FFu
#define ABZ_CAP_TAGS_SHIFT    8u
#define ABZ_CAP_TAGS_MASK     0x0000FF00u
#define ABZ_CAP_RING_SHIFT    16u
#define ABZ_CAP_RING_MASK     0x00FF0000u
#define ABZ_CAP_MEMS_SHIFT    24u
#define ABZ_CAP_MEMS_MASK     0x0F000000u
#define ABZ_CAP_VALUE         0x06101008u

#define ABZ_CTRL_ENABLE       (1u << 0)

#define ABZ_STATUS_QUIESCENT  (1u << 0)
#define ABZ_STATUS_AXI_IDLE   (1u << 1)
#define ABZ_STATUS_QBUSY_SHIFT 8u
#define ABZ_STATUS_QBUSY_MASK 0x0000FF00u
#define ABZ_STATUS_QERR_SHIFT 16u
#define ABZ_STATUS_QERR_MASK  0x00FF0000u
#define ABZ_STATUS_RESET      0x00000003u

#define ABZ_ECC_INJECT_MEM_SHIFT 0u
#define ABZ_ECC_INJECT_MEM_MASK  0x00000007u
#define ABZ_ECC_INJECT_DOUBLE    (1u << 8)

#define ABZ_ECC_COUNT_CORR_SHIFT   0u
#define ABZ_ECC_COUNT_CORR_MASK    0x0000FFFFu
#define ABZ_ECC_COUNT_UNCORR_SHIFT 16u
#define ABZ_ECC_COUNT_UNCORR_MASK  0xFFFF0000u

/* Protected memories, index m of ECC_INJECT and ECC_COUNT */
#define ABZ_MEM_WINDOW        0u
#define ABZ_MEM_HASH          1u
#define ABZ_MEM_RAW           2u
#define ABZ_MEM_MATCH         3u
#define ABZ_MEM_HISTORY       4u
#define ABZ_MEM_DECODE_TABLE  5u
#define ABZ_MEM_LINK          6u  /* counted in ECC_COUNT[ABZ_MEM_HASH] */

/* Queue registers, at ABZ_Q_BASE(q) + offset */
#define ABZ_Q_BASE(q)         (0x100u + 0x80u * (uint32_t)(q))
#define ABZ_Q_STRIDE          0x80u

#define ABZ_Q_CTRL            0x00u
#define ABZ_Q_STATUS          0x04u
#define ABZ_Q_SQ_BASE_LO      0x08u
#define ABZ_Q_SQ_BASE_HI      0x0Cu
#define ABZ_Q_CQ_BASE_LO      0x10u
#define ABZ_Q_CQ_BASE_HI      0x14u
#define ABZ_Q_SQ_SIZE         0x18u
#define ABZ_Q_CQ_SIZE         0x1Cu
#define ABZ_Q_WEIGHT          0x20u
#define ABZ_Q_COAL_COUNT      0x24u
#define ABZ_Q_COAL_TIME       0x28u
#define ABZ_Q_SQ_TAIL         0x30u
#define ABZ_Q_CQ_HEAD         0x34u
#define ABZ_Q_SQ_HEAD         0x38u
#define ABZ_Q_CQ_TAIL         0x3Cu
#define ABZ_Q_INT_STATUS      0x40u
#define ABZ_Q_INT_MASK        0x44u
#define ABZ_Q_ERR_CAUSE       0x48u
#define ABZ_Q_ERR_INFO        0x4Cu
#define ABZ_Q_ERR_CLEAR       0x50u
#define ABZ_Q_DISCARD         0x54u

/* Absolute address of a queue register */
#define ABZ_QREG(q, off)      (ABZ_Q_BASE(q) + (off))

#define ABZ_Q_CTRL_ENABLE     (1u << 0)

#define ABZ_Q_STATUS_ENABLED    (1u << 0)
#define ABZ_Q_STATUS_BUSY       (1u << 1)
#define ABZ_Q_STATUS_ERROR      (1u << 2)
#define ABZ_Q_STATUS_HEAD_VALID (1u << 3)

#define ABZ_Q_SQ_BASE_ALIGN   64u
#define ABZ_Q_CQ_BASE_ALIGN   32u
#define ABZ_Q_SIZE_MASK       0x0000001Fu
#define ABZ_Q_WEIGHT_MASK     0x000000FFu
#define ABZ_Q_COAL_COUNT_MASK 0x000000FFu
#define ABZ_Q_COAL_TIME_MASK  0x0000FFFFu
#define ABZ_Q_INDEX_MASK      0x0000FFFFu

#define ABZ_Q_WEIGHT_RESET     1u
#define ABZ_Q_COAL_COUNT_RESET 1u

#define ABZ_Q_CQ_TAIL_PHASE   (1u << 31)

#define ABZ_Q_INT_CQ          (1u << 0)
#define ABZ_Q_INT_ERR         (1u << 1)

#define ABZ_Q_ERR_CLEAR_GO    (1u << 0)

/* Queue error causes, Q_ERR_CAUSE */
#define ABZ_QERR_NONE         0u
#define ABZ_QERR_SQE_READ     1u
#define ABZ_QERR_CQE_WRITE    2u
#define ABZ_QERR_RING_CONFIG  3u
#define ABZ_QERR_SQ_DOORBELL  4u
#define ABZ_QERR_CQ_DOORBELL  5u

/* Opcodes */
#define ABZ_OP_NOP            0x00u
#define ABZ_OP_COMPRESS       0x01u
#define ABZ_OP_DECOMPRESS     0x02u

/* Descriptor flags */
#define ABZ_FLAG_SRC_SG       (1u << 0)
#define ABZ_FLAG_DST_SG       (1u << 1)
#define ABZ_FLAG_VERIFY       (1u << 2)
#define ABZ_FLAG_DICT         (1u << 3)
#define ABZ_FLAG_CONT         (1u << 4)
#define ABZ_FLAG_MORE         (1u << 5)

/* Preset dictionary lengths, 1 up to these */
#define ABZ_COMP_DICT_MAX     16384u
#define ABZ_DECOMP_DICT_MAX   32768u

/* Stream contexts: a state block, then the history area with the history at its end */
#define ABZ_CTX_STATE_BYTES   64u
#define ABZ_CTX_HIST_BYTES    32768u
#define ABZ_CTX_BYTES         (ABZ_CTX_STATE_BYTES + ABZ_CTX_HIST_BYTES)
#define ABZ_CTX_ALIGN         64u
#define ABZ_CTX_MAGIC         0x435A4241u
#define ABZ_CTX_VERSION       1u
#define ABZ_CTX_FLAG_ENDED    (1u << 0)
#define ABZ_CTX_CRC_BYTES     60u
#define ABZ_COMP_HIST_MAX     16384u
#define ABZ_DECOMP_HIST_MAX   32768u

/* First history byte of a context holding hist_len bytes */
#define ABZ_CTX_HIST_ADDR(ctx, hist_len) \
  ((uint64_t)(ctx) + ABZ_CTX_BYTES - (uint64_t)(hist_len))

/* Framing */
#define ABZ_FRAME_RAW         0u
#define ABZ_FRAME_ZLIB        1u
#define ABZ_FRAME_GZIP        2u

/* Match effort of a compress job, in bits 4:2 of the framing field */
#define ABZ_EFFORT_SHIFT      2u
#define ABZ_EFFORT_MASK       0x001Cu
#define ABZ_EFFORT_FAST       0u
#define ABZ_EFFORT_MAX        4u

/* Completion error codes */
#define ABZ_ERR_NONE            0x00u
#define ABZ_ERR_DESC_OPCODE     0x01u
#define ABZ_ERR_DESC_FIELD      0x02u
#define ABZ_ERR_SRC_READ        0x10u
#define ABZ_ERR_SG_READ         0x11u
#define ABZ_ERR_DST_WRITE       0x12u
#define ABZ_ERR_DST_OVERFLOW    0x13u
#define ABZ_ERR_SG_SHORT        0x14u
#define ABZ_ERR_DICT_READ       0x15u
#define ABZ_ERR_CTX             0x16u
#define ABZ_ERR_ECC_UNCORR      0x20u
#define ABZ_ERR_PARITY          0x21u
#define ABZ_ERR_VERIFY          0x22u
#define ABZ_ERR_BLOCK_TYPE      0x30u
#define ABZ_ERR_STORED_LEN      0x31u
#define ABZ_ERR_TOO_MANY_SYMS   0x32u
#define ABZ_ERR_CL_OVERSUB      0x33u
#define ABZ_ERR_CL_INCOMPLETE   0x34u
#define ABZ_ERR_BAD_REPEAT      0x35u
#define ABZ_ERR_NO_EOB          0x36u
#define ABZ_ERR_LIT_OVERSUB     0x37u
#define ABZ_ERR_LIT_INCOMPLETE  0x38u
#define ABZ_ERR_DIST_OVERSUB    0x39u
#define ABZ_ERR_DIST_INCOMPLETE 0x3Au
#define ABZ_ERR_LITLEN_SYM      0x3Bu
#define ABZ_ERR_DIST_SYM        0x3Cu
#define ABZ_ERR_DIST_TOO_FAR    0x3Du
#define ABZ_ERR_TRUNCATED       0x3Eu
#define ABZ_ERR_ZLIB_HEADER     0x3Fu
#define ABZ_ERR_ZLIB_DICT       0x40u
#define ABZ_ERR_GZIP_HEADER     0x41u
#define ABZ_ERR_GZIP_HCRC       0x42u
#define ABZ_ERR_CHECKSUM        0x43u
#define ABZ_ERR_ISIZE           0x44u

/* Job descriptor, 64 bytes, in an SQ slot */
typedef struct {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t framing;      /* bits 1:0 framing, bits 4:2 effort, bits 15:5 must be 0 */
  uint32_t job_id;
  uint64_t src_addr;
  uint32_t src_len;
  uint16_t src_sg_count;
  uint16_t reserved_src;
  uint64_t dst_addr;
  uint32_t dst_len;
  uint16_t dst_sg_count;
  uint16_t reserved_dst;
  union {
    uint64_t dict_addr;   /* with ABZ_FLAG_DICT */
    uint64_t ctx_in_addr; /* with ABZ_FLAG_CONT */
  };                      /* 0 with neither */
  uint32_t dict_len;      /* with ABZ_FLAG_DICT, else 0 */
  /* The save address sits at byte 52, which is not 8-byte aligned, so it is split */
  uint32_t ctx_out_lo;    /* with ABZ_FLAG_MORE, else 0 */
  uint32_t ctx_out_hi;
  uint32_t stream_seq;    /* with ABZ_FLAG_CONT, else 0 */
} abz_desc_t;

/* Scatter-gather entry, 16 bytes */
typedef struct {
  uint64_t addr;
  uint32_t len;
  uint32_t reserved;
} abz_sg_entry_t;

/* Completion record, 32 bytes, in a CQ slot */
typedef struct {
  uint32_t job_id;
  uint8_t  err;
  uint8_t  opcode;
  uint8_t  qid;
  uint8_t  reserved_st;
  uint32_t bytes_consumed;
  uint32_t bytes_produced;
  uint32_t crc32;
  uint32_t adler32;
  uint16_t sq_head;
  uint16_t reserved_mid;
  uint32_t phase_word;   /* bit 31 phase, bits 30:0 zero */
} abz_cqe_t;

#define ABZ_CQE_PHASE         (1u << 31)

/* Context state block, 64 bytes, at the start of a context */
typedef struct {
  uint32_t magic;
  uint8_t  version;
  uint8_t  direction;    /* opcode of the stream's jobs */
  uint8_t  framing;
  uint8_t  flags;        /* ABZ_CTX_FLAG_ENDED */
  uint32_t seq;          /* jobs of the stream so far */
  uint32_t hist_len;
  uint32_t crc32;        /* running checksums of the uncompressed data */
  uint32_t adler32;
  uint64_t total_len;    /* uncompressed length so far */
  uint32_t hist_adler32;
  uint8_t  bit_count;    /* decompress only, input bits left over */
  uint8_t  bits;
  uint8_t  reserved[22];
  uint32_t crc;          /* CRC-32 of bytes 0 to 59 */
} abz_ctx_state_t;

/* Check the layouts in both C and C++ */
#ifdef __cplusplus
#define ABZ_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define ABZ_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

ABZ_STATIC_ASSERT(sizeof(abz_desc_t) == 64, "descriptor is 64 bytes");
ABZ_STATIC_ASSERT(sizeof(abz_sg_entry_t) == 16, "SG entry is 16 bytes");
ABZ_STATIC_ASSERT(sizeof(abz_cqe_t) == 32, "completion record is 32 bytes");
ABZ_STATIC_ASSERT(sizeof(abz_ctx_state_t) == ABZ_CTX_STATE_BYTES, "state block is 64 bytes");

#endif /* ABZ_REGS_H */
