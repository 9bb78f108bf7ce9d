#ifndef BLY_MODEL_INT_H
#define BLY_MODEL_INT_H

#include <stdint.h>

#include "bly_model.h"

/* FORMAT CONSTANTS */
#define CTU_SIZE 16
#define CHROMA_SIZE 8
#define NUM_CONTEXTS 117
#define CONTEXT_BIN_LIMIT 768
#define COUNT_MAX 1023
#define C_MAX 440
#define CTU_CODER_OVERHEAD 8
#define T_BITS 8
#define QP_PRED_START 32
#define SLOT_HEADER_BYTES 32
#define HEADER_VERSION 1
#define SYNC_WORD 0x53594C42u
#define FALLBACK_FLAG_STATE 8
#define EMPTY_COST 0xFFFFFFFFu
#define MAX_BINS 32768

/* CONTEXT BASES */
enum {
  CTX_FALLBACK = 0,
  CTX_QP_DELTA = 1,
  CTX_SPLIT16 = 2,
  CTX_SPLIT8 = 3,
  CTX_MIP = 4,
  CTX_MPM = 7,
  CTX_CHROMA_MODE = 8,
  CTX_CBF_LUMA = 9,
  CTX_CBF_CHROMA = 12,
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

/* MODES */
#define MODE_PLANAR 0
#define MODE_DC 1
#define MODE_HOR 10
#define MODE_VER 26
#define MODE_MIP 128
#define MODE_TRANSPOSE 64
#define CHROMA_PLANAR 0
#define CHROMA_DC 1
#define CHROMA_HOR 2
#define CHROMA_VER 3
#define CHROMA_DM 4

typedef struct {
  uint8_t state[NUM_CONTEXTS];
} bly_states_t;

typedef struct {
  uint16_t n0[NUM_CONTEXTS];
  uint16_t n1[NUM_CONTEXTS];
} bly_counts_t;

typedef struct {
  int16_t context; /* -1 for a bypass bin */
  uint8_t value;
} bly_bin_t;

typedef struct {
  bly_bin_t bin[MAX_BINS];
  int count;
  int context_bins;
  int bypass_bins;
  int overflow;
} bly_bins_t;

/* Arithmetic encoder with an unbounded low held as a bit string */
typedef struct {
  uint8_t *bits; /* leading bits of low, one per byte */
  long capacity;
  long t;
  uint32_t low_window; /* low mod 2^9, plus a pending carry in bit 9 */
  uint32_t range;
  int overflow;
} bly_coder_t;

/* Frame as the model sees it */
typedef struct {
  int width;
  int height;
  int columns; /* W */
  int rows;
  int padded_width;
  int padded_height;
  int bit_depth;
  int depth_code;
  int chroma_420;
  int bpp16;
  long budget; /* B */
  int slot_beats;
  int base_qp;
  int qp_max;
  int mip_en;
  int mts_en;
  int dq_en;
  int inter_row_en;
  unsigned tools;
  const uint8_t *mip_table;
  uint16_t *original[3];
  uint16_t *recon[3];
} bly_frame_t;

/* Decision record of one CTU */
typedef struct {
  int split16;
  int split8[4];
  uint8_t luma_mode[16];
  uint8_t mts_index[16];
  int chroma_mode;
} bly_decision_t;

/* Levels and fallback offsets of one CTU */
typedef struct {
  int32_t luma[CTU_SIZE * CTU_SIZE];
  int32_t cb[CHROMA_SIZE * CHROMA_SIZE];
  int32_t cr[CHROMA_SIZE * CHROMA_SIZE];
  int fallback_offset[6];
} bly_levels_t;

/* Neighbourhood of a CTU for prediction */
typedef struct {
  const bly_frame_t *frame;
  int row;
  int column;
  int above_available;
  int left_available;
  int qp;
  int first_in_slice;
} bly_ctu_pos_t;

/* Mode of every 4x4 unit for the MPM list, MIP already shown as planar */
typedef struct {
  uint8_t mode[4][4]; /* [y][x] */
  int valid;
} bly_mode_map_t;

/* CODER */
void bly_rlps_init(void);
int bly_rlps(int q, int quarter);
int bly_bound(int q, int lps);
void bly_states_init(bly_states_t *states);
void bly_states_update(bly_states_t *states, const bly_counts_t *counts);
void bly_counts_add(bly_counts_t *counts, const bly_bins_t *bins);
int bly_bin_cost(const bly_states_t *states, int context, int value);

void bly_coder_init(bly_coder_t *coder, long capacity_bits);
void bly_coder_free(bly_coder_t *coder);
void bly_coder_bin(bly_coder_t *coder, int state, int value);
void bly_coder_bypass(bly_coder_t *coder, int value);
void bly_coder_code(bly_coder_t *coder, const bly_states_t *states, const bly_bins_t *bins);
long bly_coder_finish(bly_coder_t *coder, uint8_t *payload, long max_bytes);

void bly_bins_reset(bly_bins_t *bins);
void bly_bins_put(bly_bins_t *bins, int context, int value);
void bly_bins_bypass(bly_bins_t *bins, uint32_t value, int length);
int bly_bins_groups(const bly_bins_t *bins);
uint32_t bly_bins_bound(const bly_bins_t *bins, const bly_states_t *states);

/* SYNTAX */
typedef struct {
  int qp_pred;
  const bly_mode_map_t *left_map; /* map of the CTU to the left, NULL in the first column */
} bly_syntax_in_t;

int bly_syntax_ctu(const bly_frame_t *frame, const bly_decision_t *decision,
                   const bly_levels_t *levels, int qp, const bly_syntax_in_t *in,
                   bly_bins_t *bins, int *bypass_switch);
void bly_syntax_fallback(const bly_frame_t *frame, const bly_levels_t *levels, bly_bins_t *bins);
int bly_fallback_cost(const bly_frame_t *frame);
void bly_mode_map_build(const bly_decision_t *decision, bly_mode_map_t *map);
void bly_mpm_list(int left, int above, int list[3]);
void bly_scan_order(int size, int scan[256][2]);
int bly_position_class(int luma, int x, int y);
int bly_rice_r2(int sum);
int bly_rice_r3(int sum);
int bly_remainder_bins(int value, int rice);

/* CU LAYOUT */
typedef struct {
  int x;
  int y;
  int size;
  int index; /* z-order index of the first 4x4 block */
} bly_cu_t;

int bly_cu_list(const bly_decision_t *decision, bly_cu_t cus[16]);
void bly_block_position(int block, int *x, int *y, int *size);

/* PREDICTION */
void bly_predict(const bly_ctu_pos_t *pos, int component, int source_recon, const uint16_t *inside,
                 int inside_stride, int x0, int y0, int size, int mode, int16_t *prediction);
int bly_dc_value(const bly_ctu_pos_t *pos, int component, int size);

/* TRANSFORM AND QUANTIZATION */
void bly_forward(int size, int pair, const int32_t *residual, int32_t *coefficients,
                 int bit_depth);
void bly_inverse(int size, int pair, const int32_t *coefficients, int32_t *residual,
                 int bit_depth);
void bly_quant_scalar(int size, int qp, int bit_depth, const int32_t *coefficients,
                      int32_t *levels);
void bly_dequant(int size, int qp, int bit_depth, int dq, const int32_t *levels,
                 int32_t *coefficients);
int bly_dq_whole_steps(int64_t magnitude, int qp, int bit_depth, int size);
int64_t bly_dq_magnitude(int level, int state, int qp, int bit_depth, int size);
int bly_chroma_qp(int qp, int bit_depth);
int64_t bly_lambda(int qp, int bit_depth);
int bly_lambda_frac_bits(void);

/* ENCODER */
typedef struct {
  uint8_t mode[21][3];
  uint32_t cost[21][3];
  int chroma_mode[3];
  uint32_t complexity;
} bly_candidates_t;

uint32_t bly_complexity(const bly_ctu_pos_t *pos);
void bly_search(const bly_ctu_pos_t *pos, bly_candidates_t *candidates);
int64_t bly_decide(const bly_ctu_pos_t *pos, const bly_candidates_t *candidates,
                   const bly_states_t *snapshot, bly_decision_t *decision, int64_t *sample_cost);
int64_t bly_decide_exhaustive(const bly_ctu_pos_t *pos, const bly_states_t *snapshot,
                              bly_decision_t *decision, int64_t *sample_cost);
void bly_reconstruct(const bly_ctu_pos_t *pos, const bly_decision_t *decision,
                     const bly_states_t *snapshot, bly_levels_t *levels, uint16_t *luma,
                     uint16_t *cb, uint16_t *cr);
void bly_fallback(const bly_ctu_pos_t *pos, bly_levels_t *levels, uint16_t *luma, uint16_t *cb,
                  uint16_t *cr);
int bly_fallback_step(int bit_depth);

#endif
