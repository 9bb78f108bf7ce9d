#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* KERNELS */
enum { KIND_DCT2, KIND_DST7, KIND_DCT8 };

static const int cosine_magnitude[17] = {64, 90, 89, 87, 83, 80, 75, 70, 64,
                                         57, 50, 43, 36, 25, 18, 9,  0};
static const int sine4[5] = {0, 29, 55, 74, 84};
static const int sine8[9] = {0, 17, 32, 46, 60, 71, 78, 85, 86};
static const int sine16[17] = {0, 8, 17, 25, 33, 40, 48, 55, 62, 68, 73, 77, 81, 85, 87, 88, 88};

static int kernel[3][3][16][16]; /* [kind][size class][k][j] */
static int kernels_ready;

static int dct2_entry(int size, int k, int j) {
  int m = ((2 * j + 1) * k * 16 / size) % 64;
  if (m <= 16) return cosine_magnitude[m];
  if (m <= 32) return -cosine_magnitude[32 - m];
  if (m <= 48) return -cosine_magnitude[m - 32];
  return cosine_magnitude[64 - m];
}

static int sine_entry(int size, int angle) {
  const int *magnitude = size == 4 ? sine4 : size == 8 ? sine8 : sine16;
  int period = 2 * (2 * size + 1);
  angle %= period;
  if (angle < 0) angle += period;
  int sign = 1;
  if (angle >= 2 * size + 1) {
    sign = -1;
    angle -= 2 * size + 1;
  }
  if (angle > size) angle = 2 * size + 1 - angle;
  return sign * magnitude[angle];
}

static void build_kernels(void) {
  if (kernels_ready) return;
  for (int sc = 0; sc < 3; sc++) {
    int size = 4 << sc;
    for (int k = 0; k < size; k++)
      for (int j = 0; j < size; j++) {
        kernel[KIND_DCT2][sc][k][j] = dct2_entry(size, k, j);
        kernel[KIND_DST7][sc][k][j] = sine_entry(size, (2 * k + 1) * (j + 1));
        kernel[KIND_DCT8][sc][k][j] = sine_entry(size, size - 2 * k * j - k - j);
      }
  }
  kernels_ready = 1;
}

int bly_kernel_entry(int kind, int size, int k, int j) {
  build_kernels();
  return kernel[kind][size == 4 ? 0 : size == 8 ? 1 : 2][k][j];
}

/* MTS pairs as horizontal and vertical kinds */
static const int pair_kind[5][2] = {
    {KIND_DCT2, KIND_DCT2}, {KIND_DST7, KIND_DST7}, {KIND_DCT8, KIND_DST7},
    {KIND_DST7, KIND_DCT8}, {KIND_DCT8, KIND_DCT8}};

static int size_class_of(int size) { return size == 4 ? 0 : size == 8 ? 1 : 2; }
static int log2_of(int size) { return size == 4 ? 2 : size == 8 ? 3 : 4; }

static int32_t clip16(int64_t value) {
  return value < -32768 ? -32768 : value > 32767 ? 32767 : (int32_t)value;
}

/* TRANSFORMS */
void bly_forward(int size, int pair, const int32_t *residual, int32_t *coefficients,
                 int bit_depth) {
  build_kernels();
  int sc = size_class_of(size);
  int n = log2_of(size);
  int (*horizontal)[16] = kernel[pair_kind[pair][0]][sc];
  int (*vertical)[16] = kernel[pair_kind[pair][1]][sc];
  int first_shift = n + bit_depth - 9;
  int second_shift = n + 6;
  int32_t middle[256];
  for (int y = 0; y < size; y++)
    for (int k = 0; k < size; k++) {
      int64_t sum = (int64_t)1 << (first_shift - 1);
      for (int j = 0; j < size; j++) sum += (int64_t)horizontal[k][j] * residual[y * size + j];
      middle[y * size + k] = clip16(sum >> first_shift);
    }
  for (int v = 0; v < size; v++)
    for (int k = 0; k < size; k++) {
      int64_t sum = (int64_t)1 << (second_shift - 1);
      for (int y = 0; y < size; y++) sum += (int64_t)vertical[v][y] * middle[y * size + k];
      coefficients[v * size + k] = clip16(sum >> second_shift);
    }
}

void bly_inverse(int size, int pair, const int32_t *coefficients, int32_t *residual,
                 int bit_depth) {
  build_kernels();
  int sc = size_class_of(size);
  int (*horizontal)[16] = kernel[pair_kind[pair][0]][sc];
  int (*vertical)[16] = kernel[pair_kind[pair][1]][sc];
  int32_t middle[256];
  for (int y = 0; y < size; y++)
    for (int u = 0; u < size; u++) {
      int64_t sum = 64;
      for (int v = 0; v < size; v++) sum += (int64_t)vertical[v][y] * coefficients[v * size + u];
      middle[y * size + u] = clip16(sum >> 7);
    }
  int shift = 20 - bit_depth;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      int64_t sum = (int64_t)1 << (shift - 1);
      for (int u = 0; u < size; u++) sum += (int64_t)horizontal[u][x] * middle[y * size + u];
      residual[y * size + x] = (int32_t)(sum >> shift);
    }
}

/* QUANTIZATION */
static const int quant_scale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
static const int level_scale[6] = {40, 45, 51, 57, 64, 72};

#define LEVEL_LIMIT 32767

void bly_quant_scalar(int size, int qp, int bit_depth, const int32_t *coefficients,
                      int32_t *levels) {
  int shift = 29 + qp / 6 - bit_depth - log2_of(size);
  int64_t offset = (int64_t)171 << (shift - 9);
  for (int i = 0; i < size * size; i++) {
    int64_t magnitude = llabs((int64_t)coefficients[i]);
    int64_t level = (magnitude * quant_scale[qp % 6] + offset) >> shift;
    if (level > LEVEL_LIMIT) level = LEVEL_LIMIT;
    levels[i] = coefficients[i] < 0 ? (int32_t)-level : (int32_t)level;
  }
}

static int32_t dequant_scalar(int32_t level, int qp, int t) {
  int64_t value = (int64_t)level * level_scale[qp % 6] * ((int64_t)1 << (qp / 6));
  return clip16((value + ((int64_t)1 << (t - 1))) >> t);
}

static int32_t dequant_dependent(int32_t level, int state, int qp, int t) {
  int q = qp + 1;
  int64_t w = 2 * (int64_t)level;
  if (state >= 2) w -= (level > 0) - (level < 0);
  int64_t value = w * level_scale[q % 6] * ((int64_t)1 << (q / 6));
  return clip16((value + ((int64_t)1 << t)) >> (t + 1));
}

void bly_dequant(int size, int qp, int bit_depth, int dq, const int32_t *levels,
                 int32_t *coefficients) {
  int t = bit_depth + log2_of(size) - 9;
  if (!dq) {
    for (int i = 0; i < size * size; i++) coefficients[i] = dequant_scalar(levels[i], qp, t);
    return;
  }

  /* The state walks the scan backwards from the last nonzero level */
  static const int next_state[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};
  static int scan[256][2];
  bly_scan_order(size, scan);
  memset(coefficients, 0, (size_t)size * size * sizeof(int32_t));
  int last = -1;
  for (int i = size * size - 1; i >= 0; i--)
    if (levels[scan[i][1] * size + scan[i][0]]) {
      last = i;
      break;
    }
  int state = 0;
  for (int i = last; i >= 0; i--) {
    int at = scan[i][1] * size + scan[i][0];
    coefficients[at] = dequant_dependent(levels[at], state, qp, t);
    state = next_state[state][abs(levels[at]) & 1];
  }
}

/* Whole steps of the dependent quantizer below a magnitude, with no rounding offset */
int bly_dq_whole_steps(int64_t magnitude, int qp, int bit_depth, int size) {
  int q = qp + 1;
  int shift = 28 + q / 6 - bit_depth - log2_of(size);
  int64_t steps = (magnitude * quant_scale[q % 6]) >> shift;
  return steps > 2 * LEVEL_LIMIT + 2 ? 2 * LEVEL_LIMIT + 2 : (int)steps;
}

int64_t bly_dq_magnitude(int level, int state, int qp, int bit_depth, int size) {
  return dequant_dependent(level, state, qp, bit_depth + log2_of(size) - 9);
}

int bly_chroma_qp(int qp, int bit_depth) {
  (void)bit_depth;
  return qp;
}

/* LAMBDA */
#define LAMBDA_FRACTION 8

static const int64_t lambda_table[76] = {
    9,        11,        14,        18,        23,        29,        36,        46,
    58,       73,        92,        116,       146,       184,       232,       292,
    368,      463,       584,       735,       927,       1167,      1471,      1853,
    2335,     2942,      3706,      4669,      5883,      7412,      9339,      11766,
    14825,    18678,     23533,     29649,     37356,     47065,     59298,     74711,
    94130,    118596,    149422,    188260,    237193,    298844,    376520,    474386,
    597688,   753040,    948771,    1195377,   1506080,   1897542,   2390753,   3012160,
    3795084,  4781507,   6024321,   7590169,   9563013,   12048642,  15180337,  19126026,
    24097283, 30360674,  38252052,  48194566,  60721348,  76504105,  96389132,  121442697,
    153008210, 192778264, 242885393, 306016420};

int bly_lambda_frac_bits(void) { return LAMBDA_FRACTION; }

int64_t bly_lambda(int qp, int bit_depth) {
  (void)bit_depth;
  return lambda_table[qp < 0 ? 0 : qp > 75 ? 75 : qp];
}
