#ifndef BLY_VENC_REGS_H
#define BLY_VENC_REGS_H

#include <stdint.h>

/* Byte offsets from the block's APB base */
#define BLY_ID                 0x000u
#define BLY_CTRL               0x004u
#define BLY_STATUS             0x008u
#define BLY_FRAME_NUMBER       0x00Cu
#define BLY_CFG_SIZE           0x010u
#define BLY_CFG_FORMAT         0x014u
#define BLY_CFG_RATE           0x018u
#define BLY_CFG_OFFSET         0x01Cu
#define BLY_IRQ_STATUS         0x020u
#define BLY_IRQ_ENABLE         0x024u
#define BLY_LAST_SLICE         0x028u
#define BLY_CNT(event)         (0x040u + 4u * (uint32_t)(event))
#define BLY_CNT_PAYLOAD_BYTES  0x07Cu
#define BLY_CNT_BUDGET_BYTES   0x080u
#define BLY_MIP_TABLE          0x1000u
#define BLY_MIP_TABLE_WORDS    1280u

/* Access type of each register */
#define BLY_ACCESS_RO          0u
#define BLY_ACCESS_RW          1u
#define BLY_ACCESS_W1C         2u
#define BLY_ACCESS_RC          3u  /* cleared by a write with any strobe set */
#define BLY_ACCESS_WO          4u

#define BLY_ID_ACCESS                 BLY_ACCESS_RO
#define BLY_CTRL_ACCESS               BLY_ACCESS_RW
#define BLY_STATUS_ACCESS             BLY_ACCESS_RO
#define BLY_FRAME_NUMBER_ACCESS       BLY_ACCESS_RO
#define BLY_CFG_SIZE_ACCESS           BLY_ACCESS_RW
#define BLY_CFG_FORMAT_ACCESS         BLY_ACCESS_RW
#define BLY_CFG_RATE_ACCESS           BLY_ACCESS_RW
#define BLY_CFG_OFFSET_ACCESS         BLY_ACCESS_RW
#define BLY_IRQ_STATUS_ACCESS         BLY_ACCESS_W1C
#define BLY_IRQ_ENABLE_ACCESS         BLY_ACCESS_RW
#define BLY_LAST_SLICE_ACCESS         BLY_ACCESS_RO
#define BLY_CNT_ACCESS                BLY_ACCESS_RC
#define BLY_CNT_PAYLOAD_BYTES_ACCESS  BLY_ACCESS_RC
#define BLY_CNT_BUDGET_BYTES_ACCESS   BLY_ACCESS_RC
#define BLY_MIP_TABLE_ACCESS          BLY_ACCESS_WO

#define BLY_ID_VALUE           0x424C5901u

/* Reset values of the shadow registers, a legal configuration */
#define BLY_CFG_SIZE_RESET     0x02D00500u
#define BLY_CFG_FORMAT_RESET   0x00000810u
#define BLY_CFG_RATE_RESET     0x00002020u
#define BLY_CFG_OFFSET_RESET   0x00009340u

/* CTRL */
#define BLY_CTRL_ENABLE        (1u << 0)
#define BLY_CTRL_COMMIT        (1u << 1)

/* STATUS */
#define BLY_STATUS_BUSY           (1u << 0)
#define BLY_STATUS_COMMIT_PENDING (1u << 1)
#define BLY_STATUS_CTX0_USED      (1u << 2)
#define BLY_STATUS_CTX1_USED      (1u << 3)
#define BLY_STATUS_CORE_RESET     (1u << 4)
#define BLY_STATUS_SHADOW_VALID   (1u << 5)

/* CFG_SIZE */
#define BLY_CFG_SIZE_WIDTH_SHIFT   0
#define BLY_CFG_SIZE_WIDTH_MASK    0x00000FFFu
#define BLY_CFG_SIZE_HEIGHT_SHIFT  16
#define BLY_CFG_SIZE_HEIGHT_MASK   0x0FFF0000u
#define BLY_CFG_SIZE_VALUE(width, height) \
  ((((uint32_t)(width)) & 0xFFFu) | ((((uint32_t)(height)) & 0xFFFu) << 16))

/* CFG_FORMAT */
#define BLY_CFG_FORMAT_DEPTH_SHIFT  0
#define BLY_CFG_FORMAT_DEPTH_MASK   0x00000003u
#define BLY_DEPTH_8                 0u
#define BLY_DEPTH_10                1u
#define BLY_DEPTH_12                2u
#define BLY_CFG_FORMAT_CHROMA_420   (1u << 4)
#define BLY_CFG_FORMAT_MIP_EN       (1u << 8)
#define BLY_CFG_FORMAT_MTS_EN       (1u << 9)
#define BLY_CFG_FORMAT_DQ_EN        (1u << 10)
#define BLY_CFG_FORMAT_INTER_ROW_EN (1u << 11)

/* CFG_RATE */
#define BLY_CFG_RATE_BPP16_SHIFT    0
#define BLY_CFG_RATE_BPP16_MASK     0x0000003Fu
#define BLY_CFG_RATE_BASE_QP_SHIFT  8
#define BLY_CFG_RATE_BASE_QP_MASK   0x00007F00u
#define BLY_CFG_RATE_VALUE(bpp16, base_qp) \
  ((((uint32_t)(bpp16)) & 0x3Fu) | ((((uint32_t)(base_qp)) & 0x7Fu) << 8))

/* CFG_OFFSET */
#define BLY_CFG_OFFSET_MASK         0x000FFFFFu

/* LAST_SLICE */
#define BLY_LAST_SLICE_BYTES_MASK   0x0000FFFFu
#define BLY_LAST_SLICE_ROW_SHIFT    16
#define BLY_LAST_SLICE_ROW_MASK     0x00FF0000u

/* Events: IRQ_STATUS and IRQ_ENABLE bit, and counter index */
enum bly_event {
  BLY_EV_LINE_SHORT = 0,
  BLY_EV_LINE_LONG = 1,
  BLY_EV_NO_SOF_LINE = 2,
  BLY_EV_FRAME_SHORT = 3,
  BLY_EV_EXTRA_LINE = 4,
  BLY_EV_ROW_LATE = 5,
  BLY_EV_OVERRUN = 6,
  BLY_EV_CONFIG_ERROR = 7,
  BLY_EV_FRAME_DROP = 8,
  BLY_EV_FALLBACK = 9,
  BLY_EV_SLICE_SENT = 10,
  BLY_EV_SLICE_CUT = 11,
  BLY_EV_SLICE_DROP = 12,
  BLY_EV_LAST_BEAT_STALL = 13,
  BLY_EV_FRAME_DONE = 14,
  BLY_EV_COUNT = 15
};

#define BLY_IRQ_BIT(event)  (1u << (uint32_t)(event))
#define BLY_IRQ_ALL         ((1u << BLY_EV_COUNT) - 1u)

/* Slot arithmetic, in clock cycles at 480 MHz */
#define BLY_SLOT_CYCLES   448u
#define BLY_R_MIN         5u
#define BLY_T_FLUSH       64u
#define BLY_HEADER_BEATS  4u

static inline uint32_t bly_ctu_columns(uint32_t width) { return (width + 15u) / 16u; }

static inline uint32_t bly_row_period(uint32_t width) {
  uint32_t columns = bly_ctu_columns(width);
  return (columns > BLY_R_MIN ? columns : BLY_R_MIN) * BLY_SLOT_CYCLES;
}

static inline uint32_t bly_slot_beats(uint32_t width, uint32_t bpp16) {
  return BLY_HEADER_BEATS + (bpp16 * bly_ctu_columns(width) + 3u) / 4u;
}

static inline uint32_t bly_offset_min(uint32_t width) {
  return (bly_ctu_columns(width) + 4u) * BLY_SLOT_CYCLES + BLY_T_FLUSH;
}

static inline uint32_t bly_offset_max(uint32_t width, uint32_t bpp16) {
  const uint32_t ready_delay = 16u; /* D_READY */
  return 2u * bly_row_period(width) - bly_slot_beats(width, bpp16) - ready_delay;
}

#endif
