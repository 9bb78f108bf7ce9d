#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model.h"

static void usage(void) {
  fprintf(stderr,
          "usage: bly_venc_model [options] input output\n"
          "  input is a binary PGM (luma on top, Cb and Cr side by side below) or raw\n"
          "  16-bit little-endian planes (luma, Cb, Cr); output receives every slot\n"
          "  -w WIDTH -h HEIGHT    picture size, needed for raw input\n"
          "  -d DEPTH              8, 10 or 12 (raw input; PGM takes it from its maximum)\n"
          "  -m                    4:0:0\n"
          "  -b BPP16              target in sixteenths of a bit per pixel (32)\n"
          "  -q QP                 base QP' (32)\n"
          "  -o OFFSET             slot offset in cycles (smallest legal offset)\n"
          "  -t TOOLS              encoder tools: bit 0 search, 1 MIP, 2 MTS, 3 DQ, 4 decide on the\n"
          "                        first candidate only (8)\n"
          "  -M -T -D -I           enable MIP, MTS, dependent quantization, inter-row prediction\n"
          "  -W FILE               MIP table, 5,120 bytes\n"
          "  -n NUMBER -c TIME     frame number and capture time\n"
          "  -r FILE               reconstruction as raw 16-bit planes at the padded size\n"
          "  -x                    price the exhaustive decision of every CTU too\n"
          "  -v                    one line per CTU on stdout\n");
}

static int pgm_number(FILE *file) {
  int c = fgetc(file);
  while (c == '#' || c == ' ' || c == '\t' || c == '\n' || c == '\r') {
    if (c == '#')
      while (c != '\n' && c != EOF) c = fgetc(file);
    c = fgetc(file);
  }
  int value = 0;
  if (c < '0' || c > '9') return -1;
  while (c >= '0' && c <= '9') {
    value = value * 10 + (c - '0');
    c = fgetc(file);
  }
  return value;
}

static int read_sample(FILE *file, int wide) {
  int high = fgetc(file);
  if (high == EOF) return -1;
  if (!wide) return high;
  int low = fgetc(file);
  return low == EOF ? -1 : (high << 8) | low;
}

static int load_pgm(FILE *file, bly_model_cfg_t *cfg, uint16_t *planes[3]) {
  int width = pgm_number(file);
  int rows = pgm_number(file);
  int maximum = pgm_number(file);
  if (width <= 0 || rows <= 0 || rows % 3 != 0) return -1;
  cfg->width = width;
  cfg->height = rows * 2 / 3;
  cfg->bit_depth = maximum == 255 ? 8 : maximum == 1023 ? 10 : maximum == 4095 ? 12 : 0;
  if (cfg->bit_depth == 0) return -1;
  int half = width / 2;
  planes[0] = calloc((size_t)width * cfg->height, sizeof(uint16_t));
  planes[1] = calloc((size_t)half * (cfg->height / 2), sizeof(uint16_t));
  planes[2] = calloc((size_t)half * (cfg->height / 2), sizeof(uint16_t));
  for (int y = 0; y < rows; y++)
    for (int x = 0; x < width; x++) {
      int value = read_sample(file, maximum > 255);
      if (value < 0) return -1;
      if (y < cfg->height)
        planes[0][(size_t)y * width + x] = (uint16_t)value;
      else if (x < half)
        planes[1][(size_t)(y - cfg->height) * half + x] = (uint16_t)value;
      else if (x < 2 * half)
        planes[2][(size_t)(y - cfg->height) * half + x - half] = (uint16_t)value;
    }
  return 0;
}

static int load_raw(FILE *file, const bly_model_cfg_t *cfg, uint16_t *planes[3]) {
  size_t sizes[3] = {(size_t)cfg->width * cfg->height,
                     (size_t)(cfg->width / 2) * (cfg->height / 2),
                     (size_t)(cfg->width / 2) * (cfg->height / 2)};
  int components = cfg->chroma_420 ? 3 : 1;
  for (int c = 0; c < 3; c++) {
    planes[c] = calloc(sizes[c] ? sizes[c] : 1, sizeof(uint16_t));
    if (c >= components) continue;
    for (size_t i = 0; i < sizes[c]; i++) {
      int low = fgetc(file);
      int high = fgetc(file);
      if (high == EOF) return -1;
      planes[c][i] = (uint16_t)(low | high << 8);
    }
  }
  return 0;
}

int main(int argc, char **argv) {
  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.bit_depth = 8;
  cfg.chroma_420 = 1;
  cfg.bpp16 = 32;
  cfg.base_qp = 32;
  cfg.slot_offset = -1;
  const char *mip_path = NULL;
  const char *recon_path = NULL;
  int verbose = 0;

  /* Options */
  int arg = 1;
  for (; arg < argc && argv[arg][0] == '-' && argv[arg][1]; arg++) {
    char option = argv[arg][1];
    const char *value = arg + 1 < argc ? argv[arg + 1] : NULL;
    int takes_value = strchr("whdbqotWncr", option) != NULL;
    if (takes_value && !value) {
      usage();
      return 2;
    }
    switch (option) {
      case 'w': cfg.width = atoi(value); break;
      case 'h': cfg.height = atoi(value); break;
      case 'd': cfg.bit_depth = atoi(value); break;
      case 'b': cfg.bpp16 = atoi(value); break;
      case 'q': cfg.base_qp = atoi(value); break;
      case 'o': cfg.slot_offset = atoi(value); break;
      case 't':
        cfg.tools = (unsigned)strtoul(value, NULL, 0);
        cfg.tools_valid = 1;
        break;
      case 'W': mip_path = value; break;
      case 'n': cfg.frame_number = (uint32_t)strtoul(value, NULL, 0); break;
      case 'c': cfg.capture_time = strtoull(value, NULL, 0); break;
      case 'r': recon_path = value; break;
      case 'm': cfg.chroma_420 = 0; break;
      case 'M': cfg.mip_en = 1; break;
      case 'T': cfg.mts_en = 1; break;
      case 'D': cfg.dq_en = 1; break;
      case 'I': cfg.inter_row_en = 1; break;
      case 'v': verbose = 1; break;
      case 'x': cfg.exhaustive_reference = 1; break;
      default:
        usage();
        return 2;
    }
    if (takes_value) arg++;
  }
  if (argc - arg != 2) {
    usage();
    return 2;
  }

  /* Input */
  FILE *input = fopen(argv[arg], "rb");
  if (!input) {
    fprintf(stderr, "bly_venc_model: cannot open %s\n", argv[arg]);
    return 1;
  }
  uint16_t *planes[3] = {NULL, NULL, NULL};
  char magic[2] = {0, 0};
  int loaded;
  if (fread(magic, 1, 2, input) == 2 && magic[0] == 'P' && magic[1] == '5') {
    loaded = load_pgm(input, &cfg, planes);
  } else {
    rewind(input);
    loaded = load_raw(input, &cfg, planes);
  }
  fclose(input);
  if (loaded < 0) {
    fprintf(stderr, "bly_venc_model: %s is short or malformed\n", argv[arg]);
    return 1;
  }

  uint8_t *mip_table = NULL;
  if (mip_path) {
    FILE *file = fopen(mip_path, "rb");
    mip_table = calloc(BLY_MODEL_MIP_TABLE_BYTES, 1);
    size_t read = file ? fread(mip_table, 1, BLY_MODEL_MIP_TABLE_BYTES, file) : 0;
    if (read != BLY_MODEL_MIP_TABLE_BYTES) {
      fprintf(stderr, "bly_venc_model: cannot read the MIP table %s\n", mip_path);
      return 1;
    }
    fclose(file);
    cfg.mip_table = mip_table;
  }

  /* The smallest legal offset unless one is given */
  int columns = (cfg.width + 15) / 16;
  if (cfg.slot_offset < 0) cfg.slot_offset = (columns + 4) * 448 + 64;

  long slot = bly_model_slot_bytes(&cfg);
  if (slot < 0) {
    fprintf(stderr, "bly_venc_model: configuration refused (%ld)\n", slot);
    return 1;
  }

  /* Encode */
  int rows = (cfg.height + 15) / 16;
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
  if (result < 0) {
    fprintf(stderr, "bly_venc_model: model returned %d\n", result);
    return 1;
  }

  FILE *output = fopen(argv[arg + 1], "wb");
  if (!output || fwrite(slices, (size_t)slot, (size_t)result, output) != (size_t)result) {
    fprintf(stderr, "bly_venc_model: cannot write %s\n", argv[arg + 1]);
    return 1;
  }
  fclose(output);

  if (recon_path) {
    FILE *file = fopen(recon_path, "wb");
    int components = cfg.chroma_420 ? 3 : 1;
    for (int c = 0; file && c < components; c++) {
      size_t count = c ? luma_samples / 4 : luma_samples;
      for (size_t i = 0; i < count; i++) {
        fputc(trace.recon[c][i] & 0xFF, file);
        fputc(trace.recon[c][i] >> 8, file);
      }
    }
    if (file) fclose(file);
  }

  /* Report */
  long fallbacks = 0;
  long payload = 0;
  double cost_sum = 0;
  double reference_sum = 0;
  double price_sum = 0;
  double reference_price_sum = 0;
  for (int row = 0; row < result; row++) {
    payload += trace.payload_bytes[row];
    for (int k = 0; k < columns; k++) {
      const bly_model_ctu_t *ctu = &trace.ctus[(size_t)row * columns + k];
      fallbacks += ctu->fallback;
      cost_sum += (double)ctu->rd_sample_cost;
      reference_sum += (double)ctu->rd_sample_cost_exhaustive;
      price_sum += (double)ctu->rd_cost;
      reference_price_sum += (double)ctu->rd_cost_exhaustive;
      if (verbose)
        printf("row %d col %d qp %d fallback %d split %d %d%d%d%d chroma %d bits %u bound %u "
               "normal %u bins %d bypass %d cycles %d switch %d complexity %u\n",
               ctu->row, ctu->column, ctu->qp, ctu->fallback, ctu->split16, ctu->split8[0],
               ctu->split8[1], ctu->split8[2], ctu->split8[3], ctu->chroma_mode, ctu->bits,
               ctu->bound, ctu->normal_bound, ctu->context_bins, ctu->bypass_bins,
               ctu->coder_cycles, ctu->bypass_switch, ctu->complexity);
    }
  }
  long slice_budget = (long)cfg.bpp16 * columns * 16 / 8;
  long budget_bytes = slice_budget * result;
  long largest = 0;
  for (int row = 0; row < result; row++)
    if ((long)trace.payload_bytes[row] > largest) largest = trace.payload_bytes[row];
  printf("rows %d slot %ld bytes payload %ld of %ld bytes (%.1f%%) fallbacks %ld\n", result, slot,
         payload, budget_bytes, budget_bytes ? 100.0 * payload / budget_bytes : 0.0, fallbacks);
  printf("largest slice %ld of %ld bytes\n", largest, slice_budget);
  /* Both decision sets are chosen by decide's price and measured by their reconstruction error */
  if (cfg.exhaustive_reference && reference_sum > 0 && reference_price_sum > 0) {
    printf("RD cost of the decisions is %.2f%% above the exhaustive search (%.0f against %.0f)\n",
           100.0 * (cost_sum / reference_sum - 1.0), cost_sum, reference_sum);
    printf("decide's price of the decisions is %.2f%% above the exhaustive search's (%.0f and "
           "%.0f)\n",
           100.0 * (price_sum / reference_price_sum - 1.0), price_sum, reference_price_sum);
  }
  return 0;
}
