#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_decoder.h"
#include "bly_model.h"

static uint32_t random_state = 0x9E3779B9u;

static uint32_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

typedef struct {
  int width;
  int height;
  int depth;
  int chroma_420;
  int bpp16;
  int base_qp;
  unsigned tools;
  int inter_row_en;
  int pattern;
} cross_case_t;

static int sample(const cross_case_t *test, int c, int x, int y) {
  int maximum = (1 << test->depth) - 1;
  switch (test->pattern) {
    case 0:
      return (int)(next_random() & (uint32_t)maximum);
    case 1:
      return ((x * 5 + y * 3 + c * 40) * (maximum + 1) / 400) % (maximum + 1);
    case 2:
      return (((x / 3) * 7919 + (y / 2) * 104729) % 7 < 3) ? maximum : maximum / 6;
    default:
      return (x * y + (int)(next_random() % 64)) & maximum;
  }
}

/* Encodes one frame with the model and decodes it with the C decoder */
static int cross_check(const cross_case_t *test, const uint8_t *table) {
  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = test->width;
  cfg.height = test->height;
  cfg.bit_depth = test->depth;
  cfg.chroma_420 = test->chroma_420;
  cfg.bpp16 = test->bpp16;
  cfg.base_qp = test->base_qp;
  cfg.tools = test->tools;
  cfg.tools_valid = 1;
  cfg.mip_en = (test->tools & BLY_MODEL_TOOL_MIP) != 0;
  cfg.mts_en = (test->tools & BLY_MODEL_TOOL_MTS) != 0;
  cfg.dq_en = (test->tools & BLY_MODEL_TOOL_DQ) != 0;
  cfg.inter_row_en = test->inter_row_en;
  cfg.mip_table = table;
  cfg.frame_number = 11;
  cfg.capture_time = 123456789;
  int columns = (test->width + 15) / 16;
  int rows = (test->height + 15) / 16;
  cfg.slot_offset = (columns + 4) * 448 + 64;

  int half = test->width / 2;
  uint16_t *planes[3];
  planes[0] = malloc((size_t)test->width * test->height * 2);
  planes[1] = malloc((size_t)half * (test->height / 2) * 2);
  planes[2] = malloc((size_t)half * (test->height / 2) * 2);
  for (int c = 0; c < 3; c++) {
    int w = c ? half : test->width;
    int h = c ? test->height / 2 : test->height;
    for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) planes[c][(size_t)y * w + x] = (uint16_t)sample(test, c, x, y);
  }

  long slot = bly_model_slot_bytes(&cfg);
  uint8_t *slices = calloc((size_t)slot * rows, 1);
  size_t *slice_bytes = calloc((size_t)rows, sizeof(size_t));
  size_t luma_samples = (size_t)columns * 16 * rows * 16;
  bly_model_trace_t trace;
  memset(&trace, 0, sizeof(trace));
  trace.ctus = calloc((size_t)rows * columns, sizeof(bly_model_ctu_t));
  uint16_t *decoded[3];
  for (int c = 0; c < 3; c++) {
    trace.recon[c] = calloc(c ? luma_samples / 4 : luma_samples, 2);
    decoded[c] = calloc(c ? luma_samples / 4 : luma_samples, 2);
  }
  int failures = 0;
  int result = bly_model_encode_frame_trace(&cfg, planes[0], planes[1], planes[2], slices,
                                            slice_bytes, rows, &trace);
  if (result != rows) failures++;

  /* Decode in row order into one picture */
  bly_dec_cfg_t decoder_cfg;
  memset(&decoder_cfg, 0, sizeof(decoder_cfg));
  decoder_cfg.mip_table = table;
  for (int row = 0; row < rows && !failures; row++) {
    bly_dec_info_t info;
    memset(&info, 0, sizeof(info));
    int status = bly_decode_slice_info(slices + (size_t)slot * row, (size_t)slot, &decoder_cfg,
                                       decoded[0], decoded[1], decoded[2], columns * 16, &info);
    if (status != BLY_DEC_OK) {
      printf("  row %d: decoder says %s at CTU %d\n", row, bly_decode_error_text(status),
             info.error_ctu);
      failures++;
      continue;
    }
    for (int k = 0; k < columns; k++) {
      const bly_model_ctu_t *ctu = &trace.ctus[(size_t)row * columns + k];
      int same = info.ctu_fallback[k] == ctu->fallback && info.ctu_bits[k] == (int)ctu->bits &&
                 info.ctu_qp[k] == (ctu->fallback ? info.ctu_qp[k] : ctu->qp);
      if (!ctu->fallback)
        same = same && info.ctu_bound[k] == (int)ctu->bound &&
               info.ctu_context_bins[k] == ctu->context_bins &&
               info.ctu_cycles[k] == ctu->coder_cycles;
      if (!same) {
        printf("  row %d CTU %d: fallback, bits, bound, bins or cycles differ\n", row, k);
        failures++;
      }
    }
  }
  int components = test->chroma_420 ? 3 : 1;
  for (int c = 0; c < components && !failures; c++)
    if (memcmp(decoded[c], trace.recon[c], (c ? luma_samples / 4 : luma_samples) * 2)) {
      printf("  component %d: decoded picture differs from the model's reconstruction\n", c);
      failures++;
    }

  for (int c = 0; c < 3; c++) {
    free(planes[c]);
    free(trace.recon[c]);
    free(decoded[c]);
  }
  free(trace.ctus);
  free(slices);
  free(slice_bytes);
  return failures;
}

int main(void) {
  static uint8_t table[BLY_MODEL_MIP_TABLE_BYTES];
  for (int i = 0; i < BLY_MODEL_MIP_TABLE_BYTES; i++) table[i] = (uint8_t)(next_random() % 61 - 30);

  /* Width, height, depth, 4:2:0, bpp16, QP', tools, row above, pattern */
  static const cross_case_t cases[] = {
      {64, 32, 8, 1, 32, 32, 0, 0, 1},
      {100, 34, 8, 1, 16, 26, 0, 1, 2},
      {256, 48, 10, 1, 48, 30, BLY_MODEL_TOOLS_ALL, 1, 3},
      {200, 40, 12, 0, 32, 50, BLY_MODEL_TOOLS_ALL, 1, 1},
      {128, 32, 12, 1, 48, 20, BLY_MODEL_TOOLS_ALL, 0, 0},
      {96, 32, 8, 1, 48, 18, BLY_MODEL_TOOL_SEARCH | BLY_MODEL_TOOL_MTS, 1, 2},
      {160, 32, 10, 1, 24, 40, BLY_MODEL_TOOL_DQ, 1, 3},
      {66, 18, 8, 0, 40, 38, BLY_MODEL_TOOL_SEARCH | BLY_MODEL_TOOL_MIP, 1, 2},
      {3840, 16, 10, 1, 32, 36, BLY_MODEL_TOOLS_ALL, 1, 3},
  };
  int failed = 0;
  int count = (int)(sizeof(cases) / sizeof(cases[0]));
  for (int i = 0; i < count; i++) {
    const cross_case_t *test = &cases[i];
    int failures = cross_check(test, table);
    printf("%s %dx%d, %d bits, %s, bpp16 %d, QP' %d, tools %u\n", failures ? "FAIL" : "ok  ",
           test->width, test->height, test->depth, test->chroma_420 ? "4:2:0" : "4:0:0",
           test->bpp16, test->base_qp, test->tools);
    failed += failures != 0;
  }
  printf("%d frames decoded, %d failed\n", count, failed);
  return failed ? 1 : 0;
}
