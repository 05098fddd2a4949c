#ifndef CM_REGS_H
#define CM_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define CM_REG_ID            0x000u
#define CM_REG_PARAM0        0x004u
#define CM_REG_PARAM1        0x008u
#define CM_REG_CTRL          0x010u
#define CM_REG_STATUS        0x014u
#define CM_REG_IRQ_STATUS    0x018u
#define CM_REG_IRQ_ENABLE    0x01Cu
#define CM_REG_RING_BASE_LO  0x020u
#define CM_REG_RING_BASE_HI  0x024u
#define CM_REG_RING_SIZE     0x028u
#define CM_REG_RING_HEAD     0x02Cu
#define CM_REG_RING_TAIL     0x030u
#define CM_REG_CQ_BASE_LO    0x040u
#define CM_REG_CQ_BASE_HI    0x044u
#define CM_REG_CQ_SIZE       0x048u
#define CM_REG_CQ_HEAD       0x04Cu
#define CM_REG_CQ_TAIL       0x050u
#define CM_REG_CLIP_THRESH   0x060u
#define CM_REG_DEAD_THRESH   0x064u
#define CM_REG_BURST_THRESH  0x068u
#define CM_REG_NOISE_FLOOR   0x06Cu
#define CM_REG_RD_TIMEOUT    0x070u
#define CM_REG_EVM_THRESH    0x074u
#define CM_REG_CYCLE_LO      0x078u /* a read captures CYCLE_HI */
#define CM_REG_CYCLE_HI      0x07Cu
#define CM_REG_SLOTS_DONE    0x080u
#define CM_REG_SLOTS_ABORTED 0x084u
#define CM_REG_LAST_DURATION 0x088u

/* RESET VALUES */
#define CM_ID_VALUE              0x434D0100u
#define CM_RST_CTRL              0x00000000u
#define CM_RST_STATUS            0x00000001u
#define CM_RST_IRQ_STATUS        0x00000000u
#define CM_RST_IRQ_ENABLE        0x00000000u
#define CM_RST_RING_BASE_LO      0x00000000u
#define CM_RST_RING_BASE_HI      0x00000000u
#define CM_RST_RING_SIZE         0x00000001u
#define CM_RST_RING_HEAD         0x00000000u
#define CM_RST_RING_TAIL         0x00000000u
#define CM_RST_CQ_BASE_LO        0x00000000u
#define CM_RST_CQ_BASE_HI        0x00000000u
#define CM_RST_CQ_SIZE           0x00000001u
#define CM_RST_CQ_HEAD           0x00000000u
#define CM_RST_CQ_TAIL           0x00000000u
#define CM_RST_CLIP_THRESH       0x00000010u
#define CM_RST_DEAD_THRESH       0x00000100u
#define CM_RST_BURST_THRESH      0x00002000u
#define CM_RST_NOISE_FLOOR       0x00000001u
#define CM_RST_RD_TIMEOUT        0x00001000u
#define CM_RST_EVM_THRESH        0x00004000u
#define CM_RST_CYCLE_LO          0x00000000u
#define CM_RST_CYCLE_HI          0x00000000u
#define CM_RST_SLOTS_DONE        0x00000000u
#define CM_RST_SLOTS_ABORTED     0x00000000u
#define CM_RST_LAST_DURATION     0x00000000u

/* PARAM0 AND PARAM1 */
#define CM_PARAM0_LAYERS_SHIFT   0
#define CM_PARAM0_LAYERS_MASK    0x000000FFu
#define CM_PARAM0_ANTENNAS_SHIFT 8
#define CM_PARAM0_ANTENNAS_MASK  0x0000FF00u
#define CM_PARAM0_PRBS_SHIFT     16
#define CM_PARAM0_PRBS_MASK      0xFFFF0000u
#define CM_PARAM1_ALLOCS_SHIFT   0
#define CM_PARAM1_ALLOCS_MASK    0x000000FFu

/* CTRL */
#define CM_CTRL_ENABLE           (1u << 0)
#define CM_CTRL_SOFT_RESET       (1u << 1) /* write 1 to start, reads 1 until done */

/* STATUS */
#define CM_STATUS_READY          (1u << 0)
#define CM_STATUS_BUSY           (1u << 1)
#define CM_STATUS_ZFILL          (1u << 2)
#define CM_STATUS_CQ_WAIT        (1u << 3)

/* IRQ_STATUS (W1C) AND IRQ_ENABLE */
#define CM_IRQ_CQ                (1u << 0)

/* RINGS AND QUEUES */
#define CM_RING_BASE_LO_MASK     0xFFFFFC00u /* bits [9:0] read as zero */
#define CM_CQ_BASE_LO_MASK       0xFFFFFFE0u /* bits [4:0] read as zero */
#define CM_BASE_HI_MASK          0x000000FFu /* address bits [39:32] */
#define CM_SIZE_MASK             0x000001FFu /* a power of two from 1 to 256 */
#define CM_INDEX_MASK            0x0000FFFFu /* free-running 16-bit indices */
#define CM_SIZE_MAX              256u

/* THRESHOLDS */
#define CM_CLIP_THRESH_MASK      0x0000FFFFu
#define CM_DEAD_THRESH_MASK      0xFFFFFFFFu /* UQ16.16 */
#define CM_BURST_THRESH_MASK     0x0000FFFFu /* UQ4.12 */
#define CM_NOISE_FLOOR_MASK      0x0000FFFFu
#define CM_RD_TIMEOUT_MASK       0x0000FFFFu
#define CM_EVM_THRESH_MASK       0x0000FFFFu /* UQ4.12 */

/* NOISE VARIANCE CODE: M x 4^E */
#define CM_NOISE_EXP_SHIFT       11
#define CM_NOISE_EXP_MASK        0xF800u
#define CM_NOISE_MANT_SHIFT      0
#define CM_NOISE_MANT_MASK       0x07FFu

/* MEMORY LAYOUT SIZES */
#define CM_ADDR_BITS             40
#define CM_DESC_BYTES            1024u /* ring entry stride */
#define CM_DESC_HDR_BYTES        64u
#define CM_ALLOC_REC_BYTES       32u
#define CM_MAX_ALLOCS            24u
#define CM_REPORT_BYTES          128u
#define CM_CQE_BYTES             32u
#define CM_LLR_ALIGN             64u
#define CM_REPORT_ALIGN          64u
#define CM_HEALTH_ALIGN          8u

/* DESCRIPTOR HEADER, SIXTEEN 32-BIT WORDS */
struct cm_desc_header {
    uint32_t word0;         /* slot id, allocation count, update count */
    uint32_t word1;         /* update symbols */
    uint32_t deadline_lo;   /* absolute cycle counter, zero means none */
    uint32_t deadline_hi;
    uint32_t sample_base_lo;
    uint32_t sample_base_hi;
    uint32_t exponent_base_lo;
    uint32_t exponent_base_hi;
    uint32_t estimate_base_lo;
    uint32_t estimate_base_hi;
    uint32_t health_address_lo;
    uint32_t health_address_hi;
    uint32_t residual_base_lo;  /* MMSE-IRC, 64-byte aligned */
    uint32_t residual_base_hi;
    uint32_t irc;           /* K_max, gamma */
    uint32_t reserved;
};

#define CM_DESC_SLOT_ID_SHIFT    0
#define CM_DESC_SLOT_ID_MASK     0x0000FFFFu
#define CM_DESC_NALLOC_SHIFT     16
#define CM_DESC_NALLOC_MASK      0x00FF0000u
#define CM_DESC_NUPD_SHIFT       24
#define CM_DESC_NUPD_MASK        0x0F000000u
#define CM_DESC_USYM0_SHIFT      0
#define CM_DESC_USYM0_MASK       0x0000000Fu
#define CM_DESC_USYM1_SHIFT      8
#define CM_DESC_USYM1_MASK       0x00000F00u
#define CM_DESC_ADDR_HI_MASK     0x000000FFu /* bits [39:32] of a 40-bit address */
#define CM_DESC_KMAX_SHIFT       0
#define CM_DESC_KMAX_MASK        0x0000000Fu /* 0 to 12 */
#define CM_DESC_GAMMA_SHIFT      16
#define CM_DESC_GAMMA_MASK       0xFFFF0000u /* UQ4.12 */
#define CM_KMAX_LIMIT            12u
#define CM_RESIDUAL_ALIGN        64u

/* ALLOCATION RECORD, EIGHT 32-BIT WORDS AT BYTE 64 + 32 i */
struct cm_alloc_record {
    uint32_t word0;         /* first PRB, PRB count */
    uint32_t word1;         /* layer indices, layer count, modulation, transform precoding */
    uint32_t word2;         /* data-symbol bitmap */
    uint32_t reserved;
    uint32_t llr_base_lo;   /* 64-byte aligned */
    uint32_t llr_base_hi;
    uint32_t report_lo;     /* 64-byte aligned */
    uint32_t report_hi;
};

struct cm_descriptor {
    struct cm_desc_header header;
    struct cm_alloc_record alloc[CM_MAX_ALLOCS];
};

#define CM_ALLOC_PRB0_SHIFT      0
#define CM_ALLOC_PRB0_MASK       0x000001FFu
#define CM_ALLOC_NPRB_SHIFT      16
#define CM_ALLOC_NPRB_MASK       0x01FF0000u
#define CM_ALLOC_LAYER_SHIFT(n)  (4 * (n)) /* layer index n in list order, n = 0..3 */
#define CM_ALLOC_LAYER_MASK(n)   (0xFu << (4 * (n)))
#define CM_ALLOC_NLAY_SHIFT      16
#define CM_ALLOC_NLAY_MASK       0x00070000u
#define CM_ALLOC_MOD_SHIFT       20
#define CM_ALLOC_MOD_MASK        0x00700000u
#define CM_ALLOC_TP              (1u << 24)
#define CM_ALLOC_BITMAP_SHIFT    0
#define CM_ALLOC_BITMAP_MASK     0x00003FFFu

/* MODULATION CODES AND BITS PER RE AND LAYER */
#define CM_MOD_PI2BPSK           0u
#define CM_MOD_QPSK              1u
#define CM_MOD_QAM16             2u
#define CM_MOD_QAM64             3u
#define CM_MOD_QAM256            4u
#define CM_MOD_QM(m)             ((m) == 0u ? 1u : 2u * (m))

/* REPORT, 128 BYTES AT THE REPORT ADDRESS */
struct cm_report {
    uint32_t word0;             /* slot id, allocation index, reason code */
    uint32_t flags;
    uint32_t llr_count;
    uint32_t forced_zero;
    uint32_t power_bursts;      /* PRB-symbols flagged by the power check */
    uint32_t erased_prbs;
    uint32_t write_errors;
    uint32_t distance_bursts;   /* PRB-symbols flagged by the distance check */
    uint32_t sinr[4];           /* UQ20.12 linear, list order */
    uint32_t gain[4];           /* UQ0.16 in [15:0], MMSE-IRC fields in [31:16] */
    uint32_t saturated[4];
    uint32_t layer_zero[4];
    uint64_t health_mask;
    uint64_t clip_flags;
    uint64_t dead_flags;
    uint64_t noise_floor_flags;
};

#define CM_RPT_SLOT_ID_SHIFT     0
#define CM_RPT_SLOT_ID_MASK      0x0000FFFFu
#define CM_RPT_ALLOC_SHIFT       16
#define CM_RPT_ALLOC_MASK        0x001F0000u
#define CM_RPT_REASON_SHIFT      24
#define CM_RPT_REASON_MASK       0xFF000000u

#define CM_RPT_ABORTED           (1u << 0)
#define CM_RPT_ZFILL             (1u << 1)
#define CM_RPT_MALFORMED         (1u << 2)
#define CM_RPT_ERASED            (1u << 3)
#define CM_RPT_DROPPED_SHIFT     4
#define CM_RPT_DROPPED_MASK      0x000000F0u /* list order */
#define CM_RPT_NOISE_FLOOR       (1u << 8)
#define CM_RPT_WRITE_ERROR       (1u << 9)
#define CM_RPT_POWER_BURST       (1u << 10)
#define CM_RPT_DISTANCE_BURST    (1u << 11)
#define CM_RPT_IRC_FALLBACK      (1u << 12)
#define CM_RPT_IRC_VDROP         (1u << 13)
#define CM_RPT_MIN_KP_SHIFT      16
#define CM_RPT_MIN_KP_MASK       0x000F0000u
#define CM_RPT_IRC_SHIFT         16 /* MMSE-IRC half of each gain word */
#define CM_RPT_IRC_MASK          0xFFFF0000u

/* REASON CODES */
#define CM_RS_OK                 0u
#define CM_RS_BAD_PRB            1u
#define CM_RS_BAD_LAYERS         2u
#define CM_RS_BAD_MOD            3u
#define CM_RS_BAD_BITMAP         4u
#define CM_RS_BAD_ADDR           5u
#define CM_RS_LAYER_CONFLICT     16u
#define CM_RS_LAYER_REPEAT       17u
#define CM_RS_BPSK_LAYERS        18u
#define CM_RS_TP_LAYERS          19u
#define CM_RS_TP_SIZE            20u
#define CM_RS_TP_CAPACITY        21u
#define CM_RS_SLOT_HEADER        22u
#define CM_RS_ABORTED            32u

/* COMPLETION ENTRY, 32 BYTES AT CQ BASE + (CQ_TAIL mod CQ_SIZE) x 32 */
struct cm_cqe {
    uint32_t word0;         /* slot id, status, allocation count */
    uint32_t ring_index;    /* [15:0] descriptor ring index */
    uint32_t flags;
    uint32_t write_errors;
    uint32_t erased_prbs;
    uint32_t start_cycle;   /* cycle counter [31:0] at the descriptor read */
    uint32_t end_cycle;     /* cycle counter [31:0] at the last write response */
    uint32_t reserved;
};

#define CM_CQE_SLOT_ID_SHIFT     0
#define CM_CQE_SLOT_ID_MASK      0x0000FFFFu
#define CM_CQE_STATUS_SHIFT      16
#define CM_CQE_STATUS_MASK       0x00FF0000u
#define CM_CQE_NALLOC_SHIFT      24
#define CM_CQE_NALLOC_MASK       0x1F000000u
#define CM_CQE_RING_INDEX_MASK   0x0000FFFFu

#define CM_CQE_ABORTED           (1u << 0)
#define CM_CQE_ERASED            (1u << 1)
#define CM_CQE_WRITE_ERROR       (1u << 2)
#define CM_CQE_DROPPED           (1u << 3)
#define CM_CQE_ZFILL             (1u << 4)
#define CM_CQE_MALFORMED         (1u << 5)
#define CM_CQE_IRC_FALLBACK      (1u << 6)

/* COMPLETION STATUS */
#define CM_ST_OK                 0u
#define CM_ST_ABORTED            1u
#define CM_ST_DESC_ERR           2u
#define CM_ST_TOO_MANY           3u
#define CM_ST_BAD_HEADER         4u

/* LAYOUT CHECKS */
#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct cm_desc_header) == 64, "descriptor header is 64 bytes");
_Static_assert(sizeof(struct cm_alloc_record) == 32, "allocation record is 32 bytes");
_Static_assert(sizeof(struct cm_descriptor) == 832, "descriptor read is 832 bytes");
_Static_assert(sizeof(struct cm_report) == 128, "report is 128 bytes");
_Static_assert(sizeof(struct cm_cqe) == 32, "completion entry is 32 bytes");
#endif

#endif
