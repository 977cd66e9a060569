/* Arrowroot-CAE register map and memory layouts */
#ifndef ARR_REGS_H
#define ARR_REGS_H

#include <stdint.h>

/* Global registers */
#define ARR_REG_ID               0x0000u
#define ARR_REG_CONFIG           0x0004u
#define ARR_REG_CTRL             0x0008u
#define ARR_REG_STATUS           0x000Cu
#define ARR_REG_SA_BASE_LO       0x0010u
#define ARR_REG_SA_BASE_HI       0x0014u
#define ARR_REG_KEY_CMD          0x0018u
#define ARR_REG_KEY_STATUS       0x001Cu
#define ARR_REG_ERR_STATUS       0x0020u
#define ARR_REG_ERR_INFO         0x0024u
#define ARR_REG_ERR_ADDR_LO      0x0028u
#define ARR_REG_ERR_ADDR_HI      0x002Cu
#define ARR_REG_ERR_IRQ_ADDR_LO  0x0030u
#define ARR_REG_ERR_IRQ_ADDR_HI  0x0034u
#define ARR_REG_ERR_IRQ_DATA     0x0038u
#define ARR_REG_SA_IRQ_ADDR_LO   0x0040u
#define ARR_REG_SA_IRQ_ADDR_HI   0x0044u
#define ARR_REG_SA_IRQ_DATA      0x0048u
#define ARR_REG_SCRATCH          0x004Cu

#define ARR_BLOCK_ID             0x41525243u

#define ARR_CTRL_SOFT_RESET            (1u << 0)
#define ARR_STATUS_SOFT_RESET_BUSY     (1u << 0)
#define ARR_STATUS_FATAL               (1u << 1)
#define ARR_KEY_CMD_LOAD               (1u << 0)
#define ARR_KEY_CMD_ZEROIZE            (1u << 1)
#define ARR_KEY_STATUS_LOADED          (1u << 0)
#define ARR_KEY_STATUS_ZEROIZE_BUSY    (1u << 1)

/* ARR_REG_CONFIG fields */
#define ARR_CONFIG_PKA_EN              (1u << 0)
#define ARR_CONFIG_CHACHA_EN           (1u << 1)
#define ARR_CONFIG_RINGS_SHIFT         8
#define ARR_CONFIG_RINGS_MASK          0x0000FF00u
#define ARR_CONFIG_JOBS_SHIFT          16
#define ARR_CONFIG_JOBS_MASK           0x01FF0000u

/* ARR_REG_ERR_STATUS fields (write 1 to bit 0 to clear the capture) */
#define ARR_ERR_STATUS_VALID           (1u << 0)
#define ARR_ERR_STATUS_OVERFLOW        (1u << 1)
#define ARR_ERR_STATUS_UNIT_SHIFT      4
#define ARR_ERR_STATUS_UNIT_MASK       0x000000F0u
#define ARR_ERR_STATUS_CODE_SHIFT      8
#define ARR_ERR_STATUS_CODE_MASK       0x0000FF00u
#define ARR_ERR_UNIT_DRBG              9u

/* ARR_REG_ERR_INFO fields */
#define ARR_ERR_INFO_JOB_SHIFT         0
#define ARR_ERR_INFO_JOB_MASK          0x000000FFu
#define ARR_ERR_INFO_RING_SHIFT        8
#define ARR_ERR_INFO_RING_MASK         0x00003F00u

/* Error manager: completion counts per status, ECC injection and scrubbing */
#define ARR_REG_STATUS_COUNT(code)     (0x0100u + 4u * (code))
#define ARR_REG_STATUS_COUNT_BASE      0x0100u
#define ARR_REG_ECC_INJECT             0x0140u
#define ARR_REG_SCRUB_CFG              0x0144u
#define ARR_REG_ECC_CORRECTED          0x0148u
#define ARR_REG_ECC_UNCORRECTABLE      0x014Cu
#define ARR_REG_ECC_LAST               0x0150u
#define ARR_REG_SCRUB_PASSES           0x0154u
#define ARR_REG_WDOG_DMA               0x0160u
#define ARR_REG_WDOG_TIMEOUTS          0x0164u
#define ARR_REG_WDOG_ENGINE(class)     (0x0168u + 4u * (class))
#define ARR_REG_WDOG_ESP               0x0168u
#define ARR_REG_WDOG_SA                0x016Cu
#define ARR_REG_WDOG_PKA               0x0170u
#define ARR_REG_WDOG_DRBG              0x0174u
#define ARR_REG_WDOG_HASH              0x0178u
#define ARR_REG_WDOG_ENGINE_TIMEOUTS   0x017Cu
#define ARR_REG_WDOG_HELD              0x0180u
#define ARR_REG_RING_HALTED_LO         0x0184u
#define ARR_REG_RING_HALTED_HI         0x0188u
#define ARR_REG_RING_LOST_LO           0x018Cu
#define ARR_REG_RING_LOST_HI           0x0190u
#define ARR_REG_RING_HALTS             0x0194u

/* ARR_REG_ECC_INJECT fields */
#define ARR_ECC_INJECT_FIRST_SHIFT     0
#define ARR_ECC_INJECT_FIRST_MASK      0x000007FFu
#define ARR_ECC_INJECT_SECOND_SHIFT    12
#define ARR_ECC_INJECT_SECOND_MASK     0x007FF000u
#define ARR_ECC_INJECT_SECOND_EN       (1u << 24)
#define ARR_ECC_INJECT_MEMORY_SHIFT    27
#define ARR_ECC_INJECT_MEMORY_MASK     0x78000000u
#define ARR_ECC_INJECT_ARM             (1u << 31)

/* ECC memories, for ARR_REG_ECC_INJECT */
#define ARR_MEM_JOB_INFO               0
#define ARR_MEM_JOB_RESULT             1
#define ARR_MEM_SA_STATE               2
#define ARR_MEM_SA_PARAMS              3
#define ARR_MEM_SA_KEYS                4
#define ARR_MEM_SA_TAGS                5
#define ARR_MEM_SA_POISON              6
#define ARR_MEM_SA_WINDOW              7
#define ARR_MEM_REORDER                8
#define ARR_MEM_VICTIM                 9
#define ARR_MEM_SA_AUTH                10

/* ARR_REG_SCRUB_CFG fields */
#define ARR_SCRUB_CFG_ENABLE           (1u << 0)
#define ARR_SCRUB_CFG_INTERVAL_SHIFT   16
#define ARR_SCRUB_CFG_INTERVAL_MASK    0xFFFF0000u
#define ARR_SCRUB_INTERVAL_DEFAULT     256

/* ARR_REG_ECC_LAST fields */
#define ARR_ECC_LAST_INDEX_MASK        0x0000FFFFu
#define ARR_ECC_LAST_IN_SA             (1u << 16)
#define ARR_ECC_LAST_MEMORY_SHIFT      27
#define ARR_ECC_LAST_MEMORY_MASK       0x78000000u
/* SA cache indices from here up name poison bitmap words (index - base), below it cache entries */
#define ARR_ECC_LAST_SA_POISON_BASE    1024u
#define ARR_ECC_LAST_VALID             (1u << 31)

/* ARR_REG_WDOG_DMA fields, the limit in ticks of 64 cycles (0 turns the watchdog off) */
#define ARR_WDOG_LIMIT_MASK            0x0000FFFFu
#define ARR_WDOG_TICK_CYCLES           64
#define ARR_WDOG_DMA_DEFAULT           1024

/* Engine watchdog limits, in ticks of 1,024 cycles (0 turns a class off) */
#define ARR_WDOG_ENGINE_TICK_CYCLES    1024
#define ARR_WDOG_ESP_DEFAULT           1024
#define ARR_WDOG_SA_DEFAULT            1024
#define ARR_WDOG_PKA_DEFAULT           8192
#define ARR_WDOG_DRBG_DEFAULT          1024
#define ARR_WDOG_HASH_DEFAULT          1024

/* ARR_REG_SCRUB_PASSES fields */
#define ARR_SCRUB_PASSES_JOB_MASK      0x0000FFFFu
#define ARR_SCRUB_PASSES_SA_SHIFT      16

/* Units named in ARR_REG_ERR_STATUS */
#define ARR_UNIT_HOST                  0
#define ARR_UNIT_SCHED                 1
#define ARR_UNIT_DMA                   2
#define ARR_UNIT_SA                    3
#define ARR_UNIT_ESP                   4
#define ARR_UNIT_HASH                  7
#define ARR_UNIT_PKA                   8
#define ARR_UNIT_DRBG                  9
#define ARR_UNIT_ERR                   10
/* DRBG registers */
#define ARR_REG_DRBG_CMD              0x0400u
#define ARR_REG_DRBG_STATUS           0x0404u
#define ARR_REG_DRBG_RCT_CUTOFF       0x0408u
#define ARR_REG_DRBG_APT_CUTOFF       0x040Cu
#define ARR_REG_DRBG_RESEED_INTERVAL  0x0410u
#define ARR_REG_DRBG_EXTRA_BASE       0x0420u
#define ARR_REG_DRBG_EXTRA(word)      (ARR_REG_DRBG_EXTRA_BASE + 4u * (word))
#define ARR_DRBG_EXTRA_WORDS          8

#define ARR_DRBG_CMD_INSTANTIATE       (1u << 0)
#define ARR_DRBG_CMD_RESEED            (1u << 1)
#define ARR_DRBG_CMD_UNINSTANTIATE     (1u << 2)
#define ARR_DRBG_CMD_EXTRA             (1u << 8)
#define ARR_DRBG_STATUS_INSTANTIATED   (1u << 0)
#define ARR_DRBG_STATUS_HEALTH_FAILED  (1u << 1)
#define ARR_DRBG_STATUS_BUSY           (1u << 2)

#define ARR_DRBG_RCT_CUTOFF_DEFAULT    21u
#define ARR_DRBG_APT_CUTOFF_DEFAULT    311u
#define ARR_DRBG_RESEED_INTERVAL_DEFAULT 1024u
#define ARR_DRBG_BYTES_MAX             65536u

/* Per-ring registers */
#define ARR_RING_REG_BASE        0x2000u
#define ARR_RING_REG_STRIDE      0x0080u
#define ARR_RING_REG(ring, reg)  (ARR_RING_REG_BASE + (ring) * ARR_RING_REG_STRIDE + (reg))

#define ARR_RING_BASE_LO         0x00u
#define ARR_RING_BASE_HI         0x04u
#define ARR_RING_SIZE            0x08u
#define ARR_RING_HEAD            0x0Cu
#define ARR_RING_TAIL            0x10u
#define ARR_RING_CQ_BASE_LO      0x14u
#define ARR_RING_CQ_BASE_HI      0x18u
#define ARR_RING_CQ_SIZE         0x1Cu
#define ARR_RING_CQ_HEAD         0x20u
#define ARR_RING_CQ_TAIL         0x24u
#define ARR_RING_CMD             0x28u
#define ARR_RING_STATUS          0x2Cu
#define ARR_RING_CFG             0x30u
#define ARR_RING_IRQ_ADDR_LO     0x34u
#define ARR_RING_IRQ_ADDR_HI     0x38u
#define ARR_RING_IRQ_DATA        0x3Cu
#define ARR_RING_IRQ_CFG         0x40u
#define ARR_RING_IRQ_TIMER       0x44u
#define ARR_RING_ERROR           0x48u

#define ARR_RING_CMD_START             (1u << 0)
#define ARR_RING_CMD_STOP              (1u << 1)
#define ARR_RING_CMD_RESET             (1u << 2)
#define ARR_RING_STATUS_STARTED        (1u << 0)
#define ARR_RING_STATUS_RESET_BUSY     (1u << 1)
#define ARR_RING_STATUS_HALTED         (1u << 2)
#define ARR_RING_STATUS_INFLIGHT_SHIFT 16
#define ARR_RING_STATUS_INFLIGHT_MASK  0x01FF0000u

/* ARR_RING_CFG fields */
#define ARR_RING_CFG_WEIGHT_SHIFT      0
#define ARR_RING_CFG_WEIGHT_MASK       0x000000FFu
#define ARR_RING_CFG_LIMIT_SHIFT       16
#define ARR_RING_CFG_LIMIT_MASK        0x01FF0000u

/* ARR_RING_IRQ_CFG fields */
#define ARR_RING_IRQ_CFG_COUNT_SHIFT   0
#define ARR_RING_IRQ_CFG_COUNT_MASK    0x000000FFu
#define ARR_RING_IRQ_CFG_ENABLE        (1u << 31)

/* ARR_RING_ERROR fields */
#define ARR_RING_ERROR_VALID           (1u << 0)
#define ARR_RING_ERROR_INDEX_SHIFT     16
#define ARR_RING_ERROR_INDEX_MASK      0xFFFF0000u

/* Descriptor opcodes */
#define ARR_OP_ESP_OUT           0x01u
#define ARR_OP_ESP_IN            0x02u
#define ARR_OP_SA_ADD            0x10u
#define ARR_OP_SA_DELETE         0x11u
#define ARR_OP_SA_FLUSH          0x12u
#define ARR_OP_PK_RSA            0x20u
#define ARR_OP_PK_ECDSA          0x21u
#define ARR_OP_PK_ECDH           0x22u
#define ARR_OP_DRBG              0x30u

#define ARR_DESC_FLAG_IV_DRBG    (1u << 0)
#define ARR_DESC_FLAG_FLUSH_ALL  (1u << 1)

/* Completion status codes */
#define ARR_ST_SUCCESS           0u
#define ARR_ST_ICV_MISMATCH      1u
#define ARR_ST_REPLAY_REJECT     2u
#define ARR_ST_BAD_PADDING       3u
#define ARR_ST_SEQ_EXHAUSTED     4u
#define ARR_ST_LIFETIME_EXPIRED  5u
#define ARR_ST_KEY_UNWRAP_FAIL   6u
#define ARR_ST_BUS_ERROR         7u
#define ARR_ST_MALFORMED         8u
#define ARR_ST_TIMEOUT           9u
#define ARR_ST_UNCORRECTABLE     10u
#define ARR_ST_FAULT_CHECK       11u

#define ARR_CQ_FLAG_PHASE          (1u << 0)
#define ARR_CQ_FLAG_SOFT_LIFETIME  (1u << 1)

/* SA record */
#define ARR_SA_RECORD_BYTES      512u
#define ARR_SA_FLAG_VALID        (1u << 0)
#define ARR_SA_FLAG_INBOUND      (1u << 1)
#define ARR_SA_FLAG_TUNNEL       (1u << 2)
#define ARR_SA_FLAG_ESN          (1u << 3)
#define ARR_SA_FLAG_REPLAY       (1u << 4)
#define ARR_SA_FLAG_OUTER_IPV6   (1u << 5)
#define ARR_SA_STATE_OPEN        (1u << 0)
#define ARR_SA_STATE_POISONED    (1u << 1)
#define ARR_SA_STATE_SOFT_FIRED  (1u << 2)

#define ARR_CIPHER_NULL          0u
#define ARR_CIPHER_AES_GCM       1u
#define ARR_CIPHER_AES_CBC       2u
#define ARR_CIPHER_AES_CTR       3u
#define ARR_CIPHER_CHACHA        4u
#define ARR_AUTH_NONE            0u
#define ARR_AUTH_SHA1_96         1u
#define ARR_AUTH_SHA256_128      2u
#define ARR_AUTH_SHA384_192      3u
#define ARR_AUTH_SHA512_256      4u
#define ARR_KEY_128              0u
#define ARR_KEY_192              1u
#define ARR_KEY_256              2u
#define ARR_BLOB_WRAPPED         1u
#define ARR_BLOB_SEALED          2u

/* Key material: a 32-byte AES field, then the HMAC key (staged) or the HMAC states (sealed) */
#define ARR_AES_FIELD_BYTES      32u
#define ARR_HMAC_KEY_BYTES_SHA1_96      20u
#define ARR_HMAC_KEY_BYTES_SHA256_128   32u
#define ARR_HMAC_KEY_BYTES_SHA384_192   48u
#define ARR_HMAC_KEY_BYTES_SHA512_256   64u
#define ARR_WRAPPED_BLOB_BYTES_GCM      40u
#define ARR_WRAPPED_BLOB_BYTES_SHA1_96      64u
#define ARR_WRAPPED_BLOB_BYTES_SHA256_128   72u
#define ARR_WRAPPED_BLOB_BYTES_SHA384_192   88u
#define ARR_WRAPPED_BLOB_BYTES_SHA512_256   104u
#define ARR_SEALED_BLOB_BYTES_GCM       48u
#define ARR_SEALED_BLOB_BYTES_SHA1_96       112u
#define ARR_SEALED_BLOB_BYTES_SHA256_128    112u
#define ARR_SEALED_BLOB_BYTES_SHA384_192    176u
#define ARR_SEALED_BLOB_BYTES_SHA512_256    176u

/* 64-byte descriptor, little-endian */
struct arr_desc_esp {
    uint8_t  opcode;
    uint8_t  flags;
    uint16_t reserved_2;
    uint32_t cookie;
    uint32_t sa_index;
    uint32_t src_len;
    uint64_t src_addr;
    uint64_t dst_addr;
    uint32_t dst_len;
    uint8_t  src_sg_count;
    uint8_t  dst_sg_count;
    uint16_t reserved_38;
    uint8_t  iv[16];
    uint64_t reserved_56;
};

struct arr_desc_sa {
    uint8_t  opcode;
    uint8_t  flags;
    uint16_t reserved_2;
    uint32_t cookie;
    uint32_t sa_index;
    uint32_t reserved_12;
    uint64_t record_addr;
    uint8_t  reserved_24[40];
};

struct arr_desc_pk {
    uint8_t  opcode;
    uint8_t  flags;
    uint16_t reserved_2;
    uint32_t cookie;
    uint8_t  operation;
    uint8_t  curve;
    uint16_t size_bits;
    uint32_t reserved_12;
    uint64_t key_addr;
    uint64_t src_addr;
    uint64_t dst_addr;
    uint8_t  reserved_40[24];
};

struct arr_desc_drbg {
    uint8_t  opcode;
    uint8_t  flags;
    uint16_t reserved_2;
    uint32_t cookie;
    uint32_t byte_count;
    uint32_t reserved_12;
    uint64_t dst_addr;
    uint8_t  reserved_24[40];
};

struct arr_sg_entry {
    uint64_t addr;
    uint32_t length;
    uint32_t reserved_12;
};

struct arr_cq_record {
    uint32_t cookie;
    uint16_t desc_index;
    uint8_t  status;
    uint8_t  flags;
    uint32_t out_len;
    uint32_t info;
};

#endif /* ARR_REGS_H */
