#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_dec_int.h"
#include "bly_decoder.h"

#define MAX_WIDTH_CTUS 16
#define MAX_BITS 200000
#define SLICE_BYTES 8192

static int failures;
static int checks;

#define CHECK(condition, ...)                     \
  do {                                            \
    checks++;                                     \
    if (!(condition)) {                           \
      failures++;                                 \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                        \
      printf("\n");                               \
    }                                             \
  } while (0)

/* TEST ENCODER */
/* The encoder keeps low as a string of binary digits, so carries need no special handling. */
typedef struct {
  uint8_t digit[MAX_BITS];
  int length; /* t + 9 */
  unsigned range;
  int ctu;
  uint8_t state[BLY_DEC_CONTEXTS];
  uint16_t count[MAX_WIDTH_CTUS][BLY_DEC_CONTEXTS][2];
} writer_t;

static const int initial_state[BLY_DEC_CONTEXTS] = {
    8,  40, 64, 64, 40, 40, 40, 80, 40, 88, 80, 72, 56, 56, 40, 64, 64, 64, 72, 72,
    72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72, 72,
    72, 72, 72, 72, 72, 100, 56, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88,
    40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64,
    88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 40, 64, 88, 48, 60, 72, 84, 48, 60, 72,
    84, 48, 72, 48, 72, 64, 64, 64, 64, 64, 64, 40, 52, 64, 76, 40, 64};

static int writer_rlps(int q, int quarter) {
  return ((2 * q + 1) * (288 + 64 * quarter) + 128) >> 8;
}

static void add_to_low(writer_t *w, unsigned value) {
  int position = w->length - 1;
  unsigned carry = 0;
  while (value || carry) {
    unsigned sum = w->digit[position] + (value & 1) + carry;
    w->digit[position] = sum & 1;
    carry = sum >> 1;
    value >>= 1;
    position--;
  }
}

static void writer_start(writer_t *w) {
  memset(w, 0, sizeof(*w));
  w->length = 9;
  w->range = 510;
  w->ctu = -1;
  for (int i = 0; i < BLY_DEC_CONTEXTS; i++) w->state[i] = (uint8_t)initial_state[i];
}

static int writer_update(int s, int n0, int n1) {
  int n = n0 + n1;
  if (!n) return s;
  int bits = 0;
  while ((1 << bits) <= n) bits++;
  int delta = 128 * n1 - n * s;
  int numerator = delta + (1 << bits);
  int divisor = 1 << (bits + 1);
  int step = numerator >= 0 ? numerator / divisor : -((-numerator + divisor - 1) / divisor);
  s += step;
  return s < 0 ? 0 : s > 127 ? 127 : s;
}

static void writer_ctu(writer_t *w) {
  w->ctu++;
  if (w->ctu >= 2)
    for (int i = 1; i < BLY_DEC_CONTEXTS; i++)
      w->state[i] = (uint8_t)writer_update(w->state[i], w->count[w->ctu - 2][i][0],
                                           w->count[w->ctu - 2][i][1]);
}

static void put_context(writer_t *w, int context, int bin) {
  int s = w->state[context];
  int mps = s >= 64;
  int q = mps ? 127 - s : s;
  unsigned r = (unsigned)writer_rlps(q, (w->range >> 6) & 3);
  w->range -= r;
  if (bin != mps) {
    add_to_low(w, w->range);
    w->range = r;
  }
  while (w->range < 256) {
    w->range <<= 1;
    w->digit[w->length++] = 0;
  }
  if (context) w->count[w->ctu][context][bin]++;
}

static void put_bypass(writer_t *w, int bin) {
  w->digit[w->length++] = 0;
  if (bin) add_to_low(w, w->range);
}

static void put_bits(writer_t *w, unsigned value, int bins) {
  for (int i = bins - 1; i >= 0; i--) put_bypass(w, (value >> i) & 1);
}

static void put_exp_golomb(writer_t *w, unsigned value, int order) {
  while (value >= (1u << order)) {
    put_bypass(w, 1);
    value -= 1u << order;
    order++;
  }
  put_bypass(w, 0);
  put_bits(w, value, order);
}

static void put_rice(writer_t *w, unsigned value, int parameter) {
  if ((value >> parameter) < 4) {
    for (unsigned i = 0; i < (value >> parameter); i++) put_bypass(w, 1);
    put_bypass(w, 0);
    put_bits(w, value, parameter);
  } else {
    put_bits(w, 15, 4);
    put_exp_golomb(w, value - (4u << parameter), parameter + 1);
  }
}

/* Terminates and returns the payload length in bytes. */
static int writer_finish(writer_t *w, uint8_t *payload) {
  int t = w->length - 9;
  add_to_low(w, 255);
  for (int i = 0; i < 8; i++) w->digit[w->length - 1 - i] = 0;
  int bytes = (t + 1 + 7) / 8;
  memset(payload, 0, (size_t)bytes);
  for (int i = 0; i <= t; i++)
    if (w->digit[i]) payload[i >> 3] |= (uint8_t)(0x80 >> (i & 7));
  return bytes;
}

/* SLICE ASSEMBLY */
typedef struct {
  uint32_t frame;
  uint64_t time;
  int row;
  int slice_qp;
  int tools;
  int depth_code;
  int width;
  int height;
  int bpp16;
  int base_qp;
} header_t;

static int slot_bytes(const header_t *h) {
  int budget = h->bpp16 * 16 * ((h->width + 15) / 16);
  return 8 * (4 + (budget + 63) / 64);
}

static int make_slice(uint8_t *slice, const header_t *h, writer_t *w) {
  int slot = slot_bytes(h);
  memset(slice, 0, (size_t)slot);
  int length = writer_finish(w, slice + 32);
  uint8_t *b = slice;
  b[0] = 'B';
  b[1] = 'L';
  b[2] = 'Y';
  b[3] = 'S';
  for (int i = 0; i < 4; i++) b[4 + i] = (uint8_t)(h->frame >> (8 * i));
  for (int i = 0; i < 8; i++) b[8 + i] = (uint8_t)(h->time >> (8 * i));
  b[16] = (uint8_t)h->row;
  b[17] = (uint8_t)(h->row >> 8);
  b[18] = (uint8_t)length;
  b[19] = (uint8_t)(length >> 8);
  b[20] = (uint8_t)h->slice_qp;
  b[21] = (uint8_t)h->tools;
  b[22] = (uint8_t)h->depth_code;
  b[24] = (uint8_t)h->width;
  b[25] = (uint8_t)(h->width >> 8);
  b[26] = (uint8_t)h->height;
  b[27] = (uint8_t)(h->height >> 8);
  b[28] = (uint8_t)h->bpp16;
  b[29] = (uint8_t)h->base_qp;
  b[30] = 1;
  return slot;
}

typedef struct {
  int stride;
  uint16_t *plane[3];
} picture_t;

static void picture_new(picture_t *p, int width_ctus, int rows) {
  p->stride = 16 * width_ctus;
  size_t samples = (size_t)p->stride * 16 * rows;
  p->plane[0] = calloc(samples, 2);
  p->plane[1] = calloc(samples / 4, 2);
  p->plane[2] = calloc(samples / 4, 2);
}

static void picture_free(picture_t *p) {
  for (int i = 0; i < 3; i++) free(p->plane[i]);
}

static int decode(const uint8_t *slice, size_t bytes, int relaxed, const uint8_t *table,
                  picture_t *p, bly_dec_info_t *info) {
  bly_dec_cfg_t cfg = {table, relaxed};
  return bly_decode_slice_info(slice, bytes, &cfg, p->plane[0], p->plane[1], p->plane[2],
                               p->stride, info);
}

static int sample(const picture_t *p, int component, int x, int y) {
  int stride = component ? p->stride / 2 : p->stride;
  return p->plane[component][(size_t)y * stride + x];
}

/* TABLES */
static void multiply(uint32_t *number, int limbs, uint32_t factor) {
  uint64_t carry = 0;
  for (int i = 0; i < limbs; i++) {
    uint64_t product = (uint64_t)number[i] * factor + carry;
    number[i] = (uint32_t)product;
    carry = product >> 32;
  }
}

static int compare(const uint32_t *a, const uint32_t *b, int limbs) {
  for (int i = limbs - 1; i >= 0; i--)
    if (a[i] != b[i]) return a[i] < b[i] ? -1 : 1;
  return 0;
}

/* range^16 <= 2^b x sub^16, in exact integers */
static int bound_holds(int range, int sub, int b) {
  uint32_t left[12] = {1};
  uint32_t right[12] = {1};
  for (int i = 0; i < 16; i++) {
    multiply(left, 12, (uint32_t)range);
    multiply(right, 12, (uint32_t)sub);
  }
  for (int i = 0; i < b; i++) multiply(right, 12, 2);
  return compare(left, right, 12) <= 0;
}

static void test_tables(void) {
  static const int row0[4] = {1, 1, 2, 2};
  static const int row31[4] = {71, 87, 102, 118};
  static const int row63[4] = {143, 175, 206, 238};
  for (int j = 0; j < 4; j++) {
    CHECK(bly_dec_rlps(0, j) == row0[j], "rLPS[0][%d]", j);
    CHECK(bly_dec_rlps(31, j) == row31[j], "rLPS[31][%d]", j);
    CHECK(bly_dec_rlps(63, j) == row63[j], "rLPS[63][%d]", j);
  }
  for (int q = 0; q < 64; q++)
    for (int j = 0; j < 4; j++)
      CHECK(bly_dec_rlps(q, j) >= 1 && bly_dec_rlps(q, j) < 256 + 64 * j, "rLPS[%d][%d] range",
            q, j);

  /* Every bound entry is the least one that holds for every range. */
  for (int q = 0; q < 64; q++)
    for (int m = 0; m < 2; m++) {
      int holds = 1;
      int tighter = 1;
      for (int range = 256; range <= 510; range++) {
        int lps = bly_dec_rlps(q, (range >> 6) & 3);
        int sub = m ? lps : range - lps;
        holds &= bound_holds(range, sub, bly_dec_bound[q][m]);
        tighter &= bound_holds(range, sub, bly_dec_bound[q][m] - 1);
      }
      CHECK(holds && !tighter, "bound[%d][%d] = %d is not the least bound", q, m,
            bly_dec_bound[q][m]);
    }

  for (int i = 0; i < BLY_DEC_CONTEXTS; i++)
    CHECK(bly_dec_initial_state[i] == initial_state[i], "initial state of context %d", i);

  CHECK(bly_dec_update_state(64, 0, 1) == 80, "update 64 by one 1");
  CHECK(bly_dec_update_state(40, 768, 0) == 25, "update 40 by 768 zeros");
  CHECK(bly_dec_update_state(100, 3, 5) == 95, "update 100 by 3 zeros and 5 ones");
  CHECK(bly_dec_update_state(5, 0, 0) == 5, "update without bins");
  CHECK(bly_dec_update_state(127, 0, 768) == 127, "update saturates");
  for (int s = 0; s < 128; s++)
    for (int n0 = 0; n0 < 40; n0 += 3)
      for (int n1 = 0; n1 < 40; n1 += 5)
        CHECK(bly_dec_update_state(s, n0, n1) == writer_update(s, n0, n1), "update %d %d %d", s,
              n0, n1);
}

/* KERNELS */
static void test_kernels(void) {
  const int16_t *dst4 = bly_dec_kernel(KERNEL_DST7, 4);
  CHECK(dst4[4] == 74 && dst4[5] == 74 && dst4[6] == 0 && dst4[7] == -74, "DST-VII 4 row 1");
  const int16_t *dct4 = bly_dec_kernel(KERNEL_DCT2, 4);
  static const int dct4_expected[16] = {64, 64,  64,  64,  83, 36,  -36, -83,
                                        64, -64, -64, 64,  36, -83, 83,  -36};
  for (int i = 0; i < 16; i++) CHECK(dct4[i] == dct4_expected[i], "DCT-II 4 entry %d", i);

  int dst16_largest = 0;
  for (int type = 0; type < 3; type++)
    for (int size = 4; size <= 16; size *= 2) {
      const int16_t *m = bly_dec_kernel(type, size);
      for (int a = 0; a < size; a++) {
        int row_sum = 0;
        int column_sum = 0;
        for (int j = 0; j < size; j++) {
          row_sum += abs(m[a * size + j]);
          column_sum += abs(m[j * size + a]);
        }
        CHECK(row_sum <= 64 * size && column_sum <= 64 * size, "kernel %d size %d line %d sum",
              type, size, a);
        if (type == KERNEL_DST7 && size == 16 && row_sum > dst16_largest) dst16_largest = row_sum;
        for (int b = 0; b < size; b++) {
          int dot = 0;
          for (int j = 0; j < size; j++) dot += m[a * size + j] * m[b * size + j];
          int error = dot - (a == b ? 4096 * size : 0);
          CHECK(abs(error) <= 20 * size, "kernel %d size %d rows %d %d: %d", type, size, a, b,
                error);
        }
      }
    }
  CHECK(dst16_largest == 935, "largest DST-VII 16 row sum %d", dst16_largest);
}

/* HAND-BUILT SLICES */
static void put_header_bins(writer_t *w, int qp_delta) {
  put_context(w, CTX_FALLBACK, 0);
  put_context(w, CTX_QP_DELTA, qp_delta != 0);
  if (qp_delta) {
    put_bypass(w, qp_delta < 0);
    put_exp_golomb(w, (unsigned)abs(qp_delta) - 1, 0);
  }
}

static void put_fallback(writer_t *w, const int *offsets, int blocks) {
  put_context(w, CTX_FALLBACK, 1);
  for (int i = 0; i < blocks; i++) put_bits(w, (unsigned)offsets[i] & 511u, 9);
}

/* DC of a 16x16 or 8x8 block at the top-left of CTU k, with the substitution rules. */
static int reference_dc(const picture_t *p, int component, int k, int row, int ctus,
                        int inter_row) {
  int n = component ? 8 : 16;
  int x0 = k * n;
  int y0 = row * n;
  int width = ctus * n;
  int value[65];
  int valid[65];
  int any = 0;
  for (int i = 0; i < 4 * n + 1; i++) {
    int x = i <= 2 * n ? x0 - 1 : x0 + i - 2 * n - 1;
    int y = i < 2 * n ? y0 + 2 * n - 1 - i : y0 - 1;
    valid[i] = x >= 0 && x < width && y >= 0 &&
               ((y == y0 - 1 && inter_row) || (y >= y0 && y < y0 + n && x < x0));
    value[i] = valid[i] ? sample(p, component, x, y) : 0;
    any |= valid[i];
  }
  if (!any) return 1 << 9;
  int first = 0;
  while (!valid[first]) first++;
  int previous = value[first];
  for (int i = 0; i < 4 * n + 1; i++) {
    if (!valid[i]) value[i] = previous;
    previous = value[i];
  }
  int sum = n;
  for (int i = 0; i < n; i++) sum += value[2 * n - 1 - i] + value[2 * n + 1 + i];
  return sum >> (component ? 4 : 5);
}

static void test_fallback_slices(void) {
  static writer_t w;
  static uint8_t slice[2][SLICE_BYTES];
  picture_t expect;
  picture_t got;
  bly_dec_info_t info;
  header_t h = {7, 123456789ull, 0, 32, 0x18, 1, 64, 32, 16, 32};
  int offsets[2][4][6];
  int slot = 0;

  picture_new(&expect, 4, 2);
  picture_new(&got, 4, 2);
  for (int row = 0; row < 2; row++)
    for (int k = 0; k < 4; k++)
      for (int b = 0; b < 6; b++) offsets[row][k][b] = ((row * 37 + k * 11 + b * 53) % 257) - 128;

  /* Rows 0 and 1, 10-bit 4:2:0 with inter-row prediction. */
  for (int row = 0; row < 2; row++) {
    writer_start(&w);
    for (int k = 0; k < 4; k++) {
      writer_ctu(&w);
      put_fallback(&w, offsets[row][k], 6);
    }
    h.row = row;
    slot = make_slice(slice[row], &h, &w);

    for (int k = 0; k < 4; k++)
      for (int component = 0; component < 3; component++) {
        int n = component ? 8 : 16;
        int dc = reference_dc(&expect, component, k, row, 4, 1);
        for (int y = 0; y < n; y++)
          for (int x = 0; x < n; x++) {
            int block = component ? 3 + component : (x >= 8) + 2 * (y >= 8);
            int value = dc + offsets[row][k][block] * 8;
            value = value < 0 ? 0 : value > 1023 ? 1023 : value;
            int stride = component ? expect.stride / 2 : expect.stride;
            expect.plane[component][(size_t)(row * n + y) * stride + k * n + x] = (uint16_t)value;
          }
      }

    int status = decode(slice[row], (size_t)slot, 0, NULL, &got, &info);
    CHECK(status == BLY_DEC_OK, "fallback row %d: %s", row, bly_decode_error_text(status));
    CHECK(info.fallbacks == 4 && info.ctu_bound[0] == 60 && info.ctu_bits[1] <= 60,
          "fallback accounting: %d fallbacks, bound %d", info.fallbacks, info.ctu_bound[0]);
    CHECK(info.frame_number == 7 && info.capture_time == 123456789ull && info.row == row,
          "header echo");
  }
  for (int component = 0; component < 3; component++) {
    size_t samples = (size_t)expect.stride * 32 / (component ? 4 : 1);
    CHECK(!memcmp(expect.plane[component], got.plane[component], samples * 2),
          "fallback reconstruction of component %d", component);
  }

  /* Offset outside -128..128 */
  writer_start(&w);
  for (int k = 0; k < 4; k++) {
    int bad[6] = {0, 0, 0, k == 2 ? 200 : 0, 0, 0};
    writer_ctu(&w);
    put_fallback(&w, bad, 6);
  }
  h.row = 0;
  slot = make_slice(slice[0], &h, &w);
  CHECK(decode(slice[0], (size_t)slot, 0, NULL, &got, &info) == BLY_DEC_ERR_SYNTAX,
        "fallback offset 200 accepted");

  /* 4:0:0 fallback cost */
  writer_start(&w);
  for (int k = 0; k < 4; k++) {
    writer_ctu(&w);
    put_fallback(&w, offsets[0][k], 4);
  }
  h.tools = 0x00;
  slot = make_slice(slice[0], &h, &w);
  int status = bly_decode_slice_info(slice[0], (size_t)slot, NULL, got.plane[0], NULL, NULL,
                                     got.stride, &info);
  CHECK(status == BLY_DEC_OK && info.ctu_bound[3] == 42, "4:0:0 fallback: %s, bound %d",
        bly_decode_error_text(status), info.ctu_bound[3]);

  picture_free(&expect);
  picture_free(&got);
}

/* Normal slice: a DC CTU with one level, four 8x8 CUs with derived modes, a DC CTU and a
   fallback CTU, 10-bit 4:2:0 at QP 32. */
static int build_normal_slice(uint8_t *slice, header_t *h, writer_t *w, int mip) {
  writer_start(w);

  /* CTU 0 */
  writer_ctu(w);
  put_header_bins(w, 0);
  put_context(w, CTX_SPLIT16, 0);
  if (mip) {
    put_context(w, CTX_MIP + 2, 1);
    put_bypass(w, 1);
    put_bits(w, 7, 3);
  } else {
    if (h->tools & 1) put_context(w, CTX_MIP + 2, 0);
    put_context(w, CTX_MPM, 1);
    put_bits(w, 2, 2);
  }
  put_context(w, CTX_CHROMA_MODE, 0);
  put_context(w, CTX_CHROMA_CBF, 0);
  put_context(w, CTX_CHROMA_CBF + 1, 0);
  put_context(w, CTX_LUMA_CBF + 2, 1);
  if (h->tools & 2) put_context(w, CTX_MTS, 0);
  put_context(w, CTX_LAST_X + 6, 0);
  put_context(w, CTX_LAST_Y + 6, 0);
  put_context(w, CTX_GT1_LUMA, 1);
  put_context(w, CTX_PAR_LUMA, 1);
  put_context(w, CTX_GT3_LUMA, 1);
  put_rice(w, 0, 0);
  put_bypass(w, 0);

  /* CTU 1 */
  writer_ctu(w);
  put_header_bins(w, 3);
  put_context(w, CTX_SPLIT16, 1);
  for (int i = 0; i < 4; i++) put_context(w, CTX_SPLIT8, 0);
  if (h->tools & 1) put_context(w, CTX_MIP + 1, 0);
  put_context(w, CTX_MPM, 1);
  put_bypass(w, 0);
  if (h->tools & 1) put_context(w, CTX_MIP + 1, 0);
  put_context(w, CTX_MPM, 0);
  put_bits(w, 16, 5);
  if (h->tools & 1) put_context(w, CTX_MIP + 1, 0);
  put_context(w, CTX_MPM, 1);
  put_bits(w, 3, 2);
  if (h->tools & 1) put_context(w, CTX_MIP + 1, 0);
  put_context(w, CTX_MPM, 0);
  put_bits(w, 1, 5);
  put_context(w, CTX_CHROMA_MODE, 1);
  put_bits(w, 3, 2);
  put_context(w, CTX_CHROMA_CBF, 0);
  put_context(w, CTX_CHROMA_CBF + 1, 0);
  for (int i = 0; i < 4; i++) put_context(w, CTX_LUMA_CBF + 1, 0);

  /* CTU 2 */
  writer_ctu(w);
  put_header_bins(w, -3);
  put_context(w, CTX_SPLIT16, 0);
  if (h->tools & 1) put_context(w, CTX_MIP + 2, 0);
  put_context(w, CTX_MPM, 1);
  put_bits(w, 2, 2);
  put_context(w, CTX_CHROMA_MODE, 0);
  put_context(w, CTX_CHROMA_CBF, 0);
  put_context(w, CTX_CHROMA_CBF + 1, 0);
  put_context(w, CTX_LUMA_CBF + 2, 0);

  /* CTU 3 */
  writer_ctu(w);
  int offsets[6] = {1, -2, 3, -4, 5, -6};
  put_fallback(w, offsets, 6);

  return make_slice(slice, h, w);
}

static void test_normal_slice(void) {
  static writer_t w;
  static uint8_t slice[SLICE_BYTES];
  static uint8_t copy[SLICE_BYTES];
  picture_t got;
  bly_dec_info_t info;
  header_t h = {1, 99, 0, 32, 0x10, 1, 64, 16, 32, 32};

  picture_new(&got, 4, 1);
  int slot = build_normal_slice(slice, &h, &w, 0);
  int status = decode(slice, (size_t)slot, 0, NULL, &got, &info);
  CHECK(status == BLY_DEC_OK, "normal slice: %s at CTU %d", bly_decode_error_text(status),
        info.error_ctu);

  /* One level of 5 at QP 32 gives a flat residual of 8, and every later block predicts 520. */
  int wrong = 0;
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 48; x++) wrong += sample(&got, 0, x, y) != 520;
  CHECK(!wrong, "normal slice luma: %d samples differ from 520", wrong);
  wrong = 0;
  for (int c = 1; c < 3; c++)
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 24; x++) wrong += sample(&got, c, x, y) != 512;
  CHECK(!wrong, "normal slice chroma: %d samples differ from 512", wrong);
  CHECK(sample(&got, 0, 48, 0) == 520 + 8 && sample(&got, 0, 63, 15) == 520 - 4 * 8 &&
            sample(&got, 1, 24, 0) == 512 + 5 * 8 && sample(&got, 2, 31, 7) == 512 - 6 * 8,
        "fallback CTU after normal CTUs");
  CHECK(info.ctu_qp[0] == 32 && info.ctu_qp[1] == 35 && info.ctu_qp[2] == 32 &&
            info.ctu_qp[3] == -1 && info.fallbacks == 1,
        "QP sequence %d %d %d", info.ctu_qp[0], info.ctu_qp[1], info.ctu_qp[2]);
  int bits = 0;
  for (int k = 0; k < 4; k++) bits += info.ctu_bits[k];
  CHECK(bits == info.payload_bits && info.payload_bits == w.length - 9,
        "CTU bits add up to %d, payload %d, writer %d", bits, info.payload_bits, w.length - 9);

  /* MODE DERIVATION */
  bly_dec_parser_t *parser = calloc(1, sizeof(*parser));
  bly_dec_ctu_t *ctu = calloc(1, sizeof(*ctu));
  parser->bit_depth = 10;
  parser->chroma_420 = 1;
  parser->qp_max = 63;
  bly_dec_parser_slice_start(parser);
  bly_dec_coder_start(&parser->coder, slice + 32, (size_t)(slice[18] | slice[19] << 8));
  bly_dec_ctu_begin(&parser->coder);
  bly_dec_parse_ctu(parser, 0, ctu);
  CHECK(ctu->cu_count == 1 && ctu->cu[0].mode == MODE_DC && ctu->chroma_mode == MODE_DC &&
            ctu->cu[0].tu.level[0] == 5,
        "CTU 0 parse");
  bly_dec_ctu_begin(&parser->coder);
  bly_dec_parse_ctu(parser, 1, ctu);
  CHECK(ctu->cu_count == 4 && ctu->cu[0].mode == 0 && ctu->cu[1].mode == 18 &&
            ctu->cu[2].mode == 26 && ctu->cu[3].mode == 2 && ctu->chroma_mode == MODE_VER,
        "CTU 1 modes %d %d %d %d chroma %d", ctu->cu[0].mode, ctu->cu[1].mode, ctu->cu[2].mode,
        ctu->cu[3].mode, ctu->chroma_mode);
  free(parser);
  free(ctu);

  /* STRICT CHECKS */
  memcpy(copy, slice, (size_t)slot);
  copy[20] = 33;
  CHECK(decode(copy, (size_t)slot, 0, NULL, &got, &info) == BLY_DEC_ERR_SLICE_QP,
        "slice QP mismatch accepted");
  CHECK(decode(copy, (size_t)slot, 1, NULL, &got, &info) == BLY_DEC_OK,
        "relaxed decode refused slice QP mismatch");

  /* MALFORMED HEADERS */
  struct {
    int byte;
    int value;
    int expect;
    const char *name;
  } edits[] = {
      {0, 'b', BLY_DEC_ERR_SYNC, "sync"},
      {30, 2, BLY_DEC_ERR_HEADER, "version"},
      {31, 1, BLY_DEC_ERR_HEADER, "reserved byte"},
      {21, 0x30, BLY_DEC_ERR_HEADER, "tool flag bit 5"},
      {22, 3, BLY_DEC_ERR_HEADER, "bit depth code 3"},
      {22, 0x05, BLY_DEC_ERR_HEADER, "bit depth bit 2"},
      {23, 2, BLY_DEC_ERR_HEADER, "slice flag bit 1"},
      {24, 63, BLY_DEC_ERR_HEADER, "odd width"},
      {24, 62, BLY_DEC_ERR_HEADER, "width 62"},
      {26, 14, BLY_DEC_ERR_HEADER, "height 14"},
      {28, 15, BLY_DEC_ERR_HEADER, "bpp16 15"},
      {28, 49, BLY_DEC_ERR_HEADER, "bpp16 49"},
      {29, 64, BLY_DEC_ERR_HEADER, "base QP 64 at 10 bits"},
      {20, 64, BLY_DEC_ERR_HEADER, "slice QP 64 at 10 bits"},
      {16, 1, BLY_DEC_ERR_HEADER, "row beyond the height"},
      {19, 1, BLY_DEC_ERR_LENGTH, "payload over budget"},
  };
  for (size_t i = 0; i < sizeof(edits) / sizeof(edits[0]); i++) {
    memcpy(copy, slice, (size_t)slot);
    copy[edits[i].byte] = (uint8_t)edits[i].value;
    status = decode(copy, (size_t)slot, 0, NULL, &got, &info);
    CHECK(status == edits[i].expect, "%s: got %s", edits[i].name, bly_decode_error_text(status));
  }

  /* LENGTHS AND PADDING */
  int length = slice[18] | slice[19] << 8;
  CHECK(decode(slice, 31, 0, NULL, &got, &info) == BLY_DEC_ERR_SHORT, "31 bytes accepted");
  CHECK(decode(slice, (size_t)(32 + length - 1), 0, NULL, &got, &info) == BLY_DEC_ERR_SHORT,
        "payload cut by one byte accepted");
  CHECK(decode(slice, (size_t)(32 + length), 0, NULL, &got, &info) == BLY_DEC_OK,
        "header and payload without padding refused");
  memcpy(copy, slice, (size_t)slot);
  copy[slot] = 0;
  CHECK(decode(copy, (size_t)slot + 1, 0, NULL, &got, &info) == BLY_DEC_ERR_LENGTH,
        "slice longer than its slot accepted");
  memcpy(copy, slice, (size_t)slot);
  copy[18] = (uint8_t)(length + 1);
  CHECK(decode(copy, (size_t)slot, 0, NULL, &got, &info) == BLY_DEC_ERR_LENGTH,
        "payload length one too long accepted");
  memcpy(copy, slice, (size_t)slot);
  copy[slot - 1] = 0x01;
  CHECK(decode(copy, (size_t)slot, 0, NULL, &got, &info) == BLY_DEC_ERR_PADDING,
        "nonzero padding accepted");
  memcpy(copy, slice, (size_t)slot);
  copy[32 + length - 1] ^= 0x01;
  status = decode(copy, (size_t)slot, 0, NULL, &got, &info);
  CHECK(status != BLY_DEC_OK, "nonzero bit in the last payload byte accepted");

  memcpy(copy, slice, (size_t)slot);
  copy[32] = 0xFF;
  copy[33] |= 0x80;
  CHECK(decode(copy, (size_t)slot, 0, NULL, &got, &info) == BLY_DEC_ERR_SYNTAX,
        "first nine payload bits of 511 accepted");

  /* ARGUMENTS */
  CHECK(bly_decode_slice(slice, (size_t)slot, NULL, NULL, got.plane[1], got.plane[2], got.stride) ==
            BLY_DEC_ERR_ARGUMENT,
        "null luma accepted");
  CHECK(bly_decode_slice(slice, (size_t)slot, NULL, got.plane[0], NULL, got.plane[2], got.stride) ==
            BLY_DEC_ERR_ARGUMENT,
        "null Cb in 4:2:0 accepted");
  CHECK(bly_decode_slice(slice, (size_t)slot, NULL, got.plane[0], got.plane[1], got.plane[2], 48) ==
            BLY_DEC_ERR_ARGUMENT,
        "short stride accepted");
  CHECK(bly_decode_slice(NULL, 100, NULL, got.plane[0], got.plane[1], got.plane[2], got.stride) ==
            BLY_DEC_ERR_ARGUMENT,
        "null slice accepted");

  /* QP OUT OF RANGE */
  writer_start(&w);
  writer_ctu(&w);
  put_header_bins(&w, 40);
  for (int k = 1; k < 4; k++) {
    int zero[6] = {0};
    writer_ctu(&w);
    put_fallback(&w, zero, 6);
  }
  slot = make_slice(slice, &h, &w);
  status = decode(slice, (size_t)slot, 1, NULL, &got, &info);
  CHECK(status == BLY_DEC_ERR_SYNTAX && info.error_ctu == 0, "QP 72 at 10 bits: %s",
        bly_decode_error_text(status));

  picture_free(&got);
}

static void test_mip_slice(void) {
  static writer_t w;
  static uint8_t slice[SLICE_BYTES];
  static uint8_t table[BLY_DEC_MIP_TABLE_BYTES];
  picture_t got;
  bly_dec_info_t info;
  header_t h = {2, 0, 0, 32, 0x11, 1, 64, 16, 32, 32};

  picture_new(&got, 4, 1);
  int slot = build_normal_slice(slice, &h, &w, 1);
  int status = decode(slice, (size_t)slot, 0, NULL, &got, &info);
  CHECK(status == BLY_DEC_ERR_MIP_TABLE && info.error_ctu == 0, "MIP without a table: %s",
        bly_decode_error_text(status));

  /* With zero weights the prediction is the top-left average, 512 here. */
  status = decode(slice, (size_t)slot, 0, table, &got, &info);
  CHECK(status == BLY_DEC_OK, "MIP slice: %s", bly_decode_error_text(status));
  CHECK(sample(&got, 0, 0, 0) == 520 && sample(&got, 0, 15, 15) == 520, "MIP CTU samples");

  bly_dec_parser_t *parser = calloc(1, sizeof(*parser));
  bly_dec_ctu_t *ctu = calloc(1, sizeof(*ctu));
  parser->bit_depth = 10;
  parser->chroma_420 = 1;
  parser->mip_en = 1;
  parser->qp_max = 63;
  bly_dec_parser_slice_start(parser);
  bly_dec_coder_start(&parser->coder, slice + 32, (size_t)(slice[18] | slice[19] << 8));
  bly_dec_ctu_begin(&parser->coder);
  bly_dec_parse_ctu(parser, 0, ctu);
  CHECK(ctu->cu[0].mip && ctu->cu[0].transpose && ctu->cu[0].matrix == 5 &&
            ctu->chroma_mode == MODE_PLANAR,
        "MIP parse: mip %d transpose %d matrix %d chroma %d", ctu->cu[0].mip,
        ctu->cu[0].transpose, ctu->cu[0].matrix, ctu->chroma_mode);
  free(parser);
  free(ctu);
  picture_free(&got);
}

/* A 4x4 TU in flag mode with dependent quantization off. */
static void put_tu4(writer_t *w, const int *level) {
  static const int scan_x[16] = {0, 0, 1, 0, 1, 2, 0, 1, 2, 3, 1, 2, 3, 2, 3, 3};
  static const int scan_y[16] = {0, 1, 0, 2, 1, 0, 3, 2, 1, 0, 3, 2, 1, 3, 2, 3};
  int last = 15;
  while (!level[scan_y[last] * 4 + scan_x[last]]) last--;

  for (int axis = 0; axis < 2; axis++) {
    int value = axis ? scan_y[last] : scan_x[last];
    for (int n = 0; n < value; n++) put_context(w, (axis ? CTX_LAST_Y : CTX_LAST_X) + n, 1);
    if (value < 3) put_context(w, (axis ? CTX_LAST_Y : CTX_LAST_X) + value, 0);
  }

  int magnitude[16];
  for (int i = 0; i < 16; i++) magnitude[i] = abs(level[i]);
  for (int pass = 1; pass <= 3; pass++)
    for (int i = last; i >= 0; i--) {
      int x = scan_x[i];
      int y = scan_y[i];
      int a = magnitude[y * 4 + x];
      int sum = 0;
      int full = 0;
      int nonzero = 0;
      static const int dx[3] = {1, 0, 1};
      static const int dy[3] = {0, 1, 1};
      for (int j = 0; j < 3; j++) {
        if (x + dx[j] > 3 || y + dy[j] > 3) continue;
        int b = magnitude[(y + dy[j]) * 4 + x + dx[j]];
        sum += b < 4 ? b : 4 + (b & 1);
        full += b;
        nonzero += b != 0;
      }
      if (pass == 1) {
        int u = (sum + 1) / 2 < 2 ? (sum + 1) / 2 : 2;
        int g = sum - nonzero < 3 ? sum - nonzero : 3;
        int p = x + y < 2 ? 0 : x + y < 5 ? 1 : 2;
        if (i != last) put_context(w, CTX_SIG_LUMA + 3 * p + u, a != 0);
        if (!a) continue;
        put_context(w, CTX_GT1_LUMA + g, a > 1);
        if (a < 2) continue;
        put_context(w, CTX_PAR_LUMA + g, a & 1);
        put_context(w, CTX_GT3_LUMA + g, a > 3);
      } else if (pass == 2 && a > 3) {
        int parameter = full < 12 ? 0 : full < 24 ? 1 : full < 48 ? 2 : 3;
        put_rice(w, (unsigned)(a - 4) >> 1, parameter);
      } else if (pass == 3 && a) {
        put_bypass(w, level[y * 4 + x] < 0);
      }
    }
}

/* A CTU of sixteen 4x4 CUs with large levels whose bound breaks the commit rule while the payload
   still fits the budget, because the CTUs after it are cheaper than a fallback. */
static void test_commit_rule(void) {
  static writer_t w;
  static uint8_t slice[SLICE_BYTES];
  picture_t got;
  bly_dec_info_t info;
  header_t h = {3, 0, 0, 30, 0x10, 0, 128, 16, 16, 30};
  int full[16];
  int partial[16];

  for (int i = 0; i < 16; i++) {
    full[i] = i & 1 ? -32767 : 32767;
    partial[i] = i & 1 ? 1000 : -1000;
  }

  writer_start(&w);
  writer_ctu(&w);
  put_header_bins(&w, -2);
  put_context(&w, CTX_SPLIT16, 1);
  for (int i = 0; i < 4; i++) put_context(&w, CTX_SPLIT8, 1);
  for (int i = 0; i < 16; i++) {
    put_context(&w, CTX_MPM, 1);
    put_bypass(&w, 0);
  }
  put_context(&w, CTX_CHROMA_MODE, 0);
  put_context(&w, CTX_CHROMA_CBF, 0);
  put_context(&w, CTX_CHROMA_CBF + 1, 0);
  for (int i = 0; i < 16; i++) {
    put_context(&w, CTX_LUMA_CBF, i < 4);
    if (i < 4) put_tu4(&w, i < 3 ? full : partial);
  }
  for (int k = 1; k < 8; k++) {
    writer_ctu(&w);
    put_header_bins(&w, 0);
    put_context(&w, CTX_SPLIT16, 0);
    put_context(&w, CTX_MPM, 1);
    put_bits(&w, 2, 2);
    put_context(&w, CTX_CHROMA_MODE, 0);
    put_context(&w, CTX_CHROMA_CBF, 0);
    put_context(&w, CTX_CHROMA_CBF + 1, 0);
    put_context(&w, CTX_LUMA_CBF + 2, 0);
  }
  int slot = make_slice(slice, &h, &w);

  picture_new(&got, 8, 1);
  int status = decode(slice, (size_t)slot, 1, NULL, &got, &info);
  CHECK(status == BLY_DEC_OK, "heavy CTU, relaxed: %s at CTU %d", bly_decode_error_text(status),
        info.error_ctu);
  int limit = info.budget_bits - 7 * 60 - BLY_DEC_T_BITS;
  CHECK(info.ctu_bound[0] > limit, "heavy CTU bound %d does not exceed %d", info.ctu_bound[0],
        limit);
  CHECK(info.ctu_bits[0] <= info.ctu_bound[0], "bits %d over bound %d", info.ctu_bits[0],
        info.ctu_bound[0]);
  status = decode(slice, (size_t)slot, 0, NULL, &got, &info);
  CHECK(status == BLY_DEC_ERR_BUDGET && info.error_ctu == 0, "commit rule: %s at CTU %d",
        bly_decode_error_text(status), info.error_ctu);
  picture_free(&got);
}

/* CORRUPTION */
static uint32_t random_state = 12345;
static uint32_t next_random(void) {
  random_state = random_state * 1664525u + 1013904223u;
  return random_state >> 8;
}

static void test_corruption(void) {
  static writer_t w;
  static uint8_t slice[SLICE_BYTES];
  static uint8_t copy[SLICE_BYTES];
  static uint8_t table[BLY_DEC_MIP_TABLE_BYTES];
  picture_t got;
  bly_dec_info_t info;
  header_t h = {1, 99, 0, 32, 0x1F, 1, 64, 16, 32, 32};
  int rejected = 0;
  int trials = 3000;

  for (int i = 0; i < BLY_DEC_MIP_TABLE_BYTES; i++) table[i] = (uint8_t)next_random();
  picture_new(&got, 4, 1);
  int slot = build_normal_slice(slice, &h, &w, 1);
  int length = slice[18] | slice[19] << 8;
  int status = decode(slice, (size_t)slot, 0, table, &got, &info);
  CHECK(status == BLY_DEC_OK, "slice with every tool: %s", bly_decode_error_text(status));

  /* Flipped payload bits must never crash, and most must be caught. */
  for (int trial = 0; trial < trials; trial++) {
    memcpy(copy, slice, (size_t)slot);
    int flips = 1 + (int)(next_random() % 4);
    for (int i = 0; i < flips; i++) {
      int bit = (int)(next_random() % (uint32_t)(8 * length));
      copy[32 + bit / 8] ^= (uint8_t)(0x80 >> (bit % 8));
    }
    rejected += decode(copy, (size_t)slot, 0, table, &got, &info) != BLY_DEC_OK;
  }
  CHECK(rejected > trials / 2, "only %d of %d corrupted slices rejected", rejected, trials);
  printf("corrupted payloads rejected: %d of %d\n", rejected, trials);

  /* Random payloads of every length under a valid header. */
  for (int trial = 0; trial < trials; trial++) {
    memcpy(copy, slice, 32);
    int bytes = 1 + (int)(next_random() % (uint32_t)(slot - 32 - 8));
    copy[18] = (uint8_t)bytes;
    copy[19] = (uint8_t)(bytes >> 8);
    for (int i = 0; i < bytes; i++) copy[32 + i] = (uint8_t)next_random();
    decode(copy, (size_t)(32 + bytes), trial & 1, table, &got, &info);
  }
  picture_free(&got);
}

/* Real slices with flipped bits, for the sanitizer build. */
static void test_corrupted_files(int count, char **paths) {
  static uint8_t data[1 << 22];
  static uint8_t copy[1 << 16];
  static uint8_t table[BLY_DEC_MIP_TABLE_BYTES];
  bly_dec_info_t info;
  int trials = 0;
  int rejected = 0;

  if (!count) return;
  for (int file = 0; file < count; file++) {
    FILE *input = fopen(paths[file], "rb");
    CHECK(input != NULL, "cannot open %s", paths[file]);
    if (!input) continue;
    size_t size = fread(data, 1, sizeof(data), input);
    fclose(input);

    size_t offset = 0;
    picture_t picture = {0, {NULL, NULL, NULL}};
    while (offset + BLY_DEC_HEADER_BYTES <= size) {
      int status = bly_decode_header(data + offset, BLY_DEC_HEADER_BYTES, &info);
      size_t slot = (size_t)info.slot_bytes;
      if ((status && status != BLY_DEC_ERR_SHORT) || !slot || offset + slot > size ||
          slot > sizeof(copy)) {
        CHECK(0, "%s: unreadable slot at byte %zu", paths[file], offset);
        break;
      }
      if (!picture.stride) picture_new(&picture, info.ctus, (info.height + 15) / 16);
      int length = info.payload_bytes;
      for (int trial = 0; trial < 40 && length > 0; trial++) {
        memcpy(copy, data + offset, slot);
        int bit = (int)(next_random() % (uint32_t)(8 * length));
        copy[32 + bit / 8] ^= (uint8_t)(0x80 >> (bit % 8));
        rejected += decode(copy, slot, 0, table, &picture, &info) != BLY_DEC_OK;
        trials++;
      }
      offset += slot;
    }
    if (picture.stride) picture_free(&picture);
  }
  printf("corrupted file slices rejected: %d of %d\n", rejected, trials);
}

int main(int argc, char **argv) {
  bly_dec_tables_init();
  test_tables();
  test_kernels();
  test_fallback_slices();
  test_normal_slice();
  test_mip_slice();
  test_commit_rule();
  test_corruption();
  test_corrupted_files(argc - 1, argv + 1);
  printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
