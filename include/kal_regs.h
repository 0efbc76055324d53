#ifndef KAL_REGS_H
#define KAL_REGS_H

#include <assert.h>
#include <stddef.h>
#include <stdint.h>

/* REGISTER OFFSETS */
#define KAL_ID                   0x000u
#define KAL_VERSION              0x004u
#define KAL_CTRL                 0x008u
#define KAL_STATUS               0x00Cu
#define KAL_IRQ_STATUS           0x010u
#define KAL_IRQ_ENABLE           0x014u
#define KAL_SLOT_TICK_COUNT      0x018u
#define KAL_DEADLINE_TICKS       0x020u
#define KAL_WAIT_TICKS           0x024u
#define KAL_METRIC_THR           0x028u
#define KAL_ERASE_THR            0x02Cu
#define KAL_NORM_TARGET          0x030u
#define KAL_SHADOW_MARGIN        0x034u
#define KAL_HIGH_BASE_LO         0x040u
#define KAL_HIGH_BASE_HI         0x044u
#define KAL_HIGH_SIZE            0x048u
#define KAL_HIGH_PRODUCER        0x04Cu
#define KAL_HIGH_CONSUMER        0x050u
#define KAL_LOW_BASE_LO          0x060u
#define KAL_LOW_BASE_HI          0x064u
#define KAL_LOW_SIZE             0x068u
#define KAL_LOW_PRODUCER         0x06Cu
#define KAL_LOW_CONSUMER         0x070u
#define KAL_BANK0_STATUS         0x080u
#define KAL_BANK1_STATUS         0x084u
#define KAL_FETCH_ERR_INFO       0x090u
#define KAL_FETCH_ERR_ADDR_LO    0x094u
#define KAL_FETCH_ERR_ADDR_HI    0x098u
#define KAL_RESULT_ERR_ADDR_LO   0x09Cu
#define KAL_RESULT_ERR_ADDR_HI   0x0A0u
#define KAL_ATTEMPT_CYCLES_LAST  0x0B0u
#define KAL_ATTEMPT_CYCLES_MAX   0x0B4u
#define KAL_JOB_CYCLES_LAST      0x0B8u
#define KAL_DROPPED_BEATS        0x0BCu
#define KAL_ERR_COUNT_FETCH      0x0C0u
#define KAL_ERR_COUNT_AXI        0x0C4u
#define KAL_ERR_COUNT_RESULT     0x0C8u
#define KAL_ERR_COUNT_OVERFLOW   0x0CCu
#define KAL_ERR_COUNT_WATCHDOG   0x0D0u
#define KAL_ERR_COUNT_MALFORMED  0x0D4u
#define KAL_ERR_COUNT_STALE_SLOT 0x0D8u
#define KAL_ERR_COUNT_DEADLINE   0x0DCu

/* Ring r: 0 high, 1 low */
#define KAL_RING_STRIDE          0x020u
#define KAL_RING_BASE_LO(r)      (KAL_HIGH_BASE_LO + (r) * KAL_RING_STRIDE)
#define KAL_RING_BASE_HI(r)      (KAL_HIGH_BASE_HI + (r) * KAL_RING_STRIDE)
#define KAL_RING_SIZE(r)         (KAL_HIGH_SIZE + (r) * KAL_RING_STRIDE)
#define KAL_RING_PRODUCER(r)     (KAL_HIGH_PRODUCER + (r) * KAL_RING_STRIDE)
#define KAL_RING_CONSUMER(r)     (KAL_HIGH_CONSUMER + (r) * KAL_RING_STRIDE)
#define KAL_BANK_STATUS(b)       (KAL_BANK0_STATUS + (b) * 4u)
#define KAL_ERR_COUNT(bit)       (KAL_ERR_COUNT_FETCH + ((bit) - 2u) * 4u)

/* RESET AND CONSTANT VALUES */
#define KAL_ID_VALUE             0x4B414C4Du
#define KAL_VERSION_VALUE        0x00010001u
#define KAL_DEADLINE_TICKS_RESET 1u
#define KAL_WAIT_TICKS_RESET     2u
#define KAL_METRIC_THR_RESET     512u
#define KAL_ERASE_THR_RESET      1u
#define KAL_NORM_TARGET_RESET    8u
#define KAL_SHADOW_MARGIN_RESET  16u
#define KAL_RING_SIZE_RESET      4u
#define KAL_RING_SIZE_MIN        1u
#define KAL_RING_SIZE_MAX        12u
#define KAL_TICKS_MIN            1u
#define KAL_TICKS_MAX            15u
#define KAL_NORM_TARGET_MIN      1u
#define KAL_NORM_TARGET_MAX      31u

/* FIELDS */
#define KAL_VERSION_MINOR_SHIFT  0
#define KAL_VERSION_MINOR_MASK   0x0000FFFFu
#define KAL_VERSION_MAJOR_SHIFT  16
#define KAL_VERSION_MAJOR_MASK   0xFFFF0000u

#define KAL_CTRL_ENABLE          (1u << 0)
#define KAL_CTRL_ABORT           (1u << 1)

#define KAL_STATUS_BUSY          (1u << 0)
#define KAL_STATUS_ABORTING      (1u << 1)
#define KAL_STATUS_RUNNING       (1u << 2)
#define KAL_STATUS_WAITING       (1u << 3)
#define KAL_STATUS_UCI_ACTIVE    (1u << 4)
#define KAL_STATUS_LLR_ACTIVE    (1u << 5)

#define KAL_IRQ_DONE_HIGH        (1u << 0)
#define KAL_IRQ_DONE_LOW         (1u << 1)
#define KAL_IRQ_FETCH_ERROR      (1u << 2)
#define KAL_IRQ_AXI_ERROR        (1u << 3)
#define KAL_IRQ_RESULT_ERROR     (1u << 4)
#define KAL_IRQ_OVERFLOW         (1u << 5)
#define KAL_IRQ_WATCHDOG         (1u << 6)
#define KAL_IRQ_MALFORMED        (1u << 7)
#define KAL_IRQ_STALE_SLOT       (1u << 8)
#define KAL_IRQ_DEADLINE         (1u << 9)
#define KAL_IRQ_ABORT_DONE       (1u << 11)
#define KAL_IRQ_ALL              0x00000BFFu

#define KAL_TICKS_MASK           0x0000000Fu
#define KAL_METRIC_THR_MASK      0x0000FFFFu
#define KAL_ERASE_THR_MASK       0x00003FFFu
#define KAL_NORM_TARGET_MASK     0x0000001Fu
#define KAL_SHADOW_MARGIN_MASK   0x00000FFFu
#define KAL_BASE_LO_MASK         0xFFFFFFC0u
#define KAL_BASE_HI_MASK         0x000000FFu
#define KAL_SIZE_MASK            0x0000000Fu
#define KAL_INDEX_MASK           0x00000FFFu

#define KAL_BANK_SLOT_SHIFT      0
#define KAL_BANK_SLOT_MASK       0x0000FFFFu
#define KAL_BANK_STATE_SHIFT     16
#define KAL_BANK_STATE_MASK      0x00030000u
#define KAL_BANK_IN_USE          (1u << 18)
#define KAL_BANK_TICKS_SHIFT     20
#define KAL_BANK_TICKS_MASK      0x00F00000u
#define KAL_BANK_CCES_SHIFT      24
#define KAL_BANK_CCES_MASK       0xFF000000u

#define KAL_BANK_EMPTY           0u
#define KAL_BANK_FILLING         1u
#define KAL_BANK_READY           2u
#define KAL_BANK_EXPIRED         3u

#define KAL_FETCH_ERR_INDEX_SHIFT 0
#define KAL_FETCH_ERR_INDEX_MASK  0x00000FFFu
#define KAL_FETCH_ERR_RING        (1u << 16)

#define KAL_ADDR_HI_MASK         0x000000FFu
#define KAL_CYCLES16_MASK        0x0000FFFFu
#define KAL_ERR_COUNT_MASK       0x0000FFFFu

/* MODES AND STATUS CODES */
#define KAL_MODE_PDCCH           1u
#define KAL_MODE_PBCH            2u
#define KAL_MODE_UCI             3u

#define KAL_LIST_2               1u
#define KAL_LIST_4               2u
#define KAL_LIST_8               3u

#define KAL_JOB_OK               0u
#define KAL_JOB_MALFORMED        1u
#define KAL_JOB_STALE_SLOT       2u
#define KAL_JOB_AXI_ERROR        3u
#define KAL_JOB_ABORTED          4u

#define KAL_ATT_HIT              0u
#define KAL_ATT_DUPLICATE        1u
#define KAL_ATT_NO_HIT           2u
#define KAL_ATT_EARLY_STOP       3u
#define KAL_ATT_GATED            4u
#define KAL_ATT_ALL_ZERO         5u
#define KAL_ATT_ERASED           6u
#define KAL_ATT_MALFORMED        7u
#define KAL_ATT_SKIPPED          8u
#define KAL_ATT_ABORTED          9u
#define KAL_ATT_WATCHDOG         10u
#define KAL_ATT_STATUS_COUNT     11u

/* MEMORY LAYOUTS */
#define KAL_DESC_BYTES           64u
#define KAL_CAND_BYTES           8u
#define KAL_CAND_MAX             48u
#define KAL_RNTI_MAX             8u
#define KAL_SCRAMBLE_IDS         4u
#define KAL_RESULT_HEADER_BYTES  32u
#define KAL_ATTEMPT_BYTES        16u
#define KAL_HIT_BYTES            32u
#define KAL_HIT_PAYLOAD_BYTES    24u

#define KAL_RESULT_ATTEMPT_OFFSET(i)     (KAL_RESULT_HEADER_BYTES + (i) * KAL_ATTEMPT_BYTES)
#define KAL_RESULT_HIT_OFFSET(att, h)    (KAL_RESULT_ATTEMPT_OFFSET(att) + (h) * KAL_HIT_BYTES)
#define KAL_RESULT_BYTES(att, hits)      KAL_RESULT_HIT_OFFSET(att, hits)

/* Payload bit i is bit i % 8 of byte i / 8 */
#define KAL_PAYLOAD_BIT(bytes, i) (((bytes)[(i) >> 3] >> ((i) & 7u)) & 1u)

struct kal_desc_pdcch {
  uint32_t tag;
  uint8_t mode;
  uint8_t list;
  uint8_t rnti_count;
  uint8_t cand_count;
  uint64_t result_addr;
  uint64_t cand_addr;
  uint16_t slot;
  uint8_t reserved0[6];
  uint16_t rnti[KAL_RNTI_MAX];
  struct {
    uint16_t n_id;
    uint16_t n_rnti;
  } scramble[KAL_SCRAMBLE_IDS];
};

struct kal_desc_pbch {
  uint32_t tag;
  uint8_t mode;
  uint8_t list;
  uint8_t first_cce;
  uint8_t l_max;
  uint64_t result_addr;
  uint16_t slot;
  uint16_t n_id_cell;
  uint8_t ssb_index;
  uint8_t reserved0[43];
};

struct kal_desc_uci {
  uint32_t tag;
  uint8_t mode;
  uint8_t reserved0[3];
  uint64_t result_addr;
  uint64_t payload_addr;
  uint16_t a;
  uint16_t e;
  uint16_t n;
  uint8_t reserved1[34];
};

/* AL_CODE bits 2:0, aggregation level 1 << code */
struct kal_cand {
  uint8_t first_cce;
  uint8_t al_code;
  uint8_t a;
  uint8_t scramble;
  uint16_t e;
  uint16_t n;
};

#define KAL_CAND_AL_CODE_MASK    0x07u
#define KAL_CAND_SCRAMBLE_MASK   0x03u

struct kal_result_header {
  uint32_t tag;
  uint8_t status;
  uint8_t mode;
  uint8_t attempts;
  uint8_t hits;
  uint8_t count[KAL_ATT_STATUS_COUNT];
  uint8_t reserved0;
  uint32_t cycles;
  uint16_t e;
  uint16_t n;
  uint8_t blocks;
  uint8_t reserved1;
  uint16_t k;
};

struct kal_attempt {
  uint8_t status_flags;
  uint8_t path_rnti;
  uint8_t dup_of;
  uint8_t leaves;
  uint32_t metric;
  uint16_t e;
  uint16_t n;
  uint16_t cycles;
  uint8_t reserved0[2];
};

#define KAL_ATT_STATUS_MASK      0x0Fu
#define KAL_ATT_MULTI            (1u << 4)
#define KAL_ATT_SHADOWED         (1u << 5)
#define KAL_ATT_PATH_SHIFT       0
#define KAL_ATT_PATH_MASK        0x07u
#define KAL_ATT_RNTI_SHIFT       3
#define KAL_ATT_RNTI_MASK        0x38u
#define KAL_METRIC_MASK          0x000FFFFFu

struct kal_hit {
  uint8_t attempt;
  uint8_t rnti;
  uint16_t a;
  uint32_t metric;
  uint8_t payload[KAL_HIT_PAYLOAD_BYTES];
};

/* Layouts are little-endian and need no packing on a little-endian host */
static_assert(sizeof(struct kal_desc_pdcch) == KAL_DESC_BYTES, "PDCCH descriptor size");
static_assert(offsetof(struct kal_desc_pdcch, cand_addr) == 16, "PDCCH CAND_ADDR");
static_assert(offsetof(struct kal_desc_pdcch, slot) == 24, "PDCCH SLOT");
static_assert(offsetof(struct kal_desc_pdcch, rnti) == 32, "PDCCH RNTI");
static_assert(offsetof(struct kal_desc_pdcch, scramble) == 48, "PDCCH SCRAMBLE");
static_assert(sizeof(struct kal_desc_pbch) == KAL_DESC_BYTES, "PBCH descriptor size");
static_assert(offsetof(struct kal_desc_pbch, slot) == 16, "PBCH SLOT");
static_assert(offsetof(struct kal_desc_pbch, n_id_cell) == 18, "PBCH N_ID_CELL");
static_assert(offsetof(struct kal_desc_pbch, ssb_index) == 20, "PBCH SSB_INDEX");
static_assert(sizeof(struct kal_desc_uci) == KAL_DESC_BYTES, "UCI descriptor size");
static_assert(offsetof(struct kal_desc_uci, payload_addr) == 16, "UCI PAYLOAD_ADDR");
static_assert(offsetof(struct kal_desc_uci, a) == 24, "UCI A");
static_assert(offsetof(struct kal_desc_uci, e) == 26, "UCI E");
static_assert(offsetof(struct kal_desc_uci, n) == 28, "UCI N");
static_assert(sizeof(struct kal_cand) == KAL_CAND_BYTES, "candidate entry size");
static_assert(offsetof(struct kal_cand, e) == 4, "candidate E");
static_assert(sizeof(struct kal_result_header) == KAL_RESULT_HEADER_BYTES, "result header size");
static_assert(offsetof(struct kal_result_header, count) == 8, "result COUNT");
static_assert(offsetof(struct kal_result_header, cycles) == 20, "result CYCLES");
static_assert(offsetof(struct kal_result_header, e) == 24, "result E");
static_assert(offsetof(struct kal_result_header, blocks) == 28, "result BLOCKS");
static_assert(offsetof(struct kal_result_header, k) == 30, "result K");
static_assert(sizeof(struct kal_attempt) == KAL_ATTEMPT_BYTES, "attempt record size");
static_assert(offsetof(struct kal_attempt, metric) == 4, "attempt METRIC");
static_assert(offsetof(struct kal_attempt, cycles) == 12, "attempt CYCLES");
static_assert(sizeof(struct kal_hit) == KAL_HIT_BYTES, "hit entry size");
static_assert(offsetof(struct kal_hit, payload) == 8, "hit PAYLOAD");

#endif
