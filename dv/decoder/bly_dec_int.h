#ifndef BLY_DEC_INT_H
#define BLY_DEC_INT_H

#include <stddef.h>
#include <stdint.h>

#include "bly_decoder.h"

#define BLY_DEC_CONTEXTS 117
#define BLY_DEC_BIN_LIMIT 768
#define BLY_DEC_C_MAX 440
#define BLY_DEC_CTU_OVERHEAD 8
#define BLY_DEC_T_BITS 8
#define BLY_DEC_COUNT_MAX 1023
#define BLY_DEC_LEVEL_MAX 32767
#define BLY_DEC_FALLBACK_STATE 8

/* CONTEXT BASES */
enum {
  CTX_FALLBACK = 0,
  CTX_QP_DELTA = 1,
  CTX_SPLIT16 = 2,
  CTX_SPLIT8 = 3,
  CTX_MIP = 4,
  CTX_MPM = 7,
  CTX_CHROMA_MODE = 8,
  CTX_LUMA_CBF = 9,
  CTX_CHROMA_CBF = 12,
  CTX_MTS = 14,
  CTX_LAST_X = 18,
  CTX_LAST_Y = 31,
  CTX_GROUP = 44,
  CTX_SIG_LUMA = 48,
  CTX_SIG_CHROMA = 75,
  CTX_GT1_LUMA = 93,
  CTX_GT1_CHROMA = 101,
  CTX_PAR_LUMA = 105,
  CTX_PAR_CHROMA = 109,
  CTX_GT3_LUMA = 111,
  CTX_GT3_CHROMA = 115
};

/* PREDICTION MODES */
enum { MODE_PLANAR = 0, MODE_DC = 1, MODE_HOR = 10, MODE_VER = 26 };

/* ARITHMETIC DECODER */
typedef struct {
  const uint8_t *payload;
  size_t payload_bits;
  size_t position; /* bits read so far */
  unsigned range;
  unsigned value;
  uint8_t state[BLY_DEC_CONTEXTS]; /* frozen for the current CTU */

  uint16_t count[BLY_DEC_CONTEXTS][2];
  int context_bins;
  int bypass_bins;
  int groups;
  int group_context; /* context-coded bins in the open group */
  int group_bypass;  /* bypass bins in the open group */
  int bound_sum;     /* sixteenths of a bit */
} bly_dec_coder_t;

extern const uint8_t bly_dec_initial_state[BLY_DEC_CONTEXTS];
extern const uint8_t bly_dec_bound[64][2];

int bly_dec_rlps(int q, int quarter);
void bly_dec_coder_start(bly_dec_coder_t *coder, const uint8_t *payload, size_t bytes);
void bly_dec_ctu_begin(bly_dec_coder_t *coder);
int bly_dec_context_bin(bly_dec_coder_t *coder, int context);
int bly_dec_bypass_bin(bly_dec_coder_t *coder);
unsigned bly_dec_bypass_bits(bly_dec_coder_t *coder, int bins);
long bly_dec_shift_count(const bly_dec_coder_t *coder);
int bly_dec_update_state(int state, int zeros, int ones);

/* PARSED CTU */
typedef struct {
  int size;
  int cbf;
  int mts;
  int32_t level[256];       /* level[y * size + x], x the horizontal frequency */
  uint8_t quantizer[256];   /* dependent quantizer state at each position */
} bly_dec_tu_t;

typedef struct {
  int x;
  int y;
  int size;
  int mip;
  int transpose;
  int matrix;
  int mode; /* 0..34, planar for a MIP CU */
  bly_dec_tu_t tu;
} bly_dec_cu_t;

typedef struct {
  int fallback;
  int qp;
  int cu_count;
  bly_dec_cu_t cu[16];
  int chroma_mode;
  bly_dec_tu_t chroma[2];
  int offset[6];
} bly_dec_ctu_t;

typedef struct {
  bly_dec_coder_t coder;
  int bit_depth;
  int chroma_420;
  int mip_en;
  int mts_en;
  int dq_en;
  int qp_max;
  int qp_pred;
  int left_modes[4]; /* modes of the right column of the previous CTU, one per 4x4 row */
  int mode_map[4][4];
  int bypass_mode;   /* coefficients of this CTU are coded in bypass mode from here on */
  int reserve_rest;  /* Rtu of the TUs not yet started */
  int error;
} bly_dec_parser_t;

void bly_dec_parser_slice_start(bly_dec_parser_t *parser);
void bly_dec_parse_ctu(bly_dec_parser_t *parser, int k, bly_dec_ctu_t *ctu);

/* RECONSTRUCTION */
typedef struct {
  uint16_t *plane[3];
  int stride[3];
  int bit_depth;
  int chroma_420;
  int inter_row_en;
  int mts_en;
  int dq_en;
  int ctus;
  int row;
  const uint8_t *mip_table;
} bly_dec_picture_t;

int bly_dec_recon_ctu(const bly_dec_picture_t *picture, int k, const bly_dec_ctu_t *ctu);

/* KERNELS AND SCANS */
enum { KERNEL_DCT2 = 0, KERNEL_DST7 = 1, KERNEL_DCT8 = 2 };

void bly_dec_tables_init(void);
const int16_t *bly_dec_kernel(int type, int size); /* size x size, row k is basis function k */
void bly_dec_mts_pair(int index, int *horizontal, int *vertical);
const uint8_t (*bly_dec_scan(int size))[2];     /* (x, y) per scan index */
int bly_dec_scan_index(int size, int x, int y);

static inline int bly_dec_clip(int low, int high, int value) {
  return value < low ? low : value > high ? high : value;
}

/* Right shift rounding towards minus infinity, whatever the compiler does with negatives. */
static inline int64_t bly_dec_shift(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + ((int64_t)1 << bits) - 1) >> bits);
}

#endif
