/* Kloten-ISP register map */
#ifndef KLT_ISP_REGS_H
#define KLT_ISP_REGS_H

#include <stdint.h>

/* Direct registers */
#define KLT_ID                  0x000u
#define KLT_ID_VALUE            0x4B4C5449u
#define KLT_CTRL                0x004u
#define KLT_CTRL_START          (1u << 0)
#define KLT_CTRL_STOP           (1u << 1)
#define KLT_CTRL_COMMIT         (1u << 2)
#define KLT_CTRL_TEST           (1u << 3)
#define KLT_STATUS              0x008u
#define KLT_STATUS_RUNNING      (1u << 0)
#define KLT_STATUS_BUSY         (1u << 1)
#define KLT_STATUS_COMMITTED    (1u << 2)
#define KLT_STATUS_INIT_BUSY    (1u << 3)
#define KLT_STATUS_LOCKED       (1u << 4)
#define KLT_STATUS_RECOVERING   (1u << 5)
#define KLT_STATUS_FRAME_ACTIVE (1u << 6)
#define KLT_STATUS_COMMIT_FAILED (1u << 7)
#define KLT_STATUS_TEST_PENDING (1u << 8)
#define KLT_STATUS_TEST_RUNNING (1u << 9)
#define KLT_FRAME_COUNT         0x00Cu
#define KLT_CORR_COUNT          0x010u
#define KLT_IRQ_STATUS          0x014u
#define KLT_IRQ_ENABLE          0x018u
#define KLT_IRQ_FRAME_DONE      (1u << 0)
#define KLT_IRQ_FRAME_ABORTED   (1u << 1)
#define KLT_IRQ_FAULT           (1u << 2)
#define KLT_IRQ_COMMIT_DONE     (1u << 3)
#define KLT_IRQ_COMMIT_FAILED   (1u << 4)
#define KLT_FAULT_STATUS        0x020u
#define KLT_TEST_DROPPED        0x024u
#define KLT_WDG_SERVICE         0x028u
#define KLT_WDG_SERVICE_KEY     0x5AA5C33Cu
#define KLT_INJ_CTRL            0x030u
#define KLT_INJ_ARM             (1u << 0)
#define KLT_INJ_KIND(k)         (((uint32_t)(k) & 0x3u) << 1)
#define KLT_INJ_TARGET(t)       (((uint32_t)(t) & 0xFFu) << 8)
#define KLT_INJ_BIT(b)          (((uint32_t)(b) & 0xFFu) << 16)

/* Injection kinds and targets */
#define KLT_INJ_SINGLE          0u
#define KLT_INJ_DOUBLE          1u
#define KLT_INJ_COUNTER         2u
#define KLT_INJ_TIMEOUT         3u
#define KLT_INJ_WORKING         0u
#define KLT_INJ_SHD_STAGING     1u
#define KLT_INJ_GAM_STAGING     2u
#define KLT_INJ_ELASTIC         3u
#define KLT_INJ_FRONTEND_ROW    4u
#define KLT_INJ_GREEN_ROW       5u
#define KLT_INJ_CDIFF1_ROW      6u
#define KLT_INJ_CDIFF2_ROW      7u
#define KLT_INJ_CHROMA_ROW      8u
#define KLT_INJ_SHD_ACTIVE      9u
#define KLT_INJ_GAM_ACTIVE      10u
#define KLT_INJ_DMA_Y_FIFO      11u
#define KLT_INJ_DMA_UV_FIFO     12u
#define KLT_INJ_STATS_BANK      13u
#define KLT_INJ_DMA_STATS       14u
#define KLT_INJ_DMA_Y_BURST     15u
#define KLT_INJ_DMA_UV_BURST    16u
#define KLT_INJ_DMA_W_ORDER     17u
#define KLT_INJ_DMA_B_ORDER     18u
#define KLT_INJ_STATS_HIST      19u
#define KLT_INJ_DMA_LEDGER      20u
#define KLT_INJ_HIST_RAM        21u
#define KLT_INJ_STORE_BANK(b)   (22u + (b))
#define KLT_INJ_TONE_ROW(r)     (26u + (r))
#define KLT_INJ_GRID_BANK(b)    (28u + (b))
#define KLT_INJ_TNR_ROWS        30u
#define KLT_INJ_TNR_CHROMA      31u
#define KLT_INJ_TNR_Y_FIFO      32u
#define KLT_INJ_TNR_UV_FIFO     33u
#define KLT_INJ_FRAME_A         0u
#define KLT_INJ_FRAME_B         1u
#define KLT_INJ_LINE_A          2u
#define KLT_INJ_LINE_B          3u
#define KLT_INJ_EXP_LINE_A(e)   (4u + (e))
#define KLT_INJ_EXP_LINE_B(e)   (7u + (e))

/* Fault status bits */
#define KLT_FAULT_EB_OVERFLOW   (1u << 0)
#define KLT_FAULT_MALFORMED     (1u << 1)
#define KLT_FAULT_ECC_DATA      (1u << 2)
#define KLT_FAULT_ECC_CONFIG    (1u << 3)
#define KLT_FAULT_ECC_STAGING   (1u << 4)
#define KLT_FAULT_BUS_ERROR     (1u << 5)
#define KLT_FAULT_BUS_TIMEOUT   (1u << 6)
#define KLT_FAULT_WATCHDOG      (1u << 7)
#define KLT_FAULT_PROGRESS      (1u << 8)
#define KLT_FAULT_COUNTER       (1u << 9)
#define KLT_FAULT_ECC_BACKUP    (1u << 10)
#define KLT_FAULT_TEST_FRAME    (1u << 11)
#define KLT_FAULT_REF_CRC       (1u << 12)
#define KLT_FAULT_READ_ORDER    (1u << 13)

/* Configuration registers (staged, taken by a commit) */
#define KLT_FRAME_SIZE          0x100u
#define KLT_FRAME_SIZE_VALUE(w, h) (((uint32_t)(w) & 0xFFFu) | (((uint32_t)(h) & 0xFFFu) << 16))
#define KLT_BAYER               0x104u
#define KLT_BAYER_RGGB          0u
#define KLT_BAYER_GRBG          1u
#define KLT_BAYER_GBRG          2u
#define KLT_BAYER_BGGR          3u
#define KLT_TEST_FRAME          0x108u
#define KLT_TEST_BARS           0u
#define KLT_TEST_RAMP           1u
#define KLT_TEST_LFSR           2u
#define KLT_TEST_CHECKER        3u
#define KLT_DEC_KNEE_A(k)       (0x110u + 8u * (k))
#define KLT_DEC_KNEE_B(k)       (0x114u + 8u * (k))
#define KLT_BLACK(i)            (0x190u + 4u * (i))
#define KLT_DPC                 0x1A0u
#define KLT_DPC_ENABLE          (1u << 31)
#define KLT_SHD_CTRL            0x200u
#define KLT_SHD_CELL_X          0x204u
#define KLT_SHD_CELL_Y          0x208u
#define KLT_WB_GAIN(c)          (0x210u + 4u * (c))
#define KLT_CMP_KNEE_A(k)       (0x220u + 8u * (k))
#define KLT_CMP_KNEE_B(k)       (0x224u + 8u * (k))
#define KLT_GRN_RATIO           0x300u
#define KLT_GRN_T1              0x304u
#define KLT_GRN_T2              0x308u
#define KLT_GRN_DE              0x30Cu
#define KLT_CD_RATIO            0x340u
#define KLT_CD_T1               0x344u
#define KLT_CD_T2               0x348u
#define KLT_CD_DE               0x34Cu
#define KLT_CCM(n)              (0x400u + 4u * (n))
#define KLT_OFFSET(c)           (0x424u + 4u * (c))
#define KLT_COLOR_CTRL          0x430u
#define KLT_COLOR_GAMMA         (1u << 0)
#define KLT_COLOR_FULL_RANGE    (1u << 1)
#define KLT_STATS_ZONE          0x500u
#define KLT_STATS_CLIP          0x504u
#define KLT_Y_BASE_LO           0x600u
#define KLT_Y_BASE_HI           0x604u
#define KLT_UV_BASE_LO          0x608u
#define KLT_UV_BASE_HI          0x60Cu
#define KLT_Y_STRIDE            0x610u
#define KLT_UV_STRIDE           0x614u
#define KLT_STATS_BASE_LO       0x618u
#define KLT_STATS_BASE_HI       0x61Cu
#define KLT_META_BASE_LO        0x620u
#define KLT_META_BASE_HI        0x624u
#define KLT_DMA_CTRL            0x628u
#define KLT_DMA_P010            (1u << 0)
#define KLT_DMA_STATS           (1u << 1)
#define KLT_DMA_ALTERNATE       (1u << 2)
#define KLT_RESP_LIMIT          0x62Cu
#define KLT_EXPECT_Y            0x630u
#define KLT_EXPECT_UV           0x634u
#define KLT_EXPECT_STATS        0x638u
#define KLT_Y_BASE2_LO          0x640u
#define KLT_Y_BASE2_HI          0x644u
#define KLT_UV_BASE2_LO         0x648u
#define KLT_UV_BASE2_HI         0x64Cu
#define KLT_WDG_CTRL            0x700u
#define KLT_WDG_OPEN            0x704u
#define KLT_WDG_CLOSE           0x708u
#define KLT_PROGRESS            0x70Cu
#define KLT_PAIR_MASK           0x710u
#define KLT_FAULT_IRQ_MASK      0x714u
#define KLT_LOCK                0x718u
#define KLT_HDR_CTRL            0x800u
#define KLT_HDR_EXPOSURES(n)    ((uint32_t)(n) & 0x3u)
#define KLT_HDR_SAT             0x804u
#define KLT_HDR_SAT_VALUE(first, second) (((uint32_t)(first) & 0xFFFu) | (((uint32_t)(second) & 0xFFFu) << 16))
#define KLT_HDR_RATIO1          0x808u
#define KLT_HDR_RATIO2          0x80Cu
#define KLT_HDR_RATIO_MASK      0x1FFFFu
#define KLT_HDR_BLEND(s)        (0x810u + 8u * (s))
#define KLT_HDR_BLEND_VALUE(low, high) (((uint32_t)(low) & 0xFFFu) | (((uint32_t)(high) & 0xFFFu) << 16))
#define KLT_HDR_SLOPE(s)        (0x814u + 8u * (s))
#define KLT_HDR_SLOPE_MASK      0x1FFFFu
#define KLT_HDR_BLACK(e)        (0x820u + 8u * (e))
#define KLT_HDR_BLACK_B(e)      (0x824u + 8u * (e))
#define KLT_HDR_BLACK_VALUE(first, second) (((uint32_t)(first) & 0xFFFu) | (((uint32_t)(second) & 0xFFFu) << 16))
#define KLT_TONE_CTRL           0x900u
#define KLT_TONE_CTRL_VALUE(strength, alpha) (((uint32_t)(strength) & 0x1FFu) | (((uint32_t)(alpha) & 0x1Fu) << 16))
#define KLT_TONE_STRENGTH_FULL  256u
#define KLT_TONE_ALPHA_FULL     16u
#define KLT_TONE_WEIGHT         0x904u
#define KLT_TONE_WEIGHT_VALUE(r, g, b) (((uint32_t)(r) & 0xFFu) | (((uint32_t)(g) & 0xFFu) << 8) | (((uint32_t)(b) & 0xFFu) << 16))
#define KLT_TONE_ZONE_X         0x908u
#define KLT_TONE_ZONE_X_VALUE(cols, width, step) (((uint32_t)(cols) & 0x3Fu) | (((uint32_t)(width) & 0xFFu) << 8) | (((uint32_t)(step) & 0xFFFFu) << 16))
#define KLT_TONE_ZONE_Y         0x90Cu
#define KLT_TONE_ZONE_Y_VALUE(rows, height, step) (((uint32_t)(rows) & 0x1Fu) | (((uint32_t)(height) & 0xFFu) << 8) | (((uint32_t)(step) & 0xFFFFu) << 16))
#define KLT_TONE_ZONES_X        32u
#define KLT_TONE_ZONES_Y        18u
#define KLT_TONE_STEP_LAST      0x910u
#define KLT_TONE_STEP_LAST_VALUE(x, y) (((uint32_t)(x) & 0xFFFFu) | (((uint32_t)(y) & 0xFFFFu) << 16))
#define KLT_TONE_LIMIT          0x914u
#define KLT_TONE_LIMIT_VALUE(boost, cut) (((uint32_t)(boost) & 0x7FFFu) | (((uint32_t)(cut) & 0x7FFFu) << 16))
#define KLT_TONE_RECIP(a)       (0x918u + 4u * (a))
#define KLT_TONE_RECIP_VALUE(mantissa, shift) (((uint32_t)(mantissa) & 0xFFFFu) | (((uint32_t)(shift) & 0x3Fu) << 16))
#define KLT_TONE_AREAS          4u
#define KLT_TONE_RANGE(n)       (0x928u + 4u * (n))
#define KLT_TONE_RANGE_WORDS    5u
#define KLT_TONE_RANGE_ENTRIES  17u
#define KLT_TONE_CURVE(j)       (0x93Cu + 4u * (j))
#define KLT_TONE_CURVE_NODES    33u
#define KLT_TONE_CURVE_MASK     0x7FFFFu
#define KLT_EXPECT_Y2           0x9C0u
#define KLT_EXPECT_UV2          0x9C4u
#define KLT_EXPECT_STATS2       0x9C8u
#define KLT_TNR_CTRL            0xA00u
#define KLT_TNR_ENABLE          (1u << 0)
#define KLT_TNR_CHROMA_ENABLE   (1u << 1)
#define KLT_TNR_SHIFT(s)        (((uint32_t)(s) & 0x7u) << 4)
#define KLT_TNR_LUMA(n)         (0xA04u + 4u * (n))
#define KLT_TNR_CHROMA(n)       (0xA28u + 4u * (n))
#define KLT_TNR_TABLE_WORDS     9u
#define KLT_TNR_ENTRIES         17u
#define KLT_TNR_WEIGHT_FULL     256u
#define KLT_TNR_TABLE_VALUE(even, odd) (((uint32_t)(even) & 0x1FFu) | (((uint32_t)(odd) & 0x1FFu) << 16))

/* Tables */
#define KLT_SHD_GRID(c, w)      (0x4000u + 4u * (576u * (c) + (w)))
#define KLT_SHD_GRID_WORDS      545u
#define KLT_GAMMA(w)            (0x8000u + 4u * (w))
#define KLT_GAMMA_WORDS         512u

/* Metadata record */
#define KLT_META_RECORD_BYTES   32u
#define KLT_META_SLOTS          16u
#define KLT_META_ABORTED        (1u << 0)
#define KLT_META_BUS_ERROR      (1u << 1)
#define KLT_META_MALFORMED      (1u << 2)
#define KLT_META_RECOVERY       (1u << 3)
#define KLT_META_STATS          (1u << 4)
#define KLT_META_TEST_FRAME     (1u << 5)
#define KLT_META_TEST_FAIL      (1u << 6)
#define KLT_META_GRID_VALID     (1u << 7)
#define KLT_META_GRID_FRAME(status) (((uint32_t)(status) >> 8) & 0xFFFFFFu)
/* Size word (0x18) */
#define KLT_META_EXPOSURES(size) (((uint32_t)(size) >> 28) & 0x3u)
#define KLT_META_REF_USED       (1u << 30)
#define KLT_META_REF_FAILED     (1u << 31)

struct klt_meta_record {
  uint32_t frame_count;
  uint32_t status;
  uint32_t crc_y;
  uint32_t crc_uv;
  uint32_t corrected;
  uint32_t faults;
  uint32_t size;
  uint32_t crc_stats;
};

#endif
