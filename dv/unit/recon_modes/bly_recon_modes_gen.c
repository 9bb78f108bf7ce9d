#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_decoder.h"
#include "bly_model.h"
#include "bly_model_int.h"

#define CTU_SIZE 16
#define CHROMA_SIZE 8
#define STORE_CONTEXTS 128
#define TABLE_WORDS (BLY_MODEL_MIP_TABLE_BYTES / 4)
#define COMP_Y 0
#define COMP_CB 1
#define COMP_CR 2

enum { SIZES_ALL, SIZES_SPLIT4, SIZES_LARGE };

/* RANDOM NUMBERS */
static uint64_t random_state;

static uint32_t next_random(void) {
  random_state += 0x9E3779B97F4A7C15ull;
  uint64_t z = random_state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return (uint32_t)((z ^ (z >> 31)) >> 32);
}

static int draw(int low, int high) { return low + (int)(next_random() % (uint32_t)(high - low + 1)); }

static int chance(int percent) { return (int)(next_random() % 100) < percent; }

/* MIP TABLE */
static uint8_t table[BLY_MODEL_MIP_TABLE_BYTES];

static int load_table(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char line[256];
  int words = 0;
  while (fgets(line, sizeof(line), file)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    unsigned long word;
    if (sscanf(line, "%lx", &word) != 1 || words == TABLE_WORDS) {
      fclose(file);
      return -1;
    }
    for (int byte = 0; byte < 4; byte++) table[4 * words + byte] = (uint8_t)(word >> (8 * byte));
    words++;
  }
  fclose(file);
  return words == TABLE_WORDS ? 0 : -1;
}

/* STIMULUS */
static void texture(uint16_t *out, int count, int stride, int bits) {
  int top = (1 << bits) - 1;
  int kind = draw(0, 4);
  if (kind == 0) {
    for (int i = 0; i < count; i++) out[i] = (uint16_t)draw(0, top);
  } else if (kind == 1) {
    for (int i = 0; i < count; i++) out[i] = (uint16_t)(chance(50) ? top : 0);
  } else if (kind == 2) {
    int value = draw(0, top);
    for (int i = 0; i < count; i++) out[i] = (uint16_t)value;
  } else if (kind == 3) {
    double angle = draw(0, 179) * M_PI / 180.0;
    int low = draw(0, top), high = draw(0, top);
    for (int i = 0; i < count; i++) {
      double side = (i % stride) * cos(angle) + (i / stride) * sin(angle);
      out[i] = (uint16_t)(side > stride / 2.0 ? high : low);
    }
  } else {
    int start = draw(0, top), slope_x = draw(-40, 40), slope_y = draw(-40, 40);
    for (int i = 0; i < count; i++) {
      int value = start + slope_x * (i % stride) + slope_y * (i / stride);
      out[i] = (uint16_t)(value < 0 ? 0 : value > top ? top : value);
    }
  }
}

/* Equal states make many trellis ties, so a fifth of the snapshots are flat */
static void snapshot(uint8_t *states) {
  int kind = draw(0, 9);
  int value = kind == 0 ? draw(0, 127) : chance(50) ? 127 : 0;
  for (int i = 0; i < STORE_CONTEXTS; i++) states[i] = (uint8_t)(kind < 2 ? value : draw(0, 127));
}

static int mip_matrices(int size) { return size == 4 ? 16 : size == 8 ? 8 : 6; }

/* Angular draws favour the pure directions and the ends of the range */
static uint8_t luma_mode(int size, int mip_en) {
  static const int marked[] = {2, 10, 18, 26, 34, 3, 33, 9, 11, 25, 27};
  int kind = draw(0, 99);
  if (mip_en && kind < 30) {
    int code = MODE_MIP | draw(0, mip_matrices(size) - 1);
    return (uint8_t)(chance(50) ? code | MODE_TRANSPOSE : code);
  }
  if (kind < 42) return 0;
  if (kind < 52) return 1;
  if (kind < 67) return (uint8_t)marked[draw(0, (int)(sizeof(marked) / sizeof(marked[0])) - 1)];
  return (uint8_t)draw(2, 34);
}

static int cu_size_at(int split16, int split8, int block) {
  if (!split16) return 16;
  return (split8 >> (block / 4)) & 1 ? 4 : 8;
}

static void draw_decision(bly_model_recon_in_t *in, int sizes, int mip_en) {
  int shape = draw(0, 99);
  in->split16 = shape >= 20;
  in->split8 = shape >= 60 ? 0xF : draw(0, 15);
  if (sizes == SIZES_SPLIT4) {
    in->split16 = 1;
    in->split8 = 0xF;
  } else if (sizes == SIZES_LARGE) {
    in->split8 = 0;
  }
  if (!in->split16) in->split8 = 0;
  memset(in->luma_mode, 0, sizeof(in->luma_mode));
  memset(in->mts_index, 0, sizeof(in->mts_index));
  for (int block = 0; block < 16; block++) {
    int size = cu_size_at(in->split16, in->split8, block);
    int first = size == 16 ? 0 : size == 8 ? block & ~3 : block;
    if (block != first) continue;
    in->luma_mode[block] = luma_mode(size, mip_en);
    in->mts_index[block] = (uint8_t)(in->mts_en ? draw(0, 4) : 0);
  }
  in->chroma_mode = draw(0, 4);
}

/* VECTOR FILE */
typedef struct {
  int gap;
  int ctx;
  int row;
  int column;
  int first_column;
  int depth_code;
  int mip_en;
  int fallback;
  int offset;
  uint8_t states[STORE_CONTEXTS];
  bly_model_recon_in_t in;
  bly_model_recon_out_t out;
  uint16_t committed[3][256];
} ctu_t;

static void line(FILE *out, const int *values, int count) {
  for (int i = 0; i < count; i++) fprintf(out, i ? " %x" : "%x", values[i] & 0xFFFF);
  fputc('\n', out);
}

static int z_index(int x, int y) {
  int bx = x / 4, by = y / 4;
  return ((by >> 1) << 3) | ((bx >> 1) << 2) | ((by & 1) << 1) | (bx & 1);
}

/* Raw references of a luma TU before substitution, availability decided per four samples */
static void write_refs(FILE *out, const ctu_t *ctu, int x0, int y0, int size) {
  const bly_model_recon_in_t *in = &ctu->in;
  const uint16_t *recon = ctu->out.luma;
  int own = z_index(x0, y0);
  int above[32], above_ok[32], left[32], left_ok[32];
  for (int i = 0; i < 32; i++) {
    int x = x0 + i, value = 0, ok = 0;
    if (y0 == 0) {
      if (x < 32) value = in->above_luma[16 + x];
      ok = in->above_available && (x < 16 || (x < 32 && !in->last_column));
    } else if (x < 16) {
      value = recon[(y0 - 1) * 16 + x];
      ok = i < size || z_index(x, y0 - 1) < own;
    }
    above[i] = value;
    above_ok[i] = ok && i < 2 * size;
  }
  for (int i = 0; i < 32; i++) {
    int y = y0 + i, value = 0, ok = 0;
    if (y < 16) {
      if (x0 == 0) {
        value = in->left_luma[y];
        ok = in->left_available;
      } else {
        value = recon[y * 16 + x0 - 1];
        ok = i < size || z_index(x0 - 1, y) < own;
      }
    }
    left[i] = value;
    left_ok[i] = ok && i < 2 * size;
  }
  for (int i = 31; i >= 0; i--) {
    above_ok[i] = above_ok[i - i % 4];
    left_ok[i] = left_ok[i - i % 4];
  }
  int corner, corner_ok;
  if (x0 == 0 && y0 == 0) {
    corner = in->above_luma[15];
    corner_ok = in->above_available && in->left_available;
  } else if (x0 == 0) {
    corner = in->left_luma[y0 - 1];
    corner_ok = in->left_available;
  } else if (y0 == 0) {
    corner = in->above_luma[16 + x0 - 1];
    corner_ok = in->above_available;
  } else {
    corner = recon[(y0 - 1) * 16 + x0 - 1];
    corner_ok = 1;
  }
  int values[5 + 4 * 32] = {x0, y0, size == 4 ? 0 : size == 8 ? 1 : 2, corner_ok, corner};
  for (int i = 0; i < 32; i++) {
    values[5 + i] = above[i];
    values[37 + i] = above_ok[i];
    values[69 + i] = left[i];
    values[101 + i] = left_ok[i];
  }
  line(out, values, 5 + 4 * 32);
}

static int luma_tus(const bly_model_recon_in_t *in, int tus[16][3]) {
  int count = 0;
  for (int block = 0; block < 16; block++) {
    int size = cu_size_at(in->split16, in->split8, block);
    int first = size == 16 ? 0 : size == 8 ? block & ~3 : block;
    if (block != first) continue;
    int x = 0, y = 0;
    for (int bit = 0; bit < 2; bit++) {
      x |= ((block >> (2 * bit)) & 1) << bit;
      y |= ((block >> (2 * bit + 1)) & 1) << bit;
    }
    tus[count][0] = 4 * x;
    tus[count][1] = 4 * y;
    tus[count][2] = size;
    count++;
  }
  return count;
}

static void write_ctu(FILE *out, const ctu_t *ctu) {
  const bly_model_recon_in_t *in = &ctu->in;
  int depth = ctu->depth_code;
  int header[18] = {ctu->gap,         ctu->ctx,       ctu->row,        ctu->column,
                    in->qp,           ctu->first_column, in->last_column, in->above_available,
                    in->left_available, depth,        in->chroma_420,  in->split16,
                    in->split8,       in->chroma_mode, ctu->fallback,  0,
                    in->dq_en,        ctu->offset};
  line(out, header, 18);
  int modes[34] = {ctu->mip_en, in->mts_en};
  for (int b = 0; b < 16; b++) {
    modes[2 + b] = in->luma_mode[b];
    modes[18 + b] = in->mts_index[b];
  }
  line(out, modes, 34);
  int values[256];
  for (int i = 0; i < STORE_CONTEXTS; i++) values[i] = ctu->states[i];
  line(out, values, STORE_CONTEXTS);
  for (int i = 0; i < 256; i++) values[i] = in->original_luma[i];
  line(out, values, 256);
  for (int i = 0; i < 64; i++) values[i] = in->original_cb[i];
  line(out, values, 64);
  for (int i = 0; i < 64; i++) values[i] = in->original_cr[i];
  line(out, values, 64);
  int above[96];
  for (int i = 0; i < 48; i++) above[i] = in->above_luma[i];
  for (int i = 0; i < 24; i++) {
    above[48 + i] = in->above_cb[i];
    above[72 + i] = in->above_cr[i];
  }
  line(out, above, 96);

  /* Level rows, then TU notices in coding order: Cb, Cr, luma in z-order */
  int tus[16][3];
  int count = luma_tus(in, tus);
  int chroma_tus = in->chroma_420 ? 2 : 0;
  int rows = chroma_tus * CHROMA_SIZE;
  for (int t = 0; t < count; t++) rows += tus[t][2];
  fprintf(out, "%x\n", rows);
  for (int c = 1; c <= chroma_tus; c++) {
    const int32_t *levels = c == 1 ? ctu->out.levels_cb : ctu->out.levels_cr;
    for (int y = 0; y < CHROMA_SIZE; y++) {
      int row[20] = {c, y, 0, 1};
      for (int x = 0; x < CHROMA_SIZE; x++) row[4 + x] = levels[y * CHROMA_SIZE + x];
      line(out, row, 20);
    }
  }
  for (int t = 0; t < count; t++) {
    int x0 = tus[t][0], y0 = tus[t][1], size = tus[t][2];
    for (int y = 0; y < size; y++) {
      int row[20] = {COMP_Y, y0 + y, x0, size == 4 ? 0 : size == 8 ? 1 : 2};
      for (int x = 0; x < size; x++) row[4 + x] = ctu->out.levels_luma[(y0 + y) * 16 + x0 + x];
      line(out, row, 20);
    }
  }
  fprintf(out, "%x\n", count + chroma_tus);
  for (int c = 1; c <= chroma_tus; c++) {
    int notice[5] = {c, 0, 0, 1, 0};
    line(out, notice, 5);
  }
  for (int t = 0; t < count; t++) {
    int size = tus[t][2];
    int block = z_index(tus[t][0], tus[t][1]);
    int notice[5] = {COMP_Y, tus[t][0], tus[t][1], size == 4 ? 0 : size == 8 ? 1 : 2,
                     in->mts_en ? in->mts_index[block] : 0};
    line(out, notice, 5);
  }
  line(out, ctu->out.fallback_offset, 6);

  int recon[384];
  for (int i = 0; i < 256; i++) recon[i] = ctu->committed[0][i];
  for (int i = 0; i < 64; i++) {
    recon[256 + i] = ctu->committed[1][i];
    recon[320 + i] = ctu->committed[2][i];
  }
  line(out, recon, 384);

  fprintf(out, "%x\n", count);
  for (int t = 0; t < count; t++) write_refs(out, ctu, tus[t][0], tus[t][1], tus[t][2]);
}

/* DRAWS */
typedef struct {
  int rows;
  int width;
  int sizes;
  int monochrome;
  int dq;
  int dc_only;
  int no_mip;
  int directed;
} draw_options_t;

/* DIRECTED CTUS */
enum { DIRECTED_EDGE, DIRECTED_FULL_SCALE, DIRECTED_MIP };

typedef struct {
  int bits;
  int above_available;
  int dq_en;
  int mip_en;
  int kind;
} directed_row_t;

/* Every row is four CTUs wide, so columns 0 and 3 sit at the picture edges. Row 1 opens with the
   full-scale DC block whose inverse row pass leaves the sample range. */
static const directed_row_t directed_rows[] = {
    {12, 0, 0, 0, DIRECTED_EDGE},       {12, 1, 0, 0, DIRECTED_EDGE},
    {10, 0, 1, 0, DIRECTED_EDGE},       {8, 1, 1, 0, DIRECTED_EDGE},
    {12, 1, 0, 0, DIRECTED_FULL_SCALE}, {12, 1, 1, 0, DIRECTED_FULL_SCALE},
    {12, 0, 0, 0, DIRECTED_FULL_SCALE}, {10, 1, 0, 1, DIRECTED_MIP},
    {8, 1, 1, 1, DIRECTED_MIP},
};

#define DIRECTED_ROWS ((int)(sizeof(directed_rows) / sizeof(directed_rows[0])))
#define DIRECTED_WIDTH 4

static void directed_split4(bly_model_recon_in_t *in) {
  in->split16 = 1;
  in->split8 = 0xF;
  memset(in->luma_mode, 0, sizeof(in->luma_mode));
  memset(in->mts_index, 0, sizeof(in->mts_index));
}

static void full_scale(uint16_t *out, int count, int bits) {
  for (int i = 0; i < count; i++) out[i] = (uint16_t)(chance(50) ? (1 << bits) - 1 : 0);
}

/* Modes 10 to 26 read the above-left corner, 17 to 19 most directly */
static void directed_edge(bly_model_recon_in_t *in, int row, int column) {
  static const int corner_modes[] = {18, 17, 19, 10, 26, 14, 22, 11, 25};
  static const int block0_modes[] = {18, 17, 19, 18};
  directed_split4(in);
  for (int b = 0; b < 16; b++) {
    int mode = corner_modes[(b + column + row) % (int)(sizeof(corner_modes) / sizeof(corner_modes[0]))];
    in->luma_mode[b] = (uint8_t)(chance(25) ? draw(10, 26) : mode);
    in->mts_index[b] = (uint8_t)((b + row) % 5);
  }
  in->luma_mode[0] = (uint8_t)block0_modes[(column + row) % 4];
}

/* QP' 75 with a flat prediction of 3072 from the row above. Sample (3, 0) of block 0 gets a
   residual far above 4095, so a reconstruction add narrower than the residual wraps. */
static void directed_wide_residual(bly_model_recon_in_t *in) {
  static const uint16_t block0[16] = {4095, 0,    4095, 4095, 4095, 4095, 4095, 4095,
                                      0,    4095, 4095, 0,    0,    0,    4095, 4095};
  in->qp = 75;
  in->dq_en = 0;
  for (int b = 0; b < 16; b++) in->luma_mode[b] = 1;
  in->mts_index[0] = 0;
  for (int y = 0; y < 4; y++)
    for (int x = 0; x < 4; x++) in->original_luma[y * 16 + x] = block0[y * 4 + x];
  for (int x = 16; x < 48; x++) in->above_luma[x] = 3072;
}

static void print_wide_residual(const bly_model_recon_in_t *in, const bly_model_recon_out_t *out) {
  int32_t residual[16], coefficients[16], levels[16], dequantized[16], rebuilt[16];
  for (int y = 0; y < 4; y++)
    for (int x = 0; x < 4; x++) residual[y * 4 + x] = in->original_luma[y * 16 + x] - 3072;
  bly_forward(4, 0, residual, coefficients, in->bit_depth);
  bly_quant_scalar(4, in->qp, in->bit_depth, coefficients, levels);
  bly_dequant(4, in->qp, in->bit_depth, 0, levels, dequantized);
  bly_inverse(4, 0, dequantized, rebuilt, in->bit_depth);
  printf("wide residual block: r(3, 0) = %d on a flat prediction of 3072, model sample %d, "
         "DC level %d here and %d in the model\n",
         rebuilt[3], out->luma[3], levels[0], out->levels_luma[0]);
}

/* Quadrant 0 is one 8x8 MIP CU and quadrant 1 always holds 4x4 MIP CUs, so both readers of the
   table port work in the window of quadrant 0. */
static void directed_mip(bly_model_recon_in_t *in, int column) {
  static const int split8[DIRECTED_WIDTH] = {0x2, 0xA, 0x6, 0xE};
  in->split16 = 1;
  in->split8 = split8[column];
  memset(in->luma_mode, 0, sizeof(in->luma_mode));
  memset(in->mts_index, 0, sizeof(in->mts_index));
  for (int b = 0; b < 16; b++) {
    int size = cu_size_at(1, in->split8, b);
    if (size == 8 && (b & 3)) continue;
    int code = MODE_MIP | draw(0, mip_matrices(size) - 1);
    in->luma_mode[b] = (uint8_t)(chance(50) ? code | MODE_TRANSPOSE : code);
    in->mts_index[b] = (uint8_t)draw(0, 4);
  }
}

static int write_vectors(const draw_options_t *options, const char *path) {
  FILE *out = fopen(path, "w");
  if (!out) return -1;
  int total = options->rows * options->width;
  ctu_t *ctus = calloc((size_t)total, sizeof(ctu_t));
  fprintf(out, "%x\n", total);
  int words[TABLE_WORDS];
  for (int w = 0; w < TABLE_WORDS; w++)
    words[w] = table[4 * w] | table[4 * w + 1] << 8 | table[4 * w + 2] << 16 |
               (int)((unsigned)table[4 * w + 3] << 24);
  for (int w = 0; w < TABLE_WORDS; w++) fprintf(out, w ? " %x" : "%x", (unsigned)words[w]);
  fputc('\n', out);

  for (int row = 0; row < options->rows; row++) {
    int depth_code = row % 3;
    int bits = 8 + 2 * depth_code;
    int chroma_420 = !options->monochrome && chance(75);
    int above_available = row > 0 && chance(70);
    int gap = row == 0 ? 0 : draw(0, 2);
    int mip_en = !options->dc_only && !options->no_mip && chance(75);
    int mts_en = !options->dc_only && chance(75);
    int dq_en = options->dq >= 0 ? options->dq : chance(50);
    const directed_row_t *directed = options->directed ? &directed_rows[row] : NULL;
    if (directed) {
      depth_code = (directed->bits - 8) / 2;
      bits = directed->bits;
      above_available = directed->above_available;
      mip_en = directed->mip_en;
      mts_en = 1;
      dq_en = directed->dq_en;
    }
    for (int column = 0; column < options->width; column++) {
      ctu_t *ctu = &ctus[row * options->width + column];
      bly_model_recon_in_t *in = &ctu->in;
      ctu->row = row;
      ctu->column = column;
      ctu->ctx = row & 1;
      ctu->depth_code = depth_code;
      ctu->mip_en = mip_en;
      ctu->first_column = column == 0;
      ctu->gap = column == 0 ? gap : 0;
      ctu->offset = column == 0 && row > 0 ? draw(0, 447) : 0;
      ctu->fallback = chance(20);
      in->bit_depth = bits;
      in->chroma_420 = chroma_420;
      in->mts_en = mts_en;
      in->dq_en = dq_en;
      in->mip_table = table;
      int qp_max = 51 + 6 * (bits - 8);
      in->qp = chance(25) ? (chance(50) ? 0 : qp_max) : draw(0, qp_max);
      in->above_available = above_available;
      in->left_available = column > 0;
      in->last_column = column == options->width - 1;
      draw_decision(in, options->sizes, mip_en);
      if (row == 0 && column == 0 && options->sizes != SIZES_LARGE) {
        in->split16 = 1;
        in->split8 = 0xF;
        draw_decision(in, SIZES_SPLIT4, mip_en);
      }
      if (options->dc_only) {
        memset(in->luma_mode, 1, sizeof(in->luma_mode));
        in->chroma_mode = chance(50) ? 1 : 4;
      }
      snapshot(ctu->states);
      memcpy(in->snapshot, ctu->states, sizeof(in->snapshot));

      texture(in->original_luma, 256, 16, bits);
      texture(in->original_cb, 64, 8, bits);
      texture(in->original_cr, 64, 8, bits);
      texture(in->above_luma, 48, 48, bits);
      texture(in->above_cb, 24, 24, bits);
      texture(in->above_cr, 24, 24, bits);
      if (directed) {
        ctu->fallback = 0;
        if (directed->kind == DIRECTED_EDGE) {
          directed_edge(in, row, column);
          if (row == 1 && column == 0) directed_wide_residual(in);
        } else if (directed->kind == DIRECTED_FULL_SCALE) {
          directed_split4(in);
          in->qp = 75;
          for (int b = 0; b < 16; b++) {
            in->luma_mode[b] = luma_mode(4, 0);
            in->mts_index[b] = (uint8_t)((b + column) % 5);
          }
          full_scale(in->original_luma, 256, bits);
          full_scale(in->original_cb, 64, bits);
          full_scale(in->original_cr, 64, bits);
          full_scale(in->above_luma, 48, bits);
        } else {
          directed_mip(in, column);
        }
      }
      if (!above_available) {
        memset(in->above_luma, 0, sizeof(in->above_luma));
        memset(in->above_cb, 0, sizeof(in->above_cb));
        memset(in->above_cr, 0, sizeof(in->above_cr));
      } else if (in->last_column) {
        memset(&in->above_luma[32], 0, 16 * sizeof(uint16_t));
        memset(&in->above_cb[16], 0, 8 * sizeof(uint16_t));
        memset(&in->above_cr[16], 0, 8 * sizeof(uint16_t));
      }
      if (column == 0) {
        memset(in->above_luma, 0, 16 * sizeof(uint16_t));
        memset(in->above_cb, 0, 8 * sizeof(uint16_t));
        memset(in->above_cr, 0, 8 * sizeof(uint16_t));
      } else {
        const ctu_t *left = ctu - 1;
        for (int y = 0; y < 16; y++) in->left_luma[y] = left->committed[0][y * 16 + 15];
        for (int y = 0; y < 8; y++) {
          in->left_cb[y] = left->committed[1][y * 8 + 7];
          in->left_cr[y] = left->committed[2][y * 8 + 7];
        }
      }

      if (bly_model_reconstruct_ctu(in, &ctu->out) != 0) {
        fprintf(stderr, "row %d column %d: record refused by the model\n", row, column);
        fclose(out);
        free(ctus);
        return -1;
      }
      memcpy(ctu->committed[0], ctu->fallback ? ctu->out.fallback_luma : ctu->out.luma,
             sizeof(ctu->committed[0]));
      memcpy(ctu->committed[1], ctu->fallback ? ctu->out.fallback_cb : ctu->out.cb,
             64 * sizeof(uint16_t));
      memcpy(ctu->committed[2], ctu->fallback ? ctu->out.fallback_cr : ctu->out.cr,
             64 * sizeof(uint16_t));
      if (directed && row == 1 && column == 0) print_wide_residual(in, &ctu->out);
      write_ctu(out, ctu);
    }
  }
  free(ctus);
  return fclose(out);
}

/* DECODER CROSS CHECK */
/* A picture is coded by the model with random decisions in place of decide's, decoded by the C
   decoder, and every CTU is rebuilt by the entry from the decoded neighbours. */
typedef struct {
  int width;
  int height;
  int bit_depth;
  int chroma_420;
  int mts_en;
  int dq_en;
  int inter_row_en;
  int sizes;
  int base_qp;
} cross_case_t;

static int cross_check(const cross_case_t *test) {
  int columns = test->width / 16, rows = test->height / 16;
  int half = test->width / 2;
  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = test->width;
  cfg.height = test->height;
  cfg.bit_depth = test->bit_depth;
  cfg.chroma_420 = test->chroma_420;
  cfg.bpp16 = 48;
  cfg.base_qp = test->base_qp;
  cfg.mip_en = 1;
  cfg.mts_en = test->mts_en;
  cfg.dq_en = test->dq_en;
  cfg.inter_row_en = test->inter_row_en;
  cfg.tools = BLY_MODEL_TOOLS_ALL;
  cfg.tools_valid = 1;
  cfg.mip_table = table;
  cfg.slot_offset = (columns + 4) * 448 + 64;

  uint16_t *planes[3];
  planes[0] = calloc((size_t)test->width * test->height, 2);
  planes[1] = calloc((size_t)half * (test->height / 2), 2);
  planes[2] = calloc((size_t)half * (test->height / 2), 2);
  for (int row = 0; row < rows; row++)
    for (int column = 0; column < columns; column++) {
      uint16_t block[256];
      texture(block, 256, 16, test->bit_depth);
      for (int y = 0; y < 16; y++)
        memcpy(&planes[0][(size_t)(row * 16 + y) * test->width + column * 16], &block[y * 16], 32);
      for (int c = 1; c <= 2; c++) {
        texture(block, 64, 8, test->bit_depth);
        for (int y = 0; y < 8; y++)
          memcpy(&planes[c][(size_t)(row * 8 + y) * half + column * 8], &block[y * 8], 16);
      }
    }
  bly_model_ctu_t *forced = calloc((size_t)rows * columns, sizeof(bly_model_ctu_t));
  for (int k = 0; k < rows * columns; k++) {
    bly_model_recon_in_t draw_in;
    memset(&draw_in, 0, sizeof(draw_in));
    draw_in.mts_en = test->mts_en;
    draw_decision(&draw_in, test->sizes, 1);
    forced[k].split16 = draw_in.split16;
    for (int q = 0; q < 4; q++) forced[k].split8[q] = (draw_in.split8 >> q) & 1;
    memcpy(forced[k].luma_mode, draw_in.luma_mode, 16);
    memcpy(forced[k].mts_index, draw_in.mts_index, 16);
    forced[k].chroma_mode = draw_in.chroma_mode;
  }
  cfg.forced = forced;

  long slot = bly_model_slot_bytes(&cfg);
  uint8_t *slices = calloc((size_t)slot * rows, 1);
  size_t *slice_bytes = calloc((size_t)rows, sizeof(size_t));
  bly_model_trace_t trace;
  memset(&trace, 0, sizeof(trace));
  trace.ctus = calloc((size_t)rows * columns, sizeof(bly_model_ctu_t));
  uint16_t *decoded[3];
  for (int c = 0; c < 3; c++) decoded[c] = calloc((size_t)test->width * test->height, 2);
  int failures = 0, checked = 0, fallbacks = 0;
  if (bly_model_encode_frame_trace(&cfg, planes[0], planes[1], planes[2], slices, slice_bytes,
                                   rows, &trace) != rows) {
    printf("  the model refused the picture\n");
    failures++;
  }
  bly_dec_cfg_t decoder_cfg;
  memset(&decoder_cfg, 0, sizeof(decoder_cfg));
  decoder_cfg.mip_table = table;
  for (int row = 0; row < rows && !failures; row++) {
    int status = bly_decode_slice(slices + (size_t)slot * row, (size_t)slot, &decoder_cfg,
                                  decoded[0], decoded[1], decoded[2], test->width);
    if (status != BLY_DEC_OK) {
      printf("  row %d: decoder says %s\n", row, bly_decode_error_text(status));
      failures++;
    }
  }

  for (int row = 0; row < rows && !failures; row++)
    for (int column = 0; column < columns; column++) {
      const bly_model_ctu_t *record = &trace.ctus[row * columns + column];
      static bly_model_recon_in_t in;
      static bly_model_recon_out_t out;
      memset(&in, 0, sizeof(in));
      in.bit_depth = test->bit_depth;
      in.chroma_420 = test->chroma_420;
      in.mts_en = test->mts_en;
      in.dq_en = test->dq_en;
      in.mip_table = table;
      in.qp = record->qp;
      in.above_available = row > 0 && test->inter_row_en;
      in.left_available = column > 0;
      in.last_column = column == columns - 1;
      in.split16 = forced[row * columns + column].split16;
      for (int q = 0; q < 4; q++) in.split8 |= forced[row * columns + column].split8[q] << q;
      memcpy(in.luma_mode, record->luma_mode, 16);
      memcpy(in.mts_index, record->mts_index, 16);
      in.chroma_mode = record->chroma_mode;
      memcpy(in.snapshot, record->snapshot, sizeof(in.snapshot));
      for (int c = 0; c < (test->chroma_420 ? 3 : 1); c++) {
        int size = c ? 8 : 16, stride = c ? half : test->width;
        uint16_t *original = c == 0 ? in.original_luma : c == 1 ? in.original_cb : in.original_cr;
        uint16_t *above = c == 0 ? in.above_luma : c == 1 ? in.above_cb : in.above_cr;
        uint16_t *left = c == 0 ? in.left_luma : c == 1 ? in.left_cb : in.left_cr;
        for (int y = 0; y < size; y++)
          for (int x = 0; x < size; x++)
            original[y * size + x] =
                planes[c][(size_t)(row * size + y) * stride + column * size + x];
        for (int x = 0; x < 3 * size && row > 0; x++) {
          int picture_x = (column - 1) * size + x;
          if (picture_x >= 0 && picture_x < stride)
            above[x] = decoded[c][(size_t)(row * size - 1) * stride + picture_x];
        }
        for (int y = 0; y < size && column > 0; y++)
          left[y] = decoded[c][(size_t)(row * size + y) * stride + column * size - 1];
      }
      if (bly_model_reconstruct_ctu(&in, &out) != 0) {
        printf("  row %d CTU %d: record refused\n", row, column);
        failures++;
        continue;
      }
      int mismatches = 0;
      for (int c = 0; c < (test->chroma_420 ? 3 : 1); c++) {
        int size = c ? 8 : 16, stride = c ? half : test->width;
        const uint16_t *mine =
            record->fallback ? (c == 0 ? out.fallback_luma : c == 1 ? out.fallback_cb : out.fallback_cr)
                             : (c == 0 ? out.luma : c == 1 ? out.cb : out.cr);
        for (int y = 0; y < size; y++)
          for (int x = 0; x < size; x++)
            mismatches += mine[y * size + x] !=
                          decoded[c][(size_t)(row * size + y) * stride + column * size + x];
      }
      if (record->fallback) {
        fallbacks++;
        for (int i = 0; i < 6; i++) mismatches += out.fallback_offset[i] != record->fallback_offset[i];
      }
      if (mismatches) {
        printf("  row %d CTU %d: %d samples differ from the decoded picture\n", row, column,
               mismatches);
        failures++;
      }
      checked++;
    }
  printf("  %dx%d, %d bits, %s, MTS %d, DQ %d, row above %d: %d CTUs, %d of them fallbacks, %s\n",
         test->width, test->height, test->bit_depth, test->chroma_420 ? "4:2:0" : "4:0:0",
         test->mts_en, test->dq_en, test->inter_row_en, checked, fallbacks,
         failures ? "FAIL" : "equal");
  for (int c = 0; c < 3; c++) {
    free(planes[c]);
    free(decoded[c]);
  }
  free(forced);
  free(trace.ctus);
  free(slices);
  free(slice_bytes);
  return failures;
}

static int cross_check_all(void) {
  static const cross_case_t cases[] = {
      {128, 48, 8, 1, 1, 1, 1, SIZES_ALL, 37},     {128, 48, 10, 1, 1, 0, 0, SIZES_SPLIT4, 49},
      {128, 32, 12, 1, 1, 1, 1, SIZES_LARGE, 61},  {128, 48, 12, 0, 1, 1, 0, SIZES_ALL, 55},
      {128, 32, 8, 1, 0, 0, 1, SIZES_ALL, 32},     {128, 32, 10, 1, 1, 1, 1, SIZES_SPLIT4, 45},
      {128, 48, 12, 1, 1, 0, 1, SIZES_ALL, 70},    {128, 32, 8, 0, 1, 1, 1, SIZES_SPLIT4, 30},
  };
  int failures = 0;
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++)
    failures += cross_check(&cases[i]) != 0;
  printf("decoder cross check: %d of %d pictures failed\n", failures,
         (int)(sizeof(cases) / sizeof(cases[0])));
  return failures;
}

/* MAIN */
static void usage(void) {
  fprintf(stderr,
          "usage: bly_recon_modes_gen --table FILE [--seed N] [--rows N] [--width N]\n"
          "                           [--sizes all|split4|large] [--dq on|off|mixed]\n"
          "                           [--modes all|dc] [--mip on|off] [--monochrome] [--directed]\n"
          "                           (--out FILE | --check-decoder)\n");
  exit(2);
}

int main(int argc, char **argv) {
  draw_options_t options = {6, 4, SIZES_ALL, 0, -1, 0, 0, 0};
  const char *table_path = NULL, *out_path = NULL;
  int check_decoder = 0;
  unsigned long seed = 1;
  for (int i = 1; i < argc; i++) {
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(argv[i], "--check-decoder")) {
      check_decoder = 1;
    } else if (!strcmp(argv[i], "--directed")) {
      options.directed = 1;
    } else if (!strcmp(argv[i], "--monochrome")) {
      options.monochrome = 1;
    } else if (value && !strcmp(argv[i], "--table")) {
      table_path = argv[++i];
    } else if (value && !strcmp(argv[i], "--out")) {
      out_path = argv[++i];
    } else if (value && !strcmp(argv[i], "--seed")) {
      seed = strtoul(argv[++i], NULL, 0);
    } else if (value && !strcmp(argv[i], "--rows")) {
      options.rows = atoi(argv[++i]);
    } else if (value && !strcmp(argv[i], "--width")) {
      options.width = atoi(argv[++i]);
    } else if (value && !strcmp(argv[i], "--sizes")) {
      i++;
      options.sizes = !strcmp(value, "split4") ? SIZES_SPLIT4 : !strcmp(value, "large") ? SIZES_LARGE
                      : !strcmp(value, "all")  ? SIZES_ALL
                                               : -1;
      if (options.sizes < 0) usage();
    } else if (value && !strcmp(argv[i], "--modes")) {
      i++;
      options.dc_only = !strcmp(value, "dc") ? 1 : !strcmp(value, "all") ? 0 : -1;
      if (options.dc_only < 0) usage();
    } else if (value && !strcmp(argv[i], "--mip")) {
      i++;
      options.no_mip = !strcmp(value, "off") ? 1 : !strcmp(value, "on") ? 0 : -1;
      if (options.no_mip < 0) usage();
    } else if (value && !strcmp(argv[i], "--dq")) {
      i++;
      options.dq = !strcmp(value, "on") ? 1 : !strcmp(value, "off") ? 0 : !strcmp(value, "mixed") ? -1 : -2;
      if (options.dq == -2) usage();
    } else {
      usage();
    }
  }
  if (!table_path || (!out_path && !check_decoder) || options.rows < 1 || options.width < 1 ||
      options.width > 240)
    usage();
  if (load_table(table_path) != 0) {
    fprintf(stderr, "cannot read the MIP table %s\n", table_path);
    return 1;
  }
  random_state = seed;
  if (options.directed) {
    options.rows = DIRECTED_ROWS;
    options.width = DIRECTED_WIDTH;
  }
  if (check_decoder) return cross_check_all() ? 1 : 0;
  if (write_vectors(&options, out_path) != 0) {
    fprintf(stderr, "cannot write %s\n", out_path);
    return 1;
  }
  return 0;
}
