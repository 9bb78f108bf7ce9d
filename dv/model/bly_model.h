#ifndef BLY_MODEL_H
#define BLY_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ENCODER TOOLS */
#define BLY_MODEL_TOOL_SEARCH 0x1u /* planar, angular and chroma modes in search */
#define BLY_MODEL_TOOL_MIP 0x2u
#define BLY_MODEL_TOOL_MTS 0x4u
#define BLY_MODEL_TOOL_DQ 0x8u
#define BLY_MODEL_TOOLS_ALL 0xFu
#define BLY_MODEL_TOOLS_FIRST_RELEASE BLY_MODEL_TOOL_DQ

/* Decide prices only the first luma candidate of each block and takes the first chroma candidate */
#define BLY_MODEL_LIMIT_FIRST_CANDIDATE 0x10u
#define BLY_MODEL_TOOLS_SECOND_RELEASE \
  (BLY_MODEL_TOOL_SEARCH | BLY_MODEL_TOOL_DQ | BLY_MODEL_LIMIT_FIRST_CANDIDATE)
#define BLY_MODEL_TOOLS_THIRD_RELEASE (BLY_MODEL_TOOLS_SECOND_RELEASE | BLY_MODEL_TOOL_MIP)

/* RESULT CODES */
#define BLY_MODEL_ERR_CONFIG -1
#define BLY_MODEL_ERR_TOOL -2
#define BLY_MODEL_ERR_MEMORY -3
#define BLY_MODEL_ERR_OVERRUN -4

#define BLY_MODEL_MIP_TABLE_BYTES 5120
#define BLY_MODEL_CONTEXTS 117

typedef struct {
  int width;       /* pixels, 64..3840 and even */
  int height;      /* pixels, 16..2160 and even */
  int bit_depth;   /* 8, 10 or 12 */
  int chroma_420;  /* 0 selects 4:0:0 */
  int bpp16;
  int base_qp;     /* QP' including the bit-depth offset */
  int slot_offset; /* cycles, range-checked only */
  int mip_en;
  int mts_en;
  int dq_en;
  int inter_row_en;
  uint32_t frame_number;
  uint64_t capture_time;

  /* Zero in the fields below selects the first-release tool set and the defaults */
  unsigned tools;            /* BLY_MODEL_TOOL_* that the encoder may use */
  int tools_valid;           /* tools is taken as given only when set */
  int max_width;             /* 3840 when zero */
  const uint8_t *mip_table;  /* BLY_MODEL_MIP_TABLE_BYTES, all zero when NULL */
  const uint8_t *row_late;   /* late flag of each row, all clear when NULL */
  int exhaustive_reference;  /* also price the exhaustive decision of every CTU */
  const struct bly_model_ctu *forced; /* decision of every CTU in place of decide's, or NULL */
} bly_model_cfg_t;

/* Decision and coding record of one CTU */
typedef struct bly_model_ctu {
  int row;
  int column;
  int qp;
  int fallback;
  int split16;
  int split8[4];
  uint8_t luma_mode[16]; /* at the z-order index of the first 4x4 block of each CU */
  uint8_t mts_index[16];
  int chroma_mode;       /* planar 0, DC 1, horizontal 2, vertical 3, DM 4 */
  int fallback_offset[6];
  uint32_t complexity;
  uint32_t bits;         /* t(k) - t(k - 1) */
  uint32_t bound;        /* U(k) as committed */
  uint32_t normal_bound; /* U(k) of the normal coding */
  int context_bins;      /* of the normal coding */
  int bypass_bins;
  int coder_cycles;      /* C of the normal coding */
  int bypass_switch;     /* the normal coding switched to bypass mode */
  int64_t rd_cost;       /* J of the decision, luma partition plus chroma */
  int64_t rd_cost_exhaustive; /* J of the exhaustive decision, when asked for */
  int64_t rd_sample_cost;     /* the decision priced by the squared error of its reconstruction */
  int64_t rd_sample_cost_exhaustive; /* likewise for the exhaustive decision */
  uint8_t snapshot[BLY_MODEL_CONTEXTS]; /* states S(k - 1) that decide and reconstruct used */
  uint16_t coded_luma;   /* bit b: the luma CU at z-order block b has a nonzero level */
} bly_model_ctu_t;

typedef struct {
  bly_model_ctu_t *ctus;   /* rows x W records, or NULL */
  uint16_t *recon[3];      /* padded planes, stride W_pad or W_pad / 2, or NULL */
  uint32_t *payload_bytes; /* L of every row, or NULL */
} bly_model_trace_t;

/* Encodes one frame. slices_out receives max_rows slots of SLOT_BEATS x 8 bytes back to back,
   and slice_bytes[row] the length of each slot. Returns the number of rows coded or a
   BLY_MODEL_ERR_* code. Chroma planes are width / 2 by height / 2. */
int bly_model_encode_frame(const bly_model_cfg_t *cfg, const uint16_t *luma, const uint16_t *cb,
                           const uint16_t *cr, uint8_t *slices_out, size_t *slice_bytes,
                           int max_rows);

int bly_model_encode_frame_trace(const bly_model_cfg_t *cfg, const uint16_t *luma,
                                 const uint16_t *cb, const uint16_t *cr, uint8_t *slices_out,
                                 size_t *slice_bytes, int max_rows, bly_model_trace_t *trace);

/* Slot length in bytes for a configuration, or a negative code */
long bly_model_slot_bytes(const bly_model_cfg_t *cfg);

int bly_model_config_check(const bly_model_cfg_t *cfg);

/* Viterbi levels of one TU with dependent quantization, as decide and reconstruct choose them.
   states holds the 117 context states of the rate tables, coefficients and levels are in raster
   order of the TU. */
int bly_model_trellis(int size, int luma, int qp, int bit_depth, const uint8_t *states,
                      const int32_t *coefficients, int32_t *levels);

/* One CTU rebuilt under a given decision record, with no search or decision of its own */
typedef struct {
  int bit_depth;
  int chroma_420;
  int mts_en;
  int dq_en;
  const uint8_t *mip_table; /* BLY_MODEL_MIP_TABLE_BYTES, all zero when NULL */
  int qp;                   /* QP' of the CTU */
  int above_available;
  int left_available;
  int last_column;          /* the above-right samples lie outside the picture */

  int split16;
  int split8;               /* bit q splits quadrant q into 4x4 CUs */
  uint8_t luma_mode[16];    /* codes as in bly_model_ctu_t */
  uint8_t mts_index[16];
  int chroma_mode;
  uint8_t snapshot[BLY_MODEL_CONTEXTS];

  uint16_t original_luma[256];
  uint16_t original_cb[64];
  uint16_t original_cr[64];
  uint16_t above_luma[48];  /* row above: CTU to the left, own CTU, CTU to the right */
  uint16_t above_cb[24];
  uint16_t above_cr[24];
  uint16_t left_luma[16];   /* reconstructed column to the left */
  uint16_t left_cb[8];
  uint16_t left_cr[8];
} bly_model_recon_in_t;

typedef struct {
  int32_t levels_luma[256]; /* raster order of the CTU */
  int32_t levels_cb[64];
  int32_t levels_cr[64];
  uint16_t luma[256];
  uint16_t cb[64];
  uint16_t cr[64];
  int fallback_offset[6];
  uint16_t fallback_luma[256];
  uint16_t fallback_cb[64];
  uint16_t fallback_cr[64];
} bly_model_recon_out_t;

/* Returns 0, or BLY_MODEL_ERR_CONFIG for a record that the format does not allow */
int bly_model_reconstruct_ctu(const bly_model_recon_in_t *in, bly_model_recon_out_t *out);

#ifdef __cplusplus
}
#endif

#endif
