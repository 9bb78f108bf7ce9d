#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model.h"
#include "bly_model_int.h"
#include "slice_check.h"

static int failures;
static int checks;

static void check(int condition, const char *what) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL %s\n", what);
}

static uint32_t random_state = 0x2545F491u;

static uint32_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

/* BOUND TABLE */

/* Little-endian base 2^32 numbers, enough for 510^16 * 2^160 */
#define LIMBS 12

static void big_power(uint32_t out[LIMBS], uint32_t base, int exponent, int shift) {
  memset(out, 0, LIMBS * sizeof(uint32_t));
  out[0] = 1;
  for (int e = 0; e < exponent; e++) {
    uint64_t carry = 0;
    for (int i = 0; i < LIMBS; i++) {
      uint64_t product = (uint64_t)out[i] * base + carry;
      out[i] = (uint32_t)product;
      carry = product >> 32;
    }
  }
  for (int s = 0; s < shift; s++) {
    uint32_t carry = 0;
    for (int i = 0; i < LIMBS; i++) {
      uint32_t next = out[i] >> 31;
      out[i] = out[i] << 1 | carry;
      carry = next;
    }
  }
}

static int big_less_equal(const uint32_t a[LIMBS], const uint32_t b[LIMBS]) {
  for (int i = LIMBS - 1; i >= 0; i--)
    if (a[i] != b[i]) return a[i] < b[i];
  return 1;
}

/* Least b with range^16 <= 2^b sub^16 for every range */
static int exact_bound(int q, int lps) {
  for (int b = 0; b < 400; b++) {
    int holds = 1;
    for (int range = 256; range <= 510 && holds; range++) {
      int r = bly_rlps(q, (range >> 6) & 3);
      int sub = lps ? r : range - r;
      uint32_t left[LIMBS], right[LIMBS];
      big_power(left, (uint32_t)range, 16, 0);
      big_power(right, (uint32_t)sub, 16, b);
      holds = big_less_equal(left, right);
    }
    if (holds) return b;
  }
  return -1;
}

static void test_tables(void) {
  int rlps_ok = 1;
  int bound_ok = 1;
  for (int q = 0; q < 64; q++) {
    for (int j = 0; j < 4; j++) {
      int r = bly_rlps(q, j);
      if (r < 1 || r >= 256 + 64 * j) rlps_ok = 0;
    }
    if (exact_bound(q, 0) != bly_bound(q, 0) || exact_bound(q, 1) != bly_bound(q, 1)) {
      printf("  bound of q %d is %d/%d, computed %d/%d\n", q, bly_bound(q, 0), bly_bound(q, 1),
             exact_bound(q, 0), exact_bound(q, 1));
      bound_ok = 0;
    }
  }
  check(rlps_ok, "rLPS entries lie in 1 .. smallest range of the quarter");
  check(bound_ok, "cost bounds are the least that hold for every range");
  check(bly_rlps(0, 0) == 1 && bly_rlps(63, 3) == 238 && bly_rlps(32, 2) == 106,
        "rLPS spot values of the coder table");
}

/* ARITHMETIC CODER */
static void test_coder(void) {
  static bly_bins_t bins;
  static uint8_t payload[16384];
  int round_trip_ok = 1;
  int length_ok = 1;
  int bound_ok = 1;
  for (int trial = 0; trial < 200; trial++) {
    bly_states_t states;
    for (int c = 0; c < NUM_CONTEXTS; c++) states.state[c] = (uint8_t)(next_random() & 127);
    bly_bins_reset(&bins);
    int count = 1 + (int)(next_random() % 3000);
    int skew = (int)(next_random() % 4);
    for (int i = 0; i < count; i++) {
      int context = (next_random() % 5 == 0) ? -1 : (int)(next_random() % NUM_CONTEXTS);
      int value;
      if (context >= 0 && skew) {
        int mps = states.state[context] >= 64;
        value = (next_random() % (unsigned)(4 * skew)) == 0 ? !mps : mps;
      } else {
        value = (int)(next_random() & 1);
      }
      bly_bins_put(&bins, context, value);
    }
    bly_coder_t coder;
    bly_coder_init(&coder, 131072);
    bly_coder_code(&coder, &states, &bins);
    long t = coder.t;
    long bytes = bly_coder_finish(&coder, payload, sizeof(payload));
    bly_coder_free(&coder);
    if (bytes != (t + 1 + 7) / 8) length_ok = 0;
    if (t >= (long)bly_bins_bound(&bins, &states)) bound_ok = 0;

    decoder_t decoder;
    decoder_start(&decoder, payload, bytes);
    for (int i = 0; i < bins.count; i++) {
      int context = bins.bin[i].context;
      int bin = context < 0 ? decode_bypass(&decoder) : decode_bin(&decoder, states.state[context]);
      if (bin != bins.bin[i].value) {
        round_trip_ok = 0;
        break;
      }
    }
  }
  check(round_trip_ok, "random bins decode back through the arithmetic decoder");
  check(length_ok, "payload length is ceil((t + 1) / 8)");
  check(bound_ok, "bits of a bin string stay below its bound U");
}

/* ADAPTATION AND GROUPS */
static void test_adaptation(void) {
  bly_states_t states;
  bly_states_init(&states);
  check(states.state[0] == 8 && states.state[9] == 88 && states.state[45] == 100 &&
            states.state[116] == 64 && states.state[111] == 40,
        "initial states of the context list");

  bly_counts_t counts;
  memset(&counts, 0, sizeof(counts));
  counts.n1[1] = 1;   /* s 40, n 1, L 1: delta 88, (88 + 2) >> 2 = 22 */
  counts.n0[2] = 768; /* s 64, n 768, L 10: delta -49152, (-49152 + 1024) >> 11 = -24 */
  counts.n0[0] = 5;
  bly_states_update(&states, &counts);
  check(states.state[1] == 62, "update of a single 1 bin");
  check(states.state[2] == 40, "update of 768 zero bins");
  check(states.state[0] == 8, "the fallback flag context never adapts");
  check(states.state[3] == 64, "a context with no bins keeps its state");

  static bly_bins_t bins;
  bly_bins_reset(&bins);
  bly_bins_put(&bins, 5, 1);
  bly_bins_put(&bins, 5, 1);
  bly_bins_put(&bins, 5, 1); /* third context-coded bin opens group 2 */
  for (int i = 0; i < 9; i++) bly_bins_put(&bins, -1, 0); /* ninth bypass bin opens group 3 */
  bly_bins_put(&bins, 6, 0); /* context-coded after bypass opens group 4 */
  check(bly_bins_groups(&bins) == 4, "bin grouping rule");
}

/* SYNTAX HELPERS */
static void test_syntax_helpers(void) {
  int scan[256][2];
  bly_scan_order(4, scan);
  check(scan[0][0] == 0 && scan[0][1] == 0 && scan[1][0] == 0 && scan[1][1] == 1 &&
            scan[2][0] == 1 && scan[2][1] == 0 && scan[5][0] == 2 && scan[5][1] == 0,
        "up-right diagonal scan of a 4x4 group");
  bly_scan_order(8, scan);
  check(scan[16][0] == 0 && scan[16][1] == 4 && scan[32][0] == 4 && scan[32][1] == 0,
        "group order of an 8x8 TU");

  int list[3];
  bly_mpm_list(MODE_DC, MODE_DC, list);
  check(list[0] == 0 && list[1] == 1 && list[2] == 26, "MPM list of two DC neighbours");
  bly_mpm_list(2, 2, list);
  check(list[0] == 2 && list[1] == 33 && list[2] == 3, "MPM list of two equal angles");
  bly_mpm_list(26, 0, list);
  check(list[0] == 26 && list[1] == 0 && list[2] == 1, "MPM list of vertical and planar");

  check(bly_remainder_bins(3, 0) == 4 && bly_remainder_bins(4, 0) == 6 &&
            bly_remainder_bins(6, 0) == 8 && bly_remainder_bins(20, 2) == 8,
        "remainder lengths at Rice parameter 0");
  check(bly_rice_r2(11) == 0 && bly_rice_r2(12) == 1 && bly_rice_r2(48) == 3 &&
            bly_rice_r3(3) == 0 && bly_rice_r3(10) == 2 && bly_rice_r3(47) == 4,
        "Rice parameter table");

  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.chroma_420 = 1;
  check(bly_fallback_cost(&frame) == 60, "fallback cost F in 4:2:0");
  frame.chroma_420 = 0;
  check(bly_fallback_cost(&frame) == 42, "fallback cost F in 4:0:0");
}

/* KERNELS AND TRANSFORMS */
int bly_kernel_entry(int kind, int size, int k, int j);

static double basis(int kind, int size, int k, int j) {
  double pi = acos(-1.0);
  if (kind == 0) {
    double scale = k == 0 ? sqrt(1.0 / size) : sqrt(2.0 / size);
    return scale * cos(pi * (2 * j + 1) * k / (2.0 * size));
  }
  double scale = sqrt(4.0 / (2 * size + 1));
  if (kind == 1) return scale * sin(pi * (2 * k + 1) * (j + 1) / (2 * size + 1));
  return scale * cos(pi * (2 * k + 1) * (2 * j + 1) / (4 * size + 2));
}

static void test_kernels(void) {
  check(bly_kernel_entry(1, 4, 1, 0) == 74 && bly_kernel_entry(1, 4, 1, 1) == 74 &&
            bly_kernel_entry(1, 4, 1, 2) == 0 && bly_kernel_entry(1, 4, 1, 3) == -74,
        "row 1 of the 4-point DST-VII");
  static const int dct16_row1[16] = {90, 87, 80, 70, 57, 43, 25, 9,
                                     -9, -25, -43, -57, -70, -80, -87, -90};
  int row_ok = 1;
  for (int j = 0; j < 16; j++) row_ok &= bly_kernel_entry(0, 16, 1, j) == dct16_row1[j];
  check(row_ok, "row 1 of the 16-point DCT-II");

  int entry_ok = 1;
  int orthogonal_ok = 1;
  for (int kind = 0; kind < 3; kind++)
    for (int size = 4; size <= 16; size *= 2) {
      for (int k = 0; k < size; k++)
        for (int j = 0; j < size; j++)
          if (fabs(bly_kernel_entry(kind, size, k, j) - 64 * sqrt(size) * basis(kind, size, k, j)) >
              1.5)
            entry_ok = 0;
      for (int a = 0; a < size; a++)
        for (int b = 0; b < size; b++) {
          long dot = 0;
          for (int j = 0; j < size; j++)
            dot += (long)bly_kernel_entry(kind, size, a, j) * bly_kernel_entry(kind, size, b, j);
          if (a == b) dot -= 4096L * size;
          if (labs(dot) > 20L * size) orthogonal_ok = 0;
        }
    }
  check(entry_ok, "kernel entries within 1.5 of the scaled orthonormal basis");
  check(orthogonal_ok, "M M^T within 20 N of 4096 N I");

  static const int pair_kinds[5][2] = {{0, 0}, {1, 1}, {2, 1}, {1, 2}, {2, 2}};
  int accuracy_ok = 1;
  int full_scale_ok = 1;
  for (int depth = 8; depth <= 12; depth += 2)
    for (int size = 4; size <= 16; size *= 2)
      for (int pair = 0; pair < 5; pair++) {
        int32_t residual[256], coefficients[256];
        int maximum = (1 << depth) - 1;
        int n = size == 4 ? 2 : size == 8 ? 3 : 4;
        double gain = ldexp(1.0, 15 - depth - n);
        for (int trial = 0; trial < 20; trial++) {
          for (int i = 0; i < size * size; i++)
            residual[i] = trial == 0   ? ((i & 1) ? maximum : -maximum)
                          : trial == 1 ? maximum
                                       : (int)(next_random() % (2u * maximum + 1)) - maximum;
          bly_forward(size, pair, residual, coefficients, depth);
          for (int v = 0; v < size; v++)
            for (int u = 0; u < size; u++) {
              double exact = 0;
              for (int y = 0; y < size; y++)
                for (int x = 0; x < size; x++)
                  exact += basis(pair_kinds[pair][1], size, v, y) *
                           basis(pair_kinds[pair][0], size, u, x) * residual[y * size + x];
              int32_t value = coefficients[v * size + u];
              if (fabs(value - gain * exact) > 0.03 * gain * maximum * size) accuracy_ok = 0;
              if (value == 32767 || value == -32768) full_scale_ok = 0;
            }
        }
      }
  check(full_scale_ok, "full-scale residuals never reach the 16-bit clip");
  check(accuracy_ok, "forward transform within 3% of the largest DC of the real transform");
}

static void test_quantization(void) {
  int32_t coefficients[16] = {1000, -1000, 0, 3, 4096};
  int32_t levels[16], rebuilt[16];
  memset(&coefficients[5], 0, sizeof(int32_t) * 11);
  bly_quant_scalar(4, 4, 8, coefficients, levels);
  /* At QP' 4 and 8 bits a 4x4 step is 2^(15 - 8 - 2) = 32 */
  check(levels[0] == 31 && levels[1] == -31 && levels[2] == 0 && levels[3] == 0 &&
            levels[4] == 128,
        "scalar quantization at QP' 4");
  bly_dequant(4, 4, 8, 0, levels, rebuilt);
  check(rebuilt[0] == 992 && rebuilt[1] == -992 && rebuilt[4] == 4096, "scalar dequantization");
  check(bly_lambda(0, 8) == 9 && bly_lambda(32, 8) == 14825 && bly_lambda(75, 12) == 306016420,
        "lambda table");
}

/* PREDICTION */
static void test_prediction(void) {
  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.columns = 2;
  frame.rows = 2;
  frame.padded_width = 32;
  frame.padded_height = 32;
  frame.bit_depth = 8;
  for (int c = 0; c < 3; c++) {
    frame.recon[c] = calloc(32 * 32, sizeof(uint16_t));
    frame.original[c] = calloc(32 * 32, sizeof(uint16_t));
  }
  bly_ctu_pos_t pos = {&frame, 0, 1, 0, 1, 32, 0};

  /* Block 3 of a split CTU: its below-left run lies in block 8 and is substituted */
  uint16_t inside[256];
  memset(inside, 0, sizeof(inside));
  for (int y = 4; y < 8; y++) inside[y * 16 + 3] = (uint16_t)(10 * (y - 3));
  int16_t prediction[256];
  bly_predict(&pos, 0, 1, inside, 16, 4, 4, 4, 2, prediction);
  check(prediction[0] == 20 && prediction[3 * 4 + 3] == 40 && prediction[3] == 40,
        "mode 2 of block 3 takes substituted below-left samples");

  /* No reference at all gives half the range, and the luma DC filter leaves it flat */
  pos.left_available = 0;
  bly_predict(&pos, 0, 1, inside, 16, 0, 0, 16, MODE_DC, prediction);
  check(prediction[0] == 128 && prediction[255] == 128, "DC with no references");
  check(bly_dc_value(&pos, 0, 16) == 128, "fallback DC with no references");

  /* Left column only: the above row takes p(-1, 0) */
  pos.left_available = 1;
  for (int y = 0; y < 16; y++) frame.recon[0][y * 32 + 15] = (uint16_t)(100 + y);
  check(bly_dc_value(&pos, 0, 16) == (16 * 100 + 16 * 100 + 120 + 16) >> 5,
        "fallback DC substitutes the above row from the left column");

  /* Vertical with the first-column filter */
  pos.above_available = 1;
  pos.row = 1;
  for (int x = 0; x < 32; x++) frame.recon[0][15 * 32 + x] = (uint16_t)(50 + x);
  for (int y = 0; y < 16; y++) frame.recon[0][(16 + y) * 32 + 15] = (uint16_t)(60 + 2 * y);
  bly_predict(&pos, 0, 1, inside, 16, 0, 0, 16, MODE_VER, prediction);
  /* p(0, -1) = 66, p(-1, -1) = 65, p(-1, y) = 60 + 2 y */
  check(prediction[1] == 67 && prediction[0] == 66 + ((60 - 65) >> 1) &&
            prediction[15 * 16] == 66 + ((90 - 65) >> 1),
        "vertical prediction and its first-column filter");

  for (int c = 0; c < 3; c++) {
    free(frame.recon[c]);
    free(frame.original[c]);
  }
}

/* WHOLE FRAMES */
static long frame_case(const char *name, int width, int height, int depth, int chroma_420,
                       int bpp16, int base_qp, int pattern, unsigned tools) {
  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  static uint8_t table[BLY_MODEL_MIP_TABLE_BYTES];
  for (int i = 0; i < BLY_MODEL_MIP_TABLE_BYTES; i++) table[i] = (uint8_t)(next_random() % 61 - 30);
  cfg.mip_table = table;
  cfg.mip_en = (tools & BLY_MODEL_TOOL_MIP) != 0;
  cfg.mts_en = (tools & BLY_MODEL_TOOL_MTS) != 0;
  cfg.dq_en = (tools & BLY_MODEL_TOOL_DQ) != 0;
  cfg.inter_row_en = (tools & BLY_MODEL_TOOL_SEARCH) != 0;
  cfg.width = width;
  cfg.height = height;
  cfg.bit_depth = depth;
  cfg.chroma_420 = chroma_420;
  cfg.bpp16 = bpp16;
  cfg.base_qp = base_qp;
  cfg.frame_number = 7;
  cfg.capture_time = 0x0123456789ABCDEFull;
  cfg.tools = tools;
  cfg.tools_valid = 1;
  int columns = (width + 15) / 16;
  int rows = (height + 15) / 16;
  cfg.slot_offset = (columns + 4) * 448 + 64;

  int half = width / 2;
  uint16_t *planes[3];
  planes[0] = malloc((size_t)width * height * 2);
  planes[1] = malloc((size_t)half * (height / 2) * 2);
  planes[2] = malloc((size_t)half * (height / 2) * 2);
  int maximum = (1 << depth) - 1;
  for (int c = 0; c < 3; c++) {
    int w = c ? half : width;
    int h = c ? height / 2 : height;
    for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) {
        int value;
        if (pattern == 0)
          value = (int)(next_random() & (uint32_t)maximum);
        else if (pattern == 1)
          value = ((x * 7 + y * 3 + c * 50) * (maximum + 1) / 512) & maximum;
        else if (pattern == 2)
          value = ((x / 5 + y / 3) & 1) ? maximum : 0;
        else
          value = (((x / 2) * 7919 + (y / 2) * 104729 + (x / 9) * 31) % 11 < 4) ? maximum
                                                                               : maximum / 8;
        planes[c][(size_t)y * w + x] = (uint16_t)value;
      }
  }

  long slot = bly_model_slot_bytes(&cfg);
  uint8_t *slices = calloc((size_t)slot * rows, 1);
  size_t *slice_bytes = calloc((size_t)rows, sizeof(size_t));
  bly_model_trace_t trace;
  memset(&trace, 0, sizeof(trace));
  trace.ctus = calloc((size_t)rows * columns, sizeof(bly_model_ctu_t));
  trace.payload_bytes = calloc((size_t)rows, sizeof(uint32_t));
  size_t luma_samples = (size_t)columns * 16 * rows * 16;
  for (int c = 0; c < 3; c++) trace.recon[c] = calloc(c ? luma_samples / 4 : luma_samples, 2);
  int result = bly_model_encode_frame_trace(&cfg, planes[0], planes[1], planes[2], slices,
                                            slice_bytes, rows, &trace);
  char what[200];
  snprintf(what, sizeof(what), "%s: frame encodes", name);
  check(result == rows, what);
  if (result != rows) return 0;

  long budget = (long)bpp16 * columns * 16;
  int header_ok = 1, padding_ok = 1, budget_ok = 1, bound_ok = 1, cycles_ok = 1, bins_ok = 1;
  long fallbacks = 0, payload_total = 0, switches = 0;
  for (int row = 0; row < rows; row++) {
    const uint8_t *s = slices + (size_t)slot * row;
    long payload = s[18] | s[19] << 8;
    payload_total += payload;
    if (slice_bytes[row] != (size_t)slot) header_ok = 0;
    if (!(s[0] == 'B' && s[1] == 'L' && s[2] == 'Y' && s[3] == 'S' && s[4] == 7 && s[8] == 0xEF &&
          s[15] == 0x01 && (s[16] | s[17] << 8) == row && s[24] == (width & 0xFF) &&
          s[28] == bpp16 && s[29] == base_qp && s[30] == 1 && s[31] == 0 &&
          s[21] == (cfg.mip_en | cfg.mts_en << 1 | cfg.dq_en << 2 | cfg.inter_row_en << 3 |
                    chroma_420 << 4)))
      header_ok = 0;
    if (payload * 8 > budget) budget_ok = 0;
    for (long i = 32 + payload; i < slot; i++)
      if (s[i]) padding_ok = 0;
    long position = 0;
    for (int k = 0; k < columns; k++) {
      const bly_model_ctu_t *ctu = &trace.ctus[(size_t)row * columns + k];
      position += ctu->bits;
      fallbacks += ctu->fallback;
      if (ctu->bits >= ctu->bound) bound_ok = 0;
      if (!ctu->fallback && ctu->coder_cycles > C_MAX) cycles_ok = 0;
      if (ctu->context_bins > CONTEXT_BIN_LIMIT) bins_ok = 0;
      switches += ctu->bypass_switch;
    }
    if ((position + 1 + 7) / 8 != payload) header_ok = 0;
  }
  snprintf(what, sizeof(what), "%s: header fields, slot length and payload length", name);
  check(header_ok, what);
  snprintf(what, sizeof(what), "%s: padding after the payload is zero", name);
  check(padding_ok, what);
  snprintf(what, sizeof(what), "%s: every payload within B", name);
  check(budget_ok, what);
  snprintf(what, sizeof(what), "%s: CTU bits below their bound", name);
  check(bound_ok, what);
  snprintf(what, sizeof(what), "%s: committed CTUs within C_MAX, every CTU within 768 bins", name);
  check(cycles_ok && bins_ok, what);
  printf("  %s: %d rows, fill %.1f%%, %ld fallbacks, %ld bypass switches\n", name, rows,
         100.0 * payload_total * 8 / (budget * rows), fallbacks, switches);

  /* Parse every slot back and rebuild the picture */
  bly_frame_t decoded;
  memset(&decoded, 0, sizeof(decoded));
  decoded.columns = columns;
  decoded.rows = rows;
  decoded.padded_width = columns * 16;
  decoded.padded_height = rows * 16;
  decoded.bit_depth = depth;
  decoded.chroma_420 = chroma_420;
  decoded.mip_en = cfg.mip_en;
  decoded.mts_en = cfg.mts_en;
  decoded.dq_en = cfg.dq_en;
  decoded.inter_row_en = cfg.inter_row_en;
  decoded.mip_table = cfg.mip_table;
  for (int c = 0; c < 3; c++) decoded.recon[c] = calloc(c ? luma_samples / 4 : luma_samples, 2);
  int parse_ok = 1;
  long decoded_fallbacks = 0;
  for (int row = 0; row < rows; row++) {
    int row_fallbacks = 0;
    if (slice_decode(&decoded, slices + (size_t)slot * row, row, &row_fallbacks) != 0) parse_ok = 0;
    decoded_fallbacks += row_fallbacks;
  }
  int components = chroma_420 ? 3 : 1;
  int recon_ok = 1;
  for (int c = 0; c < components; c++)
    if (memcmp(decoded.recon[c], trace.recon[c], (c ? luma_samples / 4 : luma_samples) * 2))
      recon_ok = 0;
  snprintf(what, sizeof(what), "%s: slots parse back with the same fallbacks", name);
  check(parse_ok && decoded_fallbacks == fallbacks, what);
  snprintf(what, sizeof(what), "%s: decoded reconstruction equals the model's", name);
  check(recon_ok, what);
  for (int c = 0; c < 3; c++) {
    free(decoded.recon[c]);
    free(trace.recon[c]);
  }

  /* Same input, same slices */
  uint8_t *again = calloc((size_t)slot * rows, 1);
  bly_model_encode_frame(&cfg, planes[0], planes[1], planes[2], again, slice_bytes, rows);
  snprintf(what, sizeof(what), "%s: encoding is repeatable", name);
  check(memcmp(again, slices, (size_t)slot * rows) == 0, what);

  free(again);
  free(slices);
  free(slice_bytes);
  free(trace.ctus);
  free(trace.payload_bytes);
  for (int c = 0; c < 3; c++) free(planes[c]);
  return switches;
}

static void test_config(void) {
  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 3840;
  cfg.height = 2160;
  cfg.bit_depth = 8;
  cfg.chroma_420 = 1;
  cfg.bpp16 = 48;
  cfg.base_qp = 32;
  cfg.slot_offset = 109376;
  check(bly_model_slot_bytes(&cfg) == 2884 * 8, "SLOT_BEATS at 3840 wide and 3 bpp");
  cfg.slot_offset = 109375;
  check(bly_model_config_check(&cfg) == BLY_MODEL_ERR_CONFIG, "offset below OFFSET_MIN refused");
  cfg.slot_offset = 213948;
  check(bly_model_config_check(&cfg) == 0, "OFFSET_MAX accepted");
  cfg.slot_offset = 213949;
  check(bly_model_config_check(&cfg) == BLY_MODEL_ERR_CONFIG, "offset above OFFSET_MAX refused");
  cfg.slot_offset = 109376;
  cfg.width = 3841;
  check(bly_model_config_check(&cfg) == BLY_MODEL_ERR_CONFIG, "odd width refused");
  cfg.width = 3840;
  cfg.base_qp = 52;
  check(bly_model_config_check(&cfg) == BLY_MODEL_ERR_CONFIG, "QP' above 51 at 8 bits refused");
  cfg.bit_depth = 12;
  cfg.base_qp = 75;
  check(bly_model_config_check(&cfg) == 0, "QP' 75 at 12 bits accepted");
  cfg.dq_en = 1;
  check(bly_model_config_check(&cfg) == 0, "dependent quantization accepted by the default tools");
  cfg.tools = BLY_MODEL_TOOLS_ALL & ~BLY_MODEL_TOOL_DQ;
  cfg.tools_valid = 1;
  check(bly_model_config_check(&cfg) == BLY_MODEL_ERR_TOOL,
        "dependent quantization refused without the trellis tool");
}

static void test_exhaustive(void) {
  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = 64;
  cfg.height = 16;
  cfg.bit_depth = 10;
  cfg.chroma_420 = 1;
  cfg.bpp16 = 32;
  cfg.base_qp = 40;
  cfg.mts_en = 1;
  cfg.mip_en = 1;
  cfg.tools = BLY_MODEL_TOOLS_ALL;
  cfg.tools_valid = 1;
  cfg.exhaustive_reference = 1;
  cfg.slot_offset = 8 * 448 + 64;
  static uint8_t table[BLY_MODEL_MIP_TABLE_BYTES];
  for (int i = 0; i < BLY_MODEL_MIP_TABLE_BYTES; i++) table[i] = (uint8_t)(next_random() % 41 - 20);
  cfg.mip_table = table;
  static uint16_t luma[64 * 16], chroma[32 * 8];
  for (int i = 0; i < 64 * 16; i++)
    luma[i] = (uint16_t)((i % 64) * 9 + (i / 64) * 31 + (next_random() & 63));
  for (int i = 0; i < 32 * 8; i++) chroma[i] = (uint16_t)(512 + (i % 32) * 5);
  static uint8_t slot[4096];
  size_t bytes[1];
  bly_model_ctu_t ctus[4];
  bly_model_trace_t trace;
  memset(&trace, 0, sizeof(trace));
  trace.ctus = ctus;
  int result = bly_model_encode_frame_trace(&cfg, luma, chroma, chroma, slot, bytes, 1, &trace);
  int ordered = result == 1;
  for (int k = 0; k < 4 && ordered; k++)
    ordered = ctus[k].rd_cost_exhaustive > 0 && ctus[k].rd_cost_exhaustive <= ctus[k].rd_cost;
  check(ordered, "exhaustive decision never costs more than the candidate decision");

  /* Decide's price of a decision is compared with the same decision priced by its reconstruction
     error. They differ by the transforms' rounding, so only a loose bound is checked. */
  int close = result == 1;
  for (int k = 0; k < 4 && close; k++) {
    double ratio = (double)ctus[k].rd_cost / (double)ctus[k].rd_sample_cost;
    double reference_ratio =
        (double)ctus[k].rd_cost_exhaustive / (double)ctus[k].rd_sample_cost_exhaustive;
    close = ratio > 0.8 && ratio < 1.25 && reference_ratio > 0.8 && reference_ratio < 1.25;
  }
  check(close, "transform-domain price within 25% of the sample-domain price of each decision");
}

/* FIRST-CANDIDATE LIMIT OF DECIDE */
static int cu_block(const bly_cu_t *cu) {
  return cu->size == 16 ? 20 : cu->size == 8 ? 16 + cu->index / 4 : cu->index;
}

/* Directional and flat content around the CTU at column 1 of row 1, so that the search ranks
   planar, DC and angles first in different blocks. */
static void candidate_content(bly_frame_t *frame, int trial) {
  int maximum = (1 << frame->bit_depth) - 1;
  double angle = 3.14159265358979 * (trial % 8) / 8.0;
  for (int c = 0; c < 3; c++) {
    int width = c ? frame->padded_width / 2 : frame->padded_width;
    int height = c ? frame->padded_height / 2 : frame->padded_height;
    int scale = c ? 2 : 1;
    for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++) {
        double px = x * scale;
        double py = y * scale;
        double value;
        if ((x * scale) / 8 % 2 == (y * scale) / 8 % 2 && trial % 3 == 0)
          value = maximum / 2 + (int)(next_random() % 7) - 3;
        else if (trial % 3 == 1)
          value = maximum / 2 + maximum * 0.35 * cos(sqrt((px - 20) * (px - 20) + (py - 20) * (py - 20)) / 1.3);
        else
          value = maximum / 2 + maximum * 0.35 * cos((px * cos(angle) + py * sin(angle)) / 1.5);
        if (value < 0) value = 0;
        if (value > maximum) value = maximum;
        frame->original[c][(size_t)y * width + x] = (uint16_t)value;
        frame->recon[c][(size_t)y * width + x] = (uint16_t)value;
      }
  }
}

static void test_first_candidate(void) {
  int first_taken = 1;
  int first_follows_order = 1;
  int all_in_lists = 1;
  int slots_chosen = 0; /* bit i: some CU took slot i */
  int chroma_slots_chosen = 0;
  for (int trial = 0; trial < 24; trial++) {
    bly_frame_t frame;
    memset(&frame, 0, sizeof(frame));
    frame.columns = 3;
    frame.rows = 2;
    frame.padded_width = 48;
    frame.padded_height = 32;
    frame.bit_depth = 8 + 2 * (trial % 3);
    frame.chroma_420 = 1;
    frame.base_qp = 26 + 4 * (trial % 4) + 12 * (trial % 3);
    frame.dq_en = trial % 2;
    for (int c = 0; c < 3; c++) {
      frame.original[c] = calloc(48 * 32, sizeof(uint16_t));
      frame.recon[c] = calloc(48 * 32, sizeof(uint16_t));
    }
    candidate_content(&frame, trial);
    bly_ctu_pos_t pos = {&frame, 1, 1, trial % 4 != 0, 1, frame.base_qp, 0};
    bly_states_t snapshot;
    bly_states_init(&snapshot);

    /* Search lists of the whole regular search, and the same lists turned by one place */
    frame.tools = BLY_MODEL_TOOLS_SECOND_RELEASE;
    bly_candidates_t candidates;
    bly_search(&pos, &candidates);
    bly_candidates_t turned = candidates;
    for (int b = 0; b < 21; b++)
      if (candidates.cost[b][2] != EMPTY_COST)
        for (int i = 0; i < 3; i++) {
          turned.mode[b][i] = candidates.mode[b][(i + 1) % 3];
          turned.cost[b][i] = candidates.cost[b][(i + 1) % 3];
        }
    for (int i = 0; i < 3; i++) turned.chroma_mode[i] = candidates.chroma_mode[(i + 1) % 3];

    /* With the limit, decide takes slot 0 of every block and of the chroma list */
    bly_decision_t limited, limited_turned;
    int64_t sample_cost = 0;
    bly_decide(&pos, &candidates, &snapshot, &limited, &sample_cost);
    bly_decide(&pos, &turned, &snapshot, &limited_turned, &sample_cost);
    bly_cu_t cus[16];
    int count = bly_cu_list(&limited, cus);
    for (int i = 0; i < count; i++)
      first_taken &= limited.luma_mode[cus[i].index] == candidates.mode[cu_block(&cus[i])][0];
    first_taken &= limited.chroma_mode == candidates.chroma_mode[0];
    count = bly_cu_list(&limited_turned, cus);
    for (int i = 0; i < count; i++)
      first_follows_order &= limited_turned.luma_mode[cus[i].index] == turned.mode[cu_block(&cus[i])][0];
    first_follows_order &= limited_turned.chroma_mode == turned.chroma_mode[0];

    /* Without it, every candidate is priced, so every slot wins somewhere. Ties go to the lower
       slot, so the order of a list may change a choice and is not checked. */
    frame.tools = BLY_MODEL_TOOL_SEARCH | BLY_MODEL_TOOL_DQ;
    bly_decision_t full;
    bly_decide(&pos, &candidates, &snapshot, &full, &sample_cost);
    count = bly_cu_list(&full, cus);
    for (int i = 0; i < count; i++) {
      int block = cu_block(&cus[i]);
      int mode = full.luma_mode[cus[i].index];
      int slot = 0;
      while (slot < 3 && candidates.mode[block][slot] != mode) slot++;
      all_in_lists &= slot < 3;
      if (slot < 3) slots_chosen |= 1 << slot;
    }
    for (int i = 0; i < 3; i++)
      if (full.chroma_mode == candidates.chroma_mode[i]) {
        chroma_slots_chosen |= 1 << i;
        break;
      }
    for (int c = 0; c < 3; c++) {
      free(frame.original[c]);
      free(frame.recon[c]);
    }
  }
  check(first_taken, "with the first-candidate limit every CU and the chroma take slot 0");
  check(first_follows_order, "with the limit a turned list gives its own slot 0");
  check(all_in_lists, "without the limit every CU mode is one of its block's three candidates");
  check(slots_chosen == 7, "without the limit CUs take each of the three slots");
  check((chroma_slots_chosen & 6) != 0, "without the limit some chroma choice takes a later slot");
}

/* TRELLIS AGAINST EXHAUSTIVE ENUMERATION */
typedef struct {
  const bly_states_t *states;
  int32_t magnitude[16];
  int scan[256][2];
  int qp;
  int depth;
  int64_t lambda;
  int64_t best;
} enumeration_t;

static int64_t branch_cost(const enumeration_t *e, int state, int x, int y, int level) {
  int k = 2 * (e->depth + 2 - 15);
  int k_plus = k > 0 ? k : 0;
  int k_minus = k < 0 ? -k : 0;
  int d = state > 1 ? state - 1 : 0;
  int p = bly_position_class(1, x, y);
  int sig = CTX_SIG_LUMA + 9 * d + 3 * p;
  int gt1 = CTX_GT1_LUMA + 4 * (state >> 1);
  int64_t rate;
  if (level == 0)
    rate = bly_bin_cost(e->states, sig, 0);
  else if (level == 1)
    rate = bly_bin_cost(e->states, sig, 1) + bly_bin_cost(e->states, gt1, 0) + 16;
  else
    rate = bly_bin_cost(e->states, sig, 1) + bly_bin_cost(e->states, gt1, 1) +
           bly_bin_cost(e->states, CTX_PAR_LUMA, level & 1) +
           bly_bin_cost(e->states, CTX_GT3_LUMA, level >= 4) + 16;
  int64_t error = e->magnitude[y * 4 + x] - bly_dq_magnitude(level, state, e->qp, e->depth, 4);
  int64_t cost = (error * error) << k_plus;
  cost += ((e->lambda * rate) << k_minus) >> 12;
  if (level >= 4) cost += bly_remainder_bins((level - 4) >> 1, 0) * ((e->lambda << k_minus) >> 8);
  return cost;
}

static void enumerate(enumeration_t *e, int step, int state, int64_t cost) {
  static const int next[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};
  if (cost >= e->best) return;
  if (step == 16) {
    e->best = cost;
    return;
  }
  int i = 15 - step;
  int x = e->scan[i][0];
  int y = e->scan[i][1];
  int m = bly_dq_whole_steps(e->magnitude[y * 4 + x], e->qp, e->depth, 4);
  int base = state < 2 ? m >> 1 : (m + 1) >> 1;
  int candidate[3] = {0, base, base + 1};
  for (int c = 0; c < 3; c++) {
    if ((c == 1 && base == 0) || (c == 2 && base + 1 == 0)) continue;
    int level = candidate[c];
    enumerate(e, step + 1, next[state][level & 1], cost + branch_cost(e, state, x, y, level));
  }
}

static void test_trellis(void) {
  static const int next[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};
  int optimal = 1;
  for (int trial = 0; trial < 12; trial++) {
    bly_states_t states;
    for (int c = 0; c < NUM_CONTEXTS; c++) states.state[c] = (uint8_t)(16 + next_random() % 96);
    enumeration_t e;
    memset(&e, 0, sizeof(e));
    e.states = &states;
    e.depth = 8 + 2 * (trial % 3);
    e.qp = 20 + trial * 3;
    e.lambda = bly_lambda(e.qp, e.depth);
    bly_scan_order(4, e.scan);
    int32_t coefficients[16], levels[16];
    for (int i = 0; i < 16; i++) {
      int spread = i < 6 ? 600 : 60;
      coefficients[i] = (int32_t)(next_random() % (2u * spread + 1)) - spread;
      e.magnitude[i] = abs(coefficients[i]);
    }
    bly_model_trellis(4, 1, e.qp, e.depth, states.state, coefficients, levels);
    int64_t chosen = 0;
    int state = 0;
    for (int i = 15; i >= 0; i--) {
      int x = e.scan[i][0];
      int y = e.scan[i][1];
      int level = abs(levels[y * 4 + x]);
      chosen += branch_cost(&e, state, x, y, level);
      state = next[state][level & 1];
    }
    e.best = INT64_MAX;
    enumerate(&e, 0, 0, 0);
    if (chosen != e.best) optimal = 0;
  }
  check(optimal, "trellis path costs exactly the enumerated optimum");
}

int main(void) {
  test_tables();
  test_coder();
  test_adaptation();
  test_syntax_helpers();
  test_config();
  test_kernels();
  test_quantization();
  test_prediction();
  test_trellis();
  test_exhaustive();
  test_first_candidate();
  frame_case("8-bit noise 4:2:0 at 1 bpp", 64, 32, 8, 1, 16, 32, 0, 0);
  frame_case("12-bit noise 4:2:0 at 3 bpp", 96, 32, 12, 1, 48, 40, 0, 0);
  frame_case("10-bit gradient 4:0:0 at 2 bpp", 200, 48, 10, 0, 32, 44, 1, 0);
  frame_case("8-bit stripes, width 100", 100, 34, 8, 1, 32, 20, 2, 0);
  frame_case("8-bit gradient, all tools", 128, 32, 8, 1, 32, 32, 1, BLY_MODEL_TOOLS_ALL);
  frame_case("12-bit gradient, all tools", 160, 48, 12, 1, 40, 50, 1, BLY_MODEL_TOOLS_ALL);
  frame_case("10-bit glyphs 4:0:0, search and MIP", 128, 32, 10, 0, 32, 38, 3,
             BLY_MODEL_TOOL_SEARCH | BLY_MODEL_TOOL_MIP);
  for (int qp = 14; qp <= 26; qp += 6)
    frame_case("8-bit glyphs, all tools", 96, 32, 8, 1, 48, qp, 3, BLY_MODEL_TOOLS_ALL);
  check(frame_case("12-bit noise at QP' 0", 64, 32, 12, 1, 48, 0, 0, 0) > 0,
        "12-bit noise at QP' 0 reaches the bypass switch");
  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
