#include "bly_dec_int.h"

/* INITIAL STATES */
const uint8_t bly_dec_initial_state[BLY_DEC_CONTEXTS] = {
    8,                                          /* fallback flag */
    40,                                         /* QP delta nonzero */
    64, 64,                                     /* split 16 to 8, split 8 to 4 */
    40, 40, 40,                                 /* MIP flag */
    80,                                         /* MPM flag */
    40,                                         /* chroma mode */
    88, 80, 72,                                 /* luma cbf */
    56, 56,                                     /* chroma cbf */
    40, 64, 64, 64,                             /* MTS index */
    72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, /* last x prefix */
    72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, /* last y prefix */
    72, 100, 56, 88,                            /* coded group flag */
    40, 64, 88, 40, 64, 88, 40, 64, 88,         /* luma significance, d = 0 */
    40, 64, 88, 40, 64, 88, 40, 64, 88,         /* d = 1 */
    40, 64, 88, 40, 64, 88, 40, 64, 88,         /* d = 2 */
    40, 64, 88, 40, 64, 88,                     /* chroma significance, d = 0 */
    40, 64, 88, 40, 64, 88,                     /* d = 1 */
    40, 64, 88, 40, 64, 88,                     /* d = 2 */
    48, 60, 72, 84, 48, 60, 72, 84,             /* luma greater than 1 */
    48, 72, 48, 72,                             /* chroma greater than 1 */
    64, 64, 64, 64,                             /* luma parity */
    64, 64,                                     /* chroma parity */
    40, 52, 64, 76,                             /* luma greater than 3 */
    40, 64,                                     /* chroma greater than 3 */
};

/* BIN COST BOUND */
/* Sixteenths of a bit per LPS index, MPS first, as printed in the coder table. */
const uint8_t bly_dec_bound[64][2] = {
    {1, 138}, {1, 108}, {1, 94}, {1, 86}, {1, 80}, {2, 76}, {2, 71}, {2, 68},
    {2, 66},  {2, 63},  {3, 60}, {3, 58}, {3, 57}, {3, 55}, {4, 53}, {4, 52},
    {4, 50},  {4, 49},  {5, 47}, {5, 46}, {5, 45}, {5, 44}, {6, 43}, {6, 42},
    {6, 41},  {6, 40},  {7, 39}, {7, 38}, {7, 38}, {7, 37}, {8, 36}, {8, 35},
    {8, 35},  {9, 34},  {9, 33}, {9, 32}, {9, 32}, {10, 31}, {10, 30}, {10, 30},
    {11, 29}, {11, 29}, {11, 28}, {12, 28}, {12, 27}, {12, 27}, {13, 26}, {13, 26},
    {13, 25}, {14, 25}, {14, 24}, {14, 24}, {15, 23}, {15, 23}, {16, 22}, {16, 22},
    {16, 22}, {17, 21}, {17, 21}, {18, 21}, {18, 20}, {18, 20}, {19, 19}, {19, 19},
};

int bly_dec_rlps(int q, int quarter) { return ((2 * q + 1) * (288 + 64 * quarter) + 128) >> 8; }

/* BIT INPUT */
static unsigned next_bit(bly_dec_coder_t *coder) {
  size_t position = coder->position++;
  if (position >= coder->payload_bits) return 0;
  return (coder->payload[position >> 3] >> (7 - (position & 7))) & 1u;
}

void bly_dec_coder_start(bly_dec_coder_t *coder, const uint8_t *payload, size_t bytes) {
  coder->payload = payload;
  coder->payload_bits = bytes * 8;
  coder->position = 0;
  coder->range = 510;
  coder->value = 0;
  for (int i = 0; i < 9; i++) coder->value = (coder->value << 1) | next_bit(coder);
  for (int context = 0; context < BLY_DEC_CONTEXTS; context++)
    coder->state[context] = bly_dec_initial_state[context];
  bly_dec_ctu_begin(coder);
}

void bly_dec_ctu_begin(bly_dec_coder_t *coder) {
  for (int context = 0; context < BLY_DEC_CONTEXTS; context++)
    coder->count[context][0] = coder->count[context][1] = 0;
  coder->context_bins = 0;
  coder->bypass_bins = 0;
  coder->groups = 0;
  coder->group_context = 0;
  coder->group_bypass = 0;
  coder->bound_sum = 0;
}

long bly_dec_shift_count(const bly_dec_coder_t *coder) { return (long)coder->position - 9; }

/* BINS */
int bly_dec_context_bin(bly_dec_coder_t *coder, int context) {
  int state = coder->state[context];
  int mps = state >= 64;
  int q = state < 64 ? state : 127 - state;
  unsigned lps_range = (unsigned)bly_dec_rlps(q, (coder->range >> 6) & 3);
  int bin;

  coder->range -= lps_range;
  if (coder->value < coder->range) {
    bin = mps;
  } else {
    bin = !mps;
    coder->value -= coder->range;
    coder->range = lps_range;
  }
  while (coder->range < 256) {
    coder->range <<= 1;
    coder->value = (coder->value << 1) | next_bit(coder);
  }

  if (coder->count[context][bin] < BLY_DEC_COUNT_MAX) coder->count[context][bin]++;
  coder->context_bins++;
  coder->bound_sum += bly_dec_bound[q][bin != mps];
  if (coder->groups == 0 || coder->group_bypass > 0 || coder->group_context == 2) {
    coder->groups++;
    coder->group_context = 1;
    coder->group_bypass = 0;
  } else {
    coder->group_context++;
  }
  return bin;
}

int bly_dec_bypass_bin(bly_dec_coder_t *coder) {
  int bin = 0;
  coder->value = (coder->value << 1) | next_bit(coder);
  if (coder->value >= coder->range) {
    bin = 1;
    coder->value -= coder->range;
  }

  coder->bypass_bins++;
  if (coder->groups == 0 || coder->group_bypass == 8) {
    coder->groups++;
    coder->group_context = 0;
    coder->group_bypass = 1;
  } else {
    coder->group_bypass++;
  }
  return bin;
}

unsigned bly_dec_bypass_bits(bly_dec_coder_t *coder, int bins) {
  unsigned value = 0;
  for (int i = 0; i < bins; i++) value = (value << 1) | (unsigned)bly_dec_bypass_bin(coder);
  return value;
}

/* ADAPTATION */
int bly_dec_update_state(int state, int zeros, int ones) {
  int total = zeros + ones;
  if (total == 0) return state;
  int length = 0;
  while ((total >> length) != 0) length++;
  int64_t delta = 128 * (int64_t)ones - (int64_t)total * state;
  int64_t step = bly_dec_shift(delta + ((int64_t)1 << length), length + 1);
  return bly_dec_clip(0, 127, state + (int)step);
}
