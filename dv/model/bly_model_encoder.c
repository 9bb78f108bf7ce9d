#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

#define PAIR_COUNT 5
#define LEVEL_MAX 32767

/* CTU SAMPLES */
static void load_original(const bly_ctu_pos_t *pos, int component, uint16_t *block) {
  const bly_frame_t *frame = pos->frame;
  int size = component ? CHROMA_SIZE : CTU_SIZE;
  int stride = component ? frame->padded_width / 2 : frame->padded_width;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      block[y * size + x] = frame->original[component][(size_t)(pos->row * size + y) * stride +
                                                       pos->column * size + x];
}

/* SEARCH */
static const int search_sqrt_lambda[6] = {193, 217, 244, 273, 307, 344};

static long search_lambda(int qp) {
  return (long)search_sqrt_lambda[qp % 6] << (qp / 6);
}

static int mode_bits(int code, int size) {
  if (code & MODE_MIP) return size == 4 ? 6 : 5;
  if (code == MODE_PLANAR) return 2;
  if (code == MODE_DC) return 3;
  return 6;
}

static int chroma_mode_bits(int chroma_mode) {
  return chroma_mode == CHROMA_PLANAR || chroma_mode == CHROMA_DC ? 2 : 3;
}

static int chroma_to_intra(int chroma_mode) {
  static const int intra[4] = {MODE_PLANAR, MODE_DC, MODE_HOR, MODE_VER};
  return intra[chroma_mode];
}

/* Sum of magnitudes of the unnormalized Hadamard transform, with or without its DC term */
static long hadamard_sum(const int32_t *block, int stride, int n, int skip_dc) {
  int32_t work[64];
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) work[y * n + x] = block[y * stride + x];
  for (int span = 1; span < n; span <<= 1) {
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x += 2 * span)
        for (int i = x; i < x + span; i++) {
          int32_t a = work[y * n + i];
          int32_t b = work[y * n + i + span];
          work[y * n + i] = a + b;
          work[y * n + i + span] = a - b;
        }
    for (int x = 0; x < n; x++)
      for (int y = 0; y < n; y += 2 * span)
        for (int i = y; i < y + span; i++) {
          int32_t a = work[i * n + x];
          int32_t b = work[(i + span) * n + x];
          work[i * n + x] = a + b;
          work[(i + span) * n + x] = a - b;
        }
  }
  long sum = 0;
  for (int i = skip_dc ? 1 : 0; i < n * n; i++) sum += labs(work[i]);
  return sum;
}

static long satd(const int32_t *residual, int stride, int size) {
  if (size == 4) return (hadamard_sum(residual, stride, 4, 0) + 1) >> 1;
  long sum = 0;
  for (int y = 0; y < size; y += 8)
    for (int x = 0; x < size; x += 8)
      sum += (hadamard_sum(&residual[y * stride + x], stride, 8, 0) + 2) >> 2;
  return sum;
}

static long block_satd(const bly_ctu_pos_t *pos, const uint16_t *original, int component, int x0,
                       int y0, int size, int mode) {
  int ctu = component ? CHROMA_SIZE : CTU_SIZE;
  int16_t prediction[256];
  int32_t residual[256];
  bly_predict(pos, component, 0, original, ctu, x0, y0, size, mode, prediction);
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      residual[y * size + x] = original[(y0 + y) * ctu + x0 + x] - prediction[y * size + x];
  return satd(residual, size, size);
}

static int mip_matrices(int size) { return size == 4 ? 16 : size == 8 ? 8 : 6; }

typedef struct {
  uint8_t mode;
  uint32_t cost;
} ranked_t;

static void rank_insert(ranked_t list[3], int *count, int mode, uint32_t cost) {
  ranked_t entry = {(uint8_t)mode, cost};
  int position = *count < 3 ? *count : 3;
  while (position > 0 &&
         (list[position - 1].cost > cost ||
          (list[position - 1].cost == cost && list[position - 1].mode > mode))) {
    if (position < 3) list[position] = list[position - 1];
    position--;
  }
  if (position < 3) list[position] = entry;
  if (*count < 3) (*count)++;
}

static uint32_t complexity_of(const uint16_t *luma) {
  uint32_t total = 0;
  int32_t block[16];
  for (int b = 0; b < 16; b++) {
    int x0, y0, size;
    bly_block_position(b, &x0, &y0, &size);
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) block[y * 4 + x] = luma[(y0 + y) * CTU_SIZE + x0 + x];
    total += (uint32_t)((hadamard_sum(block, 4, 4, 1) + 1) >> 1);
  }
  return total;
}

uint32_t bly_complexity(const bly_ctu_pos_t *pos) {
  uint16_t original[CTU_SIZE * CTU_SIZE];
  load_original(pos, 0, original);
  return complexity_of(original);
}

void bly_search(const bly_ctu_pos_t *pos, bly_candidates_t *candidates) {
  const bly_frame_t *frame = pos->frame;
  uint16_t original[CTU_SIZE * CTU_SIZE];
  load_original(pos, 0, original);
  long lambda = search_lambda(pos->qp);
  int full = (frame->tools & BLY_MODEL_TOOL_SEARCH) != 0;
  int mip = frame->mip_en && (frame->tools & BLY_MODEL_TOOL_MIP);

  /* Luma lists */
  for (int b = 0; b < 21; b++) {
    int x0, y0, size;
    bly_block_position(b, &x0, &y0, &size);
    ranked_t list[3];
    int count = 0;
    uint32_t cost_of[35];
    int evaluated[35];
    memset(evaluated, 0, sizeof(evaluated));

#define EVALUATE(code)                                                                    \
  do {                                                                                    \
    int mode_ = (code);                                                                   \
    uint32_t cost_ = (uint32_t)(block_satd(pos, original, 0, x0, y0, size, mode_) +       \
                                ((lambda * mode_bits(mode_, size)) >> 10));              \
    if (mode_ < 35) {                                                                     \
      cost_of[mode_] = cost_;                                                             \
      evaluated[mode_] = 1;                                                               \
    }                                                                                     \
    rank_insert(list, &count, mode_, cost_);                                              \
  } while (0)

    if (!full) {
      EVALUATE(MODE_DC);
    } else {
      EVALUATE(MODE_PLANAR);
      EVALUATE(MODE_DC);
      int best = -1;
      for (int angle = 2; angle <= 34; angle += 4) {
        EVALUATE(angle);
        if (best < 0 || cost_of[angle] < cost_of[best]) best = angle;
      }
      int second = best;
      for (int step = -2; step <= 2; step += 4) {
        int angle = best + step;
        if (angle < 2 || angle > 34) continue;
        EVALUATE(angle);
        if (cost_of[angle] < cost_of[second] ||
            (cost_of[angle] == cost_of[second] && angle < second))
          second = angle;
      }
      for (int step = -1; step <= 1; step += 2) {
        int angle = second + step;
        if (angle < 2 || angle > 34 || evaluated[angle]) continue;
        EVALUATE(angle);
      }
    }
    if (mip)
      for (int matrix = 0; matrix < mip_matrices(size); matrix++)
        for (int transpose = 0; transpose < 2; transpose++)
          EVALUATE(MODE_MIP | transpose * MODE_TRANSPOSE | matrix);
#undef EVALUATE

    for (int i = 0; i < 3; i++) {
      candidates->mode[b][i] = i < count ? list[i].mode : 0;
      candidates->cost[b][i] = i < count ? list[i].cost : EMPTY_COST;
    }
  }

  /* Chroma list */
  for (int i = 0; i < 3; i++) candidates->chroma_mode[i] = CHROMA_DC;
  if (frame->chroma_420 && full) {
    uint16_t cb[64], cr[64];
    load_original(pos, 1, cb);
    load_original(pos, 2, cr);
    ranked_t list[3];
    int count = 0;
    for (int mode = CHROMA_PLANAR; mode <= CHROMA_VER; mode++) {
      int intra = chroma_to_intra(mode);
      long cost = block_satd(pos, cb, 1, 0, 0, 8, intra) + block_satd(pos, cr, 2, 0, 0, 8, intra) +
                  ((lambda * chroma_mode_bits(mode)) >> 10);
      rank_insert(list, &count, mode, (uint32_t)cost);
    }
    for (int i = 0; i < 3; i++) candidates->chroma_mode[i] = list[i].mode;
  }

  candidates->complexity = complexity_of(original);
}

/* RATE TERMS */
typedef struct {
  const bly_states_t *states;
  int dq;
  int luma;
  int cbf_context;
} rate_ctx_t;

static int cost(const rate_ctx_t *rate, int context, int value) {
  return bly_bin_cost(rate->states, context, value);
}

static int remainder_bins_rice0(int value) { return bly_remainder_bins(value, 0); }

/* rho0 of the Encoder algorithm: context-coded bins and sign of a level, without remainder bins */
static int rho0(const rate_ctx_t *rate, int state, int position_class, int level) {
  int d = rate->dq ? (state > 1 ? state - 1 : 0) : 0;
  int e = rate->dq ? state >> 1 : 0;
  int sig = rate->luma ? CTX_SIG_LUMA + 9 * d + 3 * position_class
                       : CTX_SIG_CHROMA + 6 * d + 3 * position_class;
  int gt1 = rate->luma ? CTX_GT1_LUMA + 4 * e : CTX_GT1_CHROMA + 2 * e;
  int par = rate->luma ? CTX_PAR_LUMA : CTX_PAR_CHROMA;
  int gt3 = rate->luma ? CTX_GT3_LUMA : CTX_GT3_CHROMA;
  if (level == 0) return cost(rate, sig, 0);
  if (level == 1) return cost(rate, sig, 1) + cost(rate, gt1, 0) + 16;
  int total = cost(rate, sig, 1) + cost(rate, gt1, 1) + cost(rate, par, level & 1) + 16;
  return total + cost(rate, gt3, level >= 4);
}

static long rho(const rate_ctx_t *rate, int state, int position_class, int level) {
  long total = rho0(rate, state, position_class, level);
  if (level >= 4) total += 16L * remainder_bins_rice0((level - 4) >> 1);
  return total;
}

static const int next_state[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};

static int log2_size(int size) { return size == 4 ? 2 : size == 8 ? 3 : 4; }

/* Residual rate of a TU in sixteenths of a bit; levels in raster order of the TU */
static long residual_rate(const rate_ctx_t *rate, const int32_t *levels, int size) {
  static int scan[256][2];
  bly_scan_order(size, scan);
  int last = -1;
  for (int i = size * size - 1; i >= 0; i--)
    if (levels[scan[i][1] * size + scan[i][0]]) {
      last = i;
      break;
    }
  if (last < 0) return cost(rate, rate->cbf_context, 0);
  long total = cost(rate, rate->cbf_context, 1) + 16L * 2 * log2_size(size);

  /* the last position's significance flag is not coded */
  int last_class = bly_position_class(rate->luma, scan[last][0], scan[last][1]);
  int last_sig = rate->luma ? CTX_SIG_LUMA + 3 * last_class : CTX_SIG_CHROMA + 3 * last_class;
  total -= cost(rate, last_sig, 1);
  int state = 0;
  for (int i = last; i >= 0; i--) {
    int x = scan[i][0];
    int y = scan[i][1];
    int level = abs(levels[y * size + x]);
    total += rho(rate, rate->dq ? state : 0, bly_position_class(rate->luma, x, y), level);
    state = next_state[state][level & 1];
  }
  return total;
}

/* TRELLIS */
typedef struct {
  int64_t cost;
  int valid;
  int from;
  int32_t level;
} trellis_node_t;

static void trellis(const bly_frame_t *frame, const rate_ctx_t *rate, int size, int qp,
                    const int32_t *coefficients, int32_t *levels) {
  static int scan[256][2];
  bly_scan_order(size, scan);
  int positions = size * size;
  int n = log2_size(size);
  int shift_k = 2 * (frame->bit_depth + n - 15);
  int k_plus = shift_k > 0 ? shift_k : 0;
  int k_minus = shift_k < 0 ? -shift_k : 0;
  int fraction = bly_lambda_frac_bits();
  int64_t lambda = bly_lambda(qp, frame->bit_depth);
  int64_t remainder_unit = (lambda << k_minus) >> fraction;

  trellis_node_t (*nodes)[4] = calloc((size_t)positions + 1, sizeof(*nodes));
  nodes[0][0].valid = 1;
  for (int step = 0; step < positions; step++) {
    int i = positions - 1 - step;
    int x = scan[i][0];
    int y = scan[i][1];
    int32_t coefficient = coefficients[y * size + x];
    int64_t magnitude = coefficient < 0 ? -(int64_t)coefficient : coefficient;
    int whole_steps = bly_dq_whole_steps(magnitude, qp, frame->bit_depth, size);
    int position_class = bly_position_class(rate->luma, x, y);
    for (int state = 0; state < 4; state++) {
      if (!nodes[step][state].valid) continue;
      int base = state < 2 ? whole_steps >> 1 : (whole_steps + 1) >> 1;
      int candidate[3] = {0, base, base + 1};
      for (int c = 0; c < 3; c++) {
        int level = candidate[c] > LEVEL_MAX ? LEVEL_MAX : candidate[c];
        int repeat = 0;
        for (int earlier = 0; earlier < c; earlier++) {
          int other = candidate[earlier] > LEVEL_MAX ? LEVEL_MAX : candidate[earlier];
          if (other == level) repeat = 1;
        }
        if (repeat) continue;
        int64_t error = magnitude - bly_dq_magnitude(level, state, qp, frame->bit_depth, size);
        int64_t branch = (error * error) << k_plus;
        int64_t table_rate = rho0(rate, state, position_class, level);
        branch += ((lambda * table_rate) << k_minus) >> (fraction + 4);
        if (level >= 4) branch += remainder_bins_rice0((level - 4) >> 1) * remainder_unit;
        int64_t total = nodes[step][state].cost + branch;
        int next = next_state[state][level & 1];
        trellis_node_t *target = &nodes[step + 1][next];
        int better = !target->valid || total < target->cost ||
                     (total == target->cost &&
                      (state < target->from || (state == target->from && level < target->level)));
        if (better) {
          target->valid = 1;
          target->cost = total;
          target->from = state;
          target->level = level;
        }
      }
    }
  }

  int best = -1;
  for (int state = 0; state < 4; state++)
    if (nodes[positions][state].valid &&
        (best < 0 || nodes[positions][state].cost < nodes[positions][best].cost))
      best = state;
  int state = best;
  for (int step = positions; step > 0; step--) {
    int i = positions - step;
    int x = scan[i][0];
    int y = scan[i][1];
    int32_t level = nodes[step][state].level;
    levels[y * size + x] = coefficients[y * size + x] < 0 ? -level : level;
    state = nodes[step][state].from;
  }
  free(nodes);
}

int bly_model_trellis(int size, int luma, int qp, int bit_depth, const uint8_t *states,
                      const int32_t *coefficients, int32_t *levels) {
  if ((size != 4 && size != 8 && size != 16) || (bit_depth != 8 && bit_depth != 10 &&
                                                   bit_depth != 12))
    return BLY_MODEL_ERR_CONFIG;
  if (qp < 0 || qp > 51 + 6 * (bit_depth - 8)) return BLY_MODEL_ERR_CONFIG;
  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.bit_depth = bit_depth;
  frame.dq_en = 1;
  bly_states_t snapshot;
  memcpy(snapshot.state, states, NUM_CONTEXTS);
  int cbf_context = luma ? CTX_CBF_LUMA + (size == 4 ? 0 : size == 8 ? 1 : 2) : CTX_CBF_CHROMA;
  rate_ctx_t rate = {&snapshot, 1, luma != 0, cbf_context};
  trellis(&frame, &rate, size, qp, coefficients, levels);
  return 0;
}

/* TU CODING */
typedef struct {
  int64_t distortion;           /* squared sample error of the reconstruction */
  int64_t transform_distortion; /* Dt, squared error of the dequantized coefficients */
  long rate;                    /* residual rate in sixteenths */
  int32_t levels[256];
  uint16_t recon[256];
} tu_result_t;

static int use_trellis(const bly_frame_t *frame) {
  return frame->dq_en && (frame->tools & BLY_MODEL_TOOL_DQ);
}

/* Transforms, quantizes and reconstructs one TU against a given prediction */
static void code_tu(const bly_frame_t *frame, const rate_ctx_t *rate, int size, int pair, int qp,
                    const uint16_t *original, int original_stride, const int16_t *prediction,
                    tu_result_t *result) {
  int32_t residual[256], coefficients[256], dequantized[256], rebuilt[256];
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      residual[y * size + x] = original[y * original_stride + x] - prediction[y * size + x];
  bly_forward(size, pair, residual, coefficients, frame->bit_depth);
  if (use_trellis(frame))
    trellis(frame, rate, size, qp, coefficients, result->levels);
  else
    bly_quant_scalar(size, qp, frame->bit_depth, coefficients, result->levels);
  bly_dequant(size, qp, frame->bit_depth, frame->dq_en, result->levels, dequantized);
  result->transform_distortion = 0;
  for (int i = 0; i < size * size; i++) {
    int64_t error = (int64_t)coefficients[i] - dequantized[i];
    result->transform_distortion += error * error;
  }
  bly_inverse(size, pair, dequantized, rebuilt, frame->bit_depth);

  int maximum = (1 << frame->bit_depth) - 1;
  result->distortion = 0;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      int value = prediction[y * size + x] + rebuilt[y * size + x];
      value = value < 0 ? 0 : value > maximum ? maximum : value;
      result->recon[y * size + x] = (uint16_t)value;
      int64_t error = original[y * original_stride + x] - value;
      result->distortion += error * error;
    }
  result->rate = residual_rate(rate, result->levels, size);
}

static int mts_bits(int pair) { return pair == 0 ? 1 : 3; }

/* Decide's price of a TU, from Dt scaled to 4096 times squared sample units */
static int64_t tu_price(const bly_frame_t *frame, int size, const tu_result_t *result,
                        int64_t lambda, long rate_total) {
  int shift = 12 + 2 * (frame->bit_depth + log2_size(size) - 15);
  return (result->transform_distortion << shift) + lambda * rate_total;
}

/* The same rate with the squared sample error of the reconstruction, for the RD-cost figure */
static int64_t tu_sample_price(const tu_result_t *result, int64_t lambda, long rate_total) {
  return (result->distortion << (bly_lambda_frac_bits() + 4)) + lambda * rate_total;
}

static int choose_pair(const bly_frame_t *frame, int qp, int size, const uint16_t *original,
                       int stride, const int16_t *prediction) {
  if (!frame->mts_en || !(frame->tools & BLY_MODEL_TOOL_MTS)) return 0;
  int32_t residual[256], coefficients[256];
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      residual[y * size + x] = original[y * stride + x] - prediction[y * size + x];
  long lambda = search_lambda(qp);
  int shift = frame->bit_depth + log2_size(size) - 5;
  int best = 0;
  long best_measure = 0;
  for (int pair = 0; pair < PAIR_COUNT; pair++) {
    bly_forward(size, pair, residual, coefficients, frame->bit_depth);
    long measure = 0;
    for (int i = 0; i < size * size; i++) measure += labs(coefficients[i]);
    measure += (lambda * mts_bits(pair)) >> shift;
    if (pair == 0 || measure < best_measure) {
      best = pair;
      best_measure = measure;
    }
  }
  return best;
}

/* DECIDE */
typedef struct {
  int64_t cost;
  int64_t sample_cost; /* the choice priced by its reconstruction error */
  uint8_t mode;
  uint8_t pair;
} block_choice_t;

/* Prices a list of luma modes for one block. Every pair is tried when exhaustive is set. */
static block_choice_t price_block(const bly_ctu_pos_t *pos, const uint16_t *original,
                                  const bly_states_t *snapshot, int block, const int *modes,
                                  int count, int exhaustive) {
  const bly_frame_t *frame = pos->frame;
  int64_t lambda = bly_lambda(pos->qp, frame->bit_depth);
  int x0, y0, size;
  bly_block_position(block, &x0, &y0, &size);
  rate_ctx_t rate = {snapshot, frame->dq_en, 1, CTX_CBF_LUMA + (size == 4 ? 0 : size == 8 ? 1 : 2)};
  block_choice_t best = {INT64_MAX / 4, INT64_MAX / 4, MODE_DC, 0};
  int chosen = 0;
  const uint16_t *samples = &original[y0 * CTU_SIZE + x0];
  for (int i = 0; i < count; i++) {
    int mode = modes[i];
    int16_t prediction[256];
    bly_predict(pos, 0, 0, original, CTU_SIZE, x0, y0, size, mode, prediction);
    int first_pair = 0;
    int last_pair = 0;
    if (exhaustive && frame->mts_en)
      last_pair = PAIR_COUNT - 1;
    else
      first_pair = last_pair = choose_pair(frame, pos->qp, size, samples, CTU_SIZE, prediction);
    for (int pair = first_pair; pair <= last_pair; pair++) {
      tu_result_t result;
      code_tu(frame, &rate, size, pair, pos->qp, samples, CTU_SIZE, prediction, &result);
      long rate_total = 16L * mode_bits(mode, size) + result.rate;
      int nonzero = 0;
      for (int i = 0; i < size * size; i++) nonzero |= result.levels[i] != 0;
      if (frame->mts_en && nonzero) rate_total += 16L * mts_bits(pair);
      int64_t cost_total = tu_price(frame, size, &result, lambda, rate_total);
      if (!chosen || cost_total < best.cost) {
        chosen = 1;
        best.cost = cost_total;
        best.sample_cost = tu_sample_price(&result, lambda, rate_total);
        best.mode = (uint8_t)mode;
        best.pair = (uint8_t)pair;
      }
    }
  }
  return best;
}

/* Prices a chroma mode on both components. The sample-domain price goes to sample_cost. */
static int64_t price_chroma(const bly_ctu_pos_t *pos, const bly_states_t *snapshot, int mode,
                            int64_t *sample_cost) {
  const bly_frame_t *frame = pos->frame;
  int fraction = bly_lambda_frac_bits();
  int64_t lambda = bly_lambda(pos->qp, frame->bit_depth);
  int chroma_qp = bly_chroma_qp(pos->qp, frame->bit_depth);
  int intra = chroma_to_intra(mode);
  int64_t distortion = 0;
  int64_t transform_distortion = 0;
  long rate_total = 16L * chroma_mode_bits(mode);
  for (int c = 1; c <= 2; c++) {
    uint16_t block[64];
    load_original(pos, c, block);
    int16_t prediction[64];
    bly_predict(pos, c, 0, block, CHROMA_SIZE, 0, 0, 8, intra, prediction);
    rate_ctx_t rate = {snapshot, frame->dq_en, 0, CTX_CBF_CHROMA + c - 1};
    tu_result_t result;
    code_tu(frame, &rate, 8, 0, chroma_qp, block, CHROMA_SIZE, prediction, &result);
    distortion += result.distortion;
    transform_distortion += result.transform_distortion;
    rate_total += result.rate;
  }
  *sample_cost = (distortion << (fraction + 4)) + lambda * rate_total;
  int shift = 12 + 2 * (frame->bit_depth + log2_size(CHROMA_SIZE) - 15);
  return (transform_distortion << shift) + lambda * rate_total;
}

/* Chooses the partition on the decision costs. The same partition priced with the sample-domain
   costs of its CUs goes to sample_cost. */
static int64_t choose_partition(const bly_ctu_pos_t *pos, const bly_states_t *snapshot,
                                const block_choice_t choice[21], bly_decision_t *decision,
                                int64_t *sample_cost) {
  int64_t lambda = bly_lambda(pos->qp, pos->frame->bit_depth);
  int64_t split_total = lambda * bly_bin_cost(snapshot, CTX_SPLIT16, 1);
  int64_t split_sample = split_total;
  for (int q = 0; q < 4; q++) {
    int64_t keep_flag = lambda * bly_bin_cost(snapshot, CTX_SPLIT8, 0);
    int64_t split_flag = lambda * bly_bin_cost(snapshot, CTX_SPLIT8, 1);
    int64_t keep = choice[16 + q].cost + keep_flag;
    int64_t split = split_flag;
    int64_t split_quality = split_flag;
    for (int b = 4 * q; b < 4 * q + 4; b++) {
      split += choice[b].cost;
      split_quality += choice[b].sample_cost;
    }
    decision->split8[q] = split < keep;
    split_total += split < keep ? split : keep;
    split_sample += split < keep ? split_quality : choice[16 + q].sample_cost + keep_flag;
  }
  int64_t whole_flag = lambda * bly_bin_cost(snapshot, CTX_SPLIT16, 0);
  int64_t whole = choice[20].cost + whole_flag;
  decision->split16 = split_total < whole;
  if (!decision->split16) memset(decision->split8, 0, sizeof(decision->split8));
  *sample_cost = decision->split16 ? split_sample : choice[20].sample_cost + whole_flag;

  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);
  for (int i = 0; i < count; i++) {
    int block = cus[i].size == 16 ? 20 : cus[i].size == 8 ? 16 + cus[i].index / 4 : cus[i].index;
    decision->luma_mode[cus[i].index] = choice[block].mode;
    decision->mts_index[cus[i].index] = choice[block].pair;
  }
  return decision->split16 ? split_total : whole;
}

int64_t bly_decide(const bly_ctu_pos_t *pos, const bly_candidates_t *candidates,
                   const bly_states_t *snapshot, bly_decision_t *decision, int64_t *sample_cost) {
  const bly_frame_t *frame = pos->frame;
  uint16_t original[CTU_SIZE * CTU_SIZE];
  load_original(pos, 0, original);
  memset(decision, 0, sizeof(*decision));

  /* Luma blocks and partition */
  int first_only = (frame->tools & BLY_MODEL_LIMIT_FIRST_CANDIDATE) != 0;
  block_choice_t choice[21];
  for (int b = 0; b < 21; b++) {
    int modes[3];
    int count = 0;
    for (int i = 0; i < (first_only ? 1 : 3); i++)
      if (candidates->cost[b][i] != EMPTY_COST) modes[count++] = candidates->mode[b][i];
    choice[b] = price_block(pos, original, snapshot, b, modes, count, 0);
  }
  int64_t total = choose_partition(pos, snapshot, choice, decision, sample_cost);

  /* Chroma, priced only when the list holds more than one mode */
  decision->chroma_mode = CHROMA_DC;
  if (!frame->chroma_420) return total;
  int distinct = 0;
  for (int i = 0; i < 3; i++) {
    int repeat = 0;
    for (int j = 0; j < i; j++) repeat |= candidates->chroma_mode[j] == candidates->chroma_mode[i];
    distinct += !repeat;
  }
  int64_t chroma_sample = 0;
  if (distinct <= 1 || first_only) {
    decision->chroma_mode = candidates->chroma_mode[0];
    total += price_chroma(pos, snapshot, decision->chroma_mode, &chroma_sample);
    *sample_cost += chroma_sample;
    return total;
  }
  int64_t best = 0;
  int64_t best_sample = 0;
  for (int i = 0; i < 3; i++) {
    int64_t cost_total = price_chroma(pos, snapshot, candidates->chroma_mode[i], &chroma_sample);
    if (i == 0 || cost_total < best) {
      best = cost_total;
      best_sample = chroma_sample;
      decision->chroma_mode = candidates->chroma_mode[i];
    }
  }
  *sample_cost += best_sample;
  return total + best;
}

/* Every regular and enabled MIP mode, every enabled pair and every partition, priced as decide
   prices its candidates */
int64_t bly_decide_exhaustive(const bly_ctu_pos_t *pos, const bly_states_t *snapshot,
                              bly_decision_t *decision, int64_t *sample_cost) {
  const bly_frame_t *frame = pos->frame;
  uint16_t original[CTU_SIZE * CTU_SIZE];
  load_original(pos, 0, original);
  memset(decision, 0, sizeof(*decision));
  block_choice_t choice[21];
  for (int b = 0; b < 21; b++) {
    int x0, y0, size;
    bly_block_position(b, &x0, &y0, &size);
    int modes[35 + 32];
    int count = 0;
    for (int mode = 0; mode < 35; mode++) modes[count++] = mode;
    if (frame->mip_en)
      for (int matrix = 0; matrix < mip_matrices(size); matrix++)
        for (int transpose = 0; transpose < 2; transpose++)
          modes[count++] = MODE_MIP | transpose * MODE_TRANSPOSE | matrix;
    choice[b] = price_block(pos, original, snapshot, b, modes, count, 1);
  }
  int64_t total = choose_partition(pos, snapshot, choice, decision, sample_cost);
  decision->chroma_mode = CHROMA_DC;
  if (!frame->chroma_420) return total;
  int64_t best = 0;
  int64_t best_sample = 0;
  for (int mode = CHROMA_PLANAR; mode <= CHROMA_VER; mode++) {
    int64_t chroma_sample = 0;
    int64_t cost_total = price_chroma(pos, snapshot, mode, &chroma_sample);
    if (mode == CHROMA_PLANAR || cost_total < best) {
      best = cost_total;
      best_sample = chroma_sample;
      decision->chroma_mode = mode;
    }
  }
  *sample_cost += best_sample;
  return total + best;
}

/* RECONSTRUCT */
static int luma_mode_at(const bly_decision_t *decision, int x, int y) {
  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);
  for (int i = 0; i < count; i++)
    if (x >= cus[i].x && x < cus[i].x + cus[i].size && y >= cus[i].y && y < cus[i].y + cus[i].size)
      return decision->luma_mode[cus[i].index];
  return MODE_DC;
}

void bly_reconstruct(const bly_ctu_pos_t *pos, const bly_decision_t *decision,
                     const bly_states_t *snapshot, bly_levels_t *levels, uint16_t *luma,
                     uint16_t *cb, uint16_t *cr) {
  const bly_frame_t *frame = pos->frame;
  uint16_t original[CTU_SIZE * CTU_SIZE];
  load_original(pos, 0, original);
  memset(levels->luma, 0, sizeof(levels->luma));
  memset(levels->cb, 0, sizeof(levels->cb));
  memset(levels->cr, 0, sizeof(levels->cr));
  memset(luma, 0, CTU_SIZE * CTU_SIZE * sizeof(uint16_t));

  /* Luma in z-order */
  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);
  for (int i = 0; i < count; i++) {
    int size = cus[i].size;
    int mode = decision->luma_mode[cus[i].index];
    int pair = frame->mts_en ? decision->mts_index[cus[i].index] : 0;
    int16_t prediction[256];
    bly_predict(pos, 0, 1, luma, CTU_SIZE, cus[i].x, cus[i].y, size, mode, prediction);
    int cbf_context = CTX_CBF_LUMA + (size == 4 ? 0 : size == 8 ? 1 : 2);
    rate_ctx_t rate = {snapshot, frame->dq_en, 1, cbf_context};
    tu_result_t result;
    code_tu(frame, &rate, size, pair, pos->qp, &original[cus[i].y * CTU_SIZE + cus[i].x], CTU_SIZE,
            prediction, &result);
    for (int y = 0; y < size; y++)
      for (int x = 0; x < size; x++) {
        int at = (cus[i].y + y) * CTU_SIZE + cus[i].x + x;
        levels->luma[at] = result.levels[y * size + x];
        luma[at] = result.recon[y * size + x];
      }
  }

  /* Chroma */
  if (!frame->chroma_420) return;
  int intra;
  if (decision->chroma_mode == CHROMA_DM) {
    int code = luma_mode_at(decision, 8, 8);
    intra = (code & MODE_MIP) ? MODE_PLANAR : code;
  } else {
    intra = chroma_to_intra(decision->chroma_mode);
  }
  int chroma_qp = bly_chroma_qp(pos->qp, frame->bit_depth);
  for (int c = 1; c <= 2; c++) {
    uint16_t block[64];
    load_original(pos, c, block);
    int16_t prediction[64];
    uint16_t *target = c == 1 ? cb : cr;
    bly_predict(pos, c, 1, target, CHROMA_SIZE, 0, 0, 8, intra, prediction);
    rate_ctx_t rate = {snapshot, frame->dq_en, 0, CTX_CBF_CHROMA + c - 1};
    tu_result_t result;
    code_tu(frame, &rate, 8, 0, chroma_qp, block, CHROMA_SIZE, prediction, &result);
    memcpy(c == 1 ? levels->cb : levels->cr, result.levels, sizeof(levels->cb));
    memcpy(target, result.recon, 64 * sizeof(uint16_t));
  }
}

/* FALLBACK */
int bly_fallback_step(int bit_depth) { return bit_depth == 8 ? 2 : bit_depth == 10 ? 8 : 32; }

void bly_fallback(const bly_ctu_pos_t *pos, bly_levels_t *levels, uint16_t *luma, uint16_t *cb,
                  uint16_t *cr) {
  const bly_frame_t *frame = pos->frame;
  int step = bly_fallback_step(frame->bit_depth);
  int step_log2 = step == 2 ? 1 : step == 8 ? 3 : 5;
  int maximum = (1 << frame->bit_depth) - 1;
  int blocks = frame->chroma_420 ? 6 : 4;
  memset(levels->fallback_offset, 0, sizeof(levels->fallback_offset));
  for (int i = 0; i < blocks; i++) {
    int component = i < 4 ? 0 : i - 3;
    uint16_t original[CTU_SIZE * CTU_SIZE];
    load_original(pos, component, original);
    int ctu = component ? CHROMA_SIZE : CTU_SIZE;
    int x0 = component ? 0 : (i & 1) * 8;
    int y0 = component ? 0 : (i >> 1) * 8;
    int dc = bly_dc_value(pos, component, ctu);
    int sum = 0;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) sum += original[(y0 + y) * ctu + x0 + x];
    int mean = (sum + 32) >> 6;
    int diff = mean - dc;
    int magnitude = (abs(diff) + step / 2) >> step_log2;
    int offset = diff < 0 ? -magnitude : magnitude;
    levels->fallback_offset[i] = offset;
    int value = dc + offset * step;
    value = value < 0 ? 0 : value > maximum ? maximum : value;
    uint16_t *target = component == 0 ? luma : component == 1 ? cb : cr;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) target[(y0 + y) * ctu + x0 + x] = (uint16_t)value;
  }
}
