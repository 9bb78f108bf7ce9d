#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* PROBABILITY TABLES */
static int rlps_table[64][4];
static int rlps_ready;

/* Cost bounds in sixteenths of a bit, MPS then LPS, as listed in the coder table */
static const uint8_t bound_table[64][2] = {
    {1, 138},  {1, 108}, {1, 94},  {1, 86},  {1, 80},  {2, 76},  {2, 71},  {2, 68},  {2, 66},
    {2, 63},   {3, 60},  {3, 58},  {3, 57},  {3, 55},  {4, 53},  {4, 52},  {4, 50},  {4, 49},
    {5, 47},   {5, 46},  {5, 45},  {5, 44},  {6, 43},  {6, 42},  {6, 41},  {6, 40},  {7, 39},
    {7, 38},   {7, 38},  {7, 37},  {8, 36},  {8, 35},  {8, 35},  {9, 34},  {9, 33},  {9, 32},
    {9, 32},   {10, 31}, {10, 30}, {10, 30}, {11, 29}, {11, 29}, {11, 28}, {12, 28}, {12, 27},
    {12, 27},  {13, 26}, {13, 26}, {13, 25}, {14, 25}, {14, 24}, {14, 24}, {15, 23}, {15, 23},
    {16, 22},  {16, 22}, {16, 22}, {17, 21}, {17, 21}, {18, 21}, {18, 20}, {18, 20}, {19, 19},
    {19, 19}};

static const uint8_t initial_state[NUM_CONTEXTS] = {
    /* fallback, QP delta, splits, MIP, MPM, chroma mode */
    8, 40, 64, 64, 40, 40, 40, 80, 40,
    /* luma cbf, chroma cbf, MTS */
    88, 80, 72, 56, 56, 40, 64, 64, 64,
    /* last x and last y prefixes */
    72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72,
    72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72,
    /* coded group flags */
    72, 100, 56, 88,
    /* luma significance */
    40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88,
    40, 64, 88,
    /* chroma significance */
    40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88,
    /* greater than 1 */
    48, 60, 72, 84, 48, 60, 72, 84, 48, 72, 48, 72,
    /* parity */
    64, 64, 64, 64, 64, 64,
    /* greater than 3 */
    40, 52, 64, 76, 40, 64};

void bly_rlps_init(void) {
  if (rlps_ready) return;
  for (int q = 0; q < 64; q++)
    for (int j = 0; j < 4; j++) rlps_table[q][j] = ((2 * q + 1) * (288 + 64 * j) + 128) >> 8;
  rlps_ready = 1;
}

int bly_rlps(int q, int quarter) {
  bly_rlps_init();
  return rlps_table[q][quarter];
}

int bly_bound(int q, int lps) { return bound_table[q][lps ? 1 : 0]; }

static int state_mps(int state) { return state >= 64; }

static int state_q(int state) { return state < 127 - state ? state : 127 - state; }

int bly_bin_cost(const bly_states_t *states, int context, int value) {
  int state = states->state[context];
  return bly_bound(state_q(state), value != state_mps(state));
}

/* STATES AND ADAPTATION */
void bly_states_init(bly_states_t *states) {
  memcpy(states->state, initial_state, sizeof(initial_state));
}

static int bit_length(int value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

static int shift_floor(long value, int shift) {
  return (int)(value >= 0 ? value >> shift : -((-value + (1L << shift) - 1) >> shift));
}

void bly_states_update(bly_states_t *states, const bly_counts_t *counts) {
  for (int context = 1; context < NUM_CONTEXTS; context++) {
    int n = counts->n0[context] + counts->n1[context];
    if (n == 0) continue;
    int length = bit_length(n);
    long delta = 128L * counts->n1[context] - (long)n * states->state[context];
    int next = states->state[context] + shift_floor(delta + (1L << length), length + 1);
    states->state[context] = (uint8_t)(next < 0 ? 0 : next > 127 ? 127 : next);
  }
}

void bly_counts_add(bly_counts_t *counts, const bly_bins_t *bins) {
  for (int i = 0; i < bins->count; i++) {
    int context = bins->bin[i].context;
    if (context < 0) continue;
    uint16_t *count = bins->bin[i].value ? &counts->n1[context] : &counts->n0[context];
    if (*count < COUNT_MAX) (*count)++;
  }
}

/* BIN LISTS */
void bly_bins_reset(bly_bins_t *bins) {
  bins->count = 0;
  bins->context_bins = 0;
  bins->bypass_bins = 0;
  bins->overflow = 0;
}

void bly_bins_put(bly_bins_t *bins, int context, int value) {
  if (bins->count == MAX_BINS) {
    bins->overflow = 1;
    return;
  }
  bins->bin[bins->count].context = (int16_t)context;
  bins->bin[bins->count].value = (uint8_t)(value != 0);
  bins->count++;
  if (context < 0)
    bins->bypass_bins++;
  else
    bins->context_bins++;
}

void bly_bins_bypass(bly_bins_t *bins, uint32_t value, int length) {
  for (int i = length - 1; i >= 0; i--) bly_bins_put(bins, -1, (value >> i) & 1);
}

int bly_bins_groups(const bly_bins_t *bins) {
  int groups = 0;
  int context_in_group = 0;
  int bypass_in_group = 0;
  int open = 0;
  for (int i = 0; i < bins->count; i++) {
    if (bins->bin[i].context >= 0) {
      if (!open || context_in_group == 2 || bypass_in_group > 0) {
        groups++;
        context_in_group = 0;
        bypass_in_group = 0;
        open = 1;
      }
      context_in_group++;
    } else {
      if (!open || bypass_in_group == 8) {
        groups++;
        context_in_group = 0;
        bypass_in_group = 0;
        open = 1;
      }
      bypass_in_group++;
    }
  }
  return groups;
}

uint32_t bly_bins_bound(const bly_bins_t *bins, const bly_states_t *states) {
  uint32_t sixteenths = 0;
  uint32_t bypass = 0;
  for (int i = 0; i < bins->count; i++) {
    int context = bins->bin[i].context;
    if (context < 0)
      bypass++;
    else
      sixteenths += (uint32_t)bly_bin_cost(states, context, bins->bin[i].value);
  }
  return (sixteenths + 15) / 16 + bypass + 1;
}

/* ARITHMETIC ENCODER */
void bly_coder_init(bly_coder_t *coder, long capacity_bits) {
  memset(coder, 0, sizeof(*coder));
  coder->bits = calloc((size_t)capacity_bits + 16, 1);
  coder->capacity = capacity_bits;
  coder->range = 510;
  bly_rlps_init();
}

void bly_coder_free(bly_coder_t *coder) {
  free(coder->bits);
  coder->bits = NULL;
}

static void coder_add(bly_coder_t *coder, uint32_t value) {
  coder->low_window += value;
  if (coder->low_window < 512) return;
  coder->low_window -= 512;

  /* The interval never leaves [0, 2^(t+9)), so a carry always finds a zero bit. */
  long i = coder->t - 1;
  while (i >= 0 && coder->bits[i]) coder->bits[i--] = 0;
  if (i >= 0) coder->bits[i] = 1;
}

static void coder_shift(bly_coder_t *coder) {
  if (coder->t < coder->capacity)
    coder->bits[coder->t] = (uint8_t)((coder->low_window >> 8) & 1);
  else
    coder->overflow = 1;
  coder->t++;
  coder->low_window = (coder->low_window << 1) & 511;
}

void bly_coder_bin(bly_coder_t *coder, int state, int value) {
  int q = state_q(state);
  uint32_t lps = (uint32_t)bly_rlps(q, (coder->range >> 6) & 3);
  coder->range -= lps;
  if (value != state_mps(state)) {
    coder_add(coder, coder->range);
    coder->range = lps;
  }
  while (coder->range < 256) {
    coder->range <<= 1;
    coder_shift(coder);
  }
}

void bly_coder_bypass(bly_coder_t *coder, int value) {
  coder_shift(coder);
  if (value) coder_add(coder, coder->range);
}

void bly_coder_code(bly_coder_t *coder, const bly_states_t *states, const bly_bins_t *bins) {
  for (int i = 0; i < bins->count; i++) {
    int context = bins->bin[i].context;
    if (context < 0)
      bly_coder_bypass(coder, bins->bin[i].value);
    else
      bly_coder_bin(coder, states->state[context], bins->bin[i].value);
  }
}

/* Terminates the slice and returns L, or -1 when the payload does not fit */
long bly_coder_finish(bly_coder_t *coder, uint8_t *payload, long max_bytes) {
  coder_add(coder, 255);
  long length_bits = coder->t + 1;
  long bytes = (length_bits + 7) / 8;
  if (bytes > max_bytes || coder->overflow) return -1;
  memset(payload, 0, (size_t)bytes);
  for (long i = 0; i < length_bits; i++) {
    int bit = i < coder->t ? coder->bits[i] : (int)((coder->low_window >> 8) & 1);
    if (bit) payload[i >> 3] |= (uint8_t)(0x80 >> (i & 7));
  }
  return bytes;
}
