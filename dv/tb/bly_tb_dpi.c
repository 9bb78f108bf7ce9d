#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model.h"
#include "bly_model_int.h"
#ifndef BLY_TB_NO_DECODER
#include "bly_decoder.h"
#endif

#define MAX_IMAGES 256
#define MAX_ENCODINGS 64
#define MAX_SLICE_BEATS 8192

typedef struct {
  int width;
  int height;
  int depth;
  uint16_t *plane[3]; /* luma, Cb, Cr; chroma at half size in both directions */
} image_t;

typedef struct {
  int used;
  int image;
  int rows;
  int chroma_420;
  int padded_width;
  size_t slot_bytes;
  uint8_t *slices;
  size_t *slice_bytes;
#ifndef BLY_TB_NO_DECODER
  bly_dec_cfg_t dec_cfg;
#endif
  uint16_t *model_recon[3];
  uint16_t *rtl_recon[3];
  uint16_t *observed[3]; /* reconstruction seen on the observation port */
  int columns;
  bly_model_ctu_t *ctus; /* decision record of every CTU */
  bly_model_cfg_t cfg;
} encoding_t;

/* Status of a slice decode when the testbench was built without the C decoder. */
#define DECODER_MISSING -100

static image_t images[MAX_IMAGES];
static uint8_t mip_table[BLY_MODEL_MIP_TABLE_BYTES];
static int image_count;
static encoding_t encodings[MAX_ENCODINGS];
static uint64_t slice_beats[MAX_SLICE_BEATS];
static int slice_beat_count;
static int last_decoded = -1;

/* IMAGES */
static int image_new(int width, int height, int depth) {
  if (image_count == MAX_IMAGES || width < 2 || height < 2) return -1;
  image_t *image = &images[image_count];
  image->width = width;
  image->height = height;
  image->depth = depth;
  image->plane[0] = calloc((size_t)width * height, sizeof(uint16_t));
  image->plane[1] = calloc((size_t)(width / 2) * (height / 2), sizeof(uint16_t));
  image->plane[2] = calloc((size_t)(width / 2) * (height / 2), sizeof(uint16_t));
  return image_count++;
}

static int plane_width(const image_t *image, int component) {
  return component ? image->width / 2 : image->width;
}

static int plane_height(const image_t *image, int component) {
  return component ? image->height / 2 : image->height;
}

static int pgm_token(FILE *file) {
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

/* A 4:2:0 picture in one PGM: luma on top, then Cb and Cr side by side in the lower third. */
int bly_tb_image_load(const char *path) {
  FILE *file = fopen(path, "rb");
  if (!file) {
    fprintf(stderr, "bly_tb: cannot open %s\n", path);
    return -1;
  }
  char magic[3] = {0};
  if (fread(magic, 1, 2, file) != 2 || strcmp(magic, "P5") != 0) {
    fprintf(stderr, "bly_tb: %s is not a binary PGM\n", path);
    fclose(file);
    return -1;
  }
  int width = pgm_token(file);
  int rows = pgm_token(file);
  int maxval = pgm_token(file);
  int depth = maxval == 255 ? 8 : maxval == 1023 ? 10 : maxval == 4095 ? 12 : 0;
  if (width <= 0 || rows <= 0 || rows % 3 != 0 || depth == 0) {
    fprintf(stderr, "bly_tb: %s has an unsupported size or maximum value\n", path);
    fclose(file);
    return -1;
  }
  int height = rows * 2 / 3;
  int id = image_new(width, height, depth);
  if (id < 0) {
    fclose(file);
    return -1;
  }
  image_t *image = &images[id];
  int bytes = maxval > 255 ? 2 : 1;
  for (int y = 0; y < rows; y++) {
    for (int x = 0; x < width; x++) {
      int high = fgetc(file);
      int value = high;
      if (bytes == 2) value = (high << 8) | fgetc(file);
      if (high == EOF) {
        fprintf(stderr, "bly_tb: %s is truncated\n", path);
        fclose(file);
        return -1;
      }
      if (y < height)
        image->plane[0][(size_t)y * width + x] = value;
      else if (x < width / 2)
        image->plane[1][(size_t)(y - height) * (width / 2) + x] = value;
      else
        image->plane[2][(size_t)(y - height) * (width / 2) + x - width / 2] = value;
    }
  }
  fclose(file);
  return id;
}

/* Crops a window out of a source image, wrapping at its edges, and rescales to a bit depth. */
int bly_tb_image_view(int source, int width, int height, int x0, int y0, int depth) {
  if (source < 0 || source >= image_count) return -1;
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  const image_t *from = &images[source];
  image_t *to = &images[id];
  int shift = depth - from->depth;
  for (int component = 0; component < 3; component++) {
    int divide = component ? 2 : 1;
    for (int y = 0; y < plane_height(to, component); y++) {
      for (int x = 0; x < plane_width(to, component); x++) {
        int sx = (x + x0 / divide) % plane_width(from, component);
        int sy = (y + y0 / divide) % plane_height(from, component);
        int value = from->plane[component][(size_t)sy * plane_width(from, component) + sx];
        value = shift >= 0 ? value << shift : value >> -shift;
        to->plane[component][(size_t)y * plane_width(to, component) + x] = value;
      }
    }
  }
  return id;
}

/* One xorshift step of the generators' random state. */
static void next_random(uint32_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 17;
  *state ^= *state << 5;
}

int bly_tb_image_noise(int width, int height, int depth, int seed) {
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  uint32_t state = 0x9e3779b9u ^ (uint32_t)seed;
  for (int component = 0; component < 3; component++) {
    size_t count = (size_t)plane_width(&images[id], component) * plane_height(&images[id], component);
    for (size_t i = 0; i < count; i++) {
      next_random(&state);
      images[id].plane[component][i] = state & ((1u << depth) - 1);
    }
  }
  return id;
}

/* Flat CTU columns at mid level at the start of every slice, then the same level with uniform
   noise of up to amplitude LSB either way. Chroma follows luma at half the resolution. */
int bly_tb_image_flat_noise(int width, int height, int depth, int flat_columns, int amplitude,
                            int seed) {
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  int middle = 1 << (depth - 1);
  uint32_t state = 0x165667b1u ^ (uint32_t)seed;
  for (int component = 0; component < 3; component++) {
    int plane_w = plane_width(&images[id], component);
    int flat_w = flat_columns * (component ? 8 : 16);
    for (int y = 0; y < plane_height(&images[id], component); y++)
      for (int x = 0; x < plane_w; x++) {
        next_random(&state);
        int offset = (int)(state % (uint32_t)(2 * amplitude + 1)) - amplitude;
        images[id].plane[component][(size_t)y * plane_w + x] =
            (uint16_t)(x < flat_w ? middle : middle + offset);
      }
  }
  return id;
}

int bly_tb_image_width(int id) { return id >= 0 && id < image_count ? images[id].width : -1; }

int bly_tb_image_height(int id) { return id >= 0 && id < image_count ? images[id].height : -1; }

int bly_tb_image_sample(int id, int component, int x, int y) {
  if (id < 0 || id >= image_count) return 0;
  const image_t *image = &images[id];
  if (x < 0 || y < 0 || x >= plane_width(image, component) || y >= plane_height(image, component))
    return 0;
  return image->plane[component][(size_t)y * plane_width(image, component) + x];
}

/* A short luma line ends in its last received sample. */
void bly_tb_image_cut_line(int id, int y, int length) {
  if (id < 0 || id >= image_count || length < 1) return;
  image_t *image = &images[id];
  if (y < 0 || y >= image->height || length >= image->width) return;
  uint16_t *line = image->plane[0] + (size_t)y * image->width;
  for (int x = length; x < image->width; x++) line[x] = line[length - 1];
}

/* A short chroma line ends in its last received pair. */
void bly_tb_image_cut_chroma_line(int id, int y, int length) {
  if (id < 0 || id >= image_count || length < 1) return;
  image_t *image = &images[id];
  int width = image->width / 2;
  if (y < 0 || y >= image->height / 2 || length >= width) return;
  for (int component = 1; component < 3; component++) {
    uint16_t *line = image->plane[component] + (size_t)y * width;
    for (int x = length; x < width; x++) line[x] = line[length - 1];
  }
}

/* Full-scale 12-bit content for the transform corners. Kind 0 is a sawtooth rising from the
   top-left of every CTU, kind 1 a two-level pattern that follows the sign of the second DST-VII
   basis in both directions, and kind 2 fine two-level detail at 4x4 scale. Kind 3 drives rate
   control to its highest QP' at 16 sixteenths in a picture five CTUs wide. Columns 0 to 2 are
   noise and columns 3 on carry the two-level tile x0 y0 ^ x1 y1, whose 15 Hadamard AC terms have
   equal magnitude, the largest complexity a 4x4 block can reach. If CTU 0 is coded it puts the
   slice ahead of its plan, and if it falls back it raises the fallback term, while CTUs 1 and 2
   still count at their expected bits, so CTU 3 is raised to QP_MAX. The budget of five CTUs has
   room for one coded noise CTU at most, which leaves room for the tile in at least one row at
   every depth and format. */
int bly_tb_image_pattern(int width, int height, int depth, int kind, int seed) {
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  int top = (1 << depth) - 1;
  uint32_t state = 0x85ebca6bu ^ (uint32_t)seed;
  for (int component = 0; component < 3; component++) {
    int plane_w = plane_width(&images[id], component);
    for (int y = 0; y < plane_height(&images[id], component); y++)
      for (int x = 0; x < plane_w; x++) {
        int value;
        next_random(&state);
        if (kind == 0) {
          value = (((x & 15) + (y & 15)) * top) / 30;
        } else if (kind == 1) {
          int row = (x & 15) < 11;
          int column = (y & 15) < 11;
          value = row == column ? top : 0;
        } else if (kind == 2) {
          int cell = ((x >> 2) + (y >> 2) * 7 + (int)(state & 3)) & 3;
          value = cell == 0 ? top : cell == 1 ? 0 : ((x ^ y) & 1) ? top : 0;
        } else {
          int column = x / (component ? 8 : 16);
          int tile = ((x & y & 1) ^ ((x >> 1) & (y >> 1) & 1)) ? top : 0;
          value = column < 3 ? (int)(state & (uint32_t)top) : tile;
        }
        images[id].plane[component][(size_t)y * plane_w + x] = (uint16_t)value;
      }
  }
  return id;
}

/* Content that forces the mode classes of the search test by construction. Each target CU is
   the model's own prediction of its mode from a textured boundary, so the search finds that mode
   at zero cost and every other mode at a high one, and decide keeps the CU at its size because it
   codes no residual. A target CTU follows a carrier CTU of random horizontal lines, which gives
   its left boundary. A 16x16 target reads the row above, so it is placed only where that row is
   unavailable, and in the first three pairs of the row, because later in a slice the adapted
   contexts can lead the trellis to code levels for a residual of zero. Smaller targets sit below the first 8 lines of a textured CTU and read nothing
   outside the picture's own samples. Where the row above is available, the last three whole CTU
   columns carry waves along the 45 degree diagonal, so a 16x16 CU below the first row is
   predicted at mode 34 from the reconstruction above. Chroma has random horizontal lines, so the
   horizontal chroma mode is exact in every CTU with a left neighbour. */
enum { TARGET_16, TARGET_8, TARGET_4 };

typedef struct {
  int kind;
  int modes[4]; /* 16x16 mode, or the modes of quadrants 2 and 3, or of blocks 12 to 15 */
} mode_target_t;

static const mode_target_t mode_targets[] = {
    {TARGET_16, {MODE_PLANAR}},
    {TARGET_16, {MODE_DC}},
    {TARGET_16, {2}},
    {TARGET_16, {18}},
    {TARGET_8, {34, MODE_PLANAR}},
    {TARGET_8, {2, MODE_DC}},
    {TARGET_8, {18, MODE_PLANAR}},
    {TARGET_4, {34, 18, MODE_PLANAR, MODE_DC}},
    {TARGET_4, {2, 18, 34, MODE_PLANAR}},
    {TARGET_4, {18, MODE_DC, 34, MODE_PLANAR}},
};
#define MODE_TARGET_COUNT ((int)(sizeof(mode_targets) / sizeof(mode_targets[0])))

static int random_level(uint32_t *state, int middle, int amplitude) {
  next_random(state);
  return middle - amplitude + (int)(*state % (uint32_t)(2 * amplitude + 1));
}

/* Writes one predicted CU into the CTU being built. */
static void place_cu(bly_ctu_pos_t *pos, uint16_t *ctu, int x0, int y0, int size, int mode) {
  int16_t prediction[CTU_SIZE * CTU_SIZE];
  bly_predict(pos, 0, 0, ctu, CTU_SIZE, x0, y0, size, mode, prediction);
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      ctu[(y0 + y) * CTU_SIZE + x0 + x] = (uint16_t)prediction[y * size + x];
}

int bly_tb_image_modes(int width, int height, int depth, int inter_row_en, int seed) {
  static const double pi = 3.14159265358979;
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  image_t *image = &images[id];
  int columns = (width + 15) / 16;
  int rows = (height + 15) / 16;
  int whole_columns = width / 16;
  int whole_rows = height / 16;
  int middle = 1 << (depth - 1);
  int amplitude = (int)(0.4 * (1 << depth));
  uint32_t state = 0x61c88647u ^ (uint32_t)seed;

  /* padded planes seen through the model's frame */
  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.width = 16 * columns;
  frame.height = 16 * rows;
  frame.columns = columns;
  frame.rows = rows;
  frame.padded_width = 16 * columns;
  frame.padded_height = 16 * rows;
  frame.bit_depth = depth;
  frame.chroma_420 = 1;
  frame.inter_row_en = inter_row_en;
  for (int c = 0; c < 3; c++) {
    int shift = c ? 1 : 0;
    size_t samples = (size_t)(frame.padded_width >> shift) * (frame.padded_height >> shift);
    frame.original[c] = malloc(samples * sizeof(uint16_t));
    for (size_t i = 0; i < samples; i++) frame.original[c][i] = (uint16_t)middle;
    frame.recon[c] = frame.original[c];
  }
  uint16_t *luma = frame.original[0];
  int stride = frame.padded_width;

  /* chroma lines */
  for (int c = 1; c < 3; c++)
    for (int y = 0; y < frame.padded_height / 2; y++) {
      int level = random_level(&state, middle, amplitude);
      for (int x = 0; x < frame.padded_width / 2; x++)
        frame.original[c][(size_t)y * (stride / 2) + x] = (uint16_t)level;
    }

  /* diagonal waves */
  int band = whole_columns;
  if (inter_row_en && whole_columns >= 5 && whole_rows >= 2) band = whole_columns - 3;
  next_random(&state);
  double period = 10.0 + (state % 6);
  next_random(&state);
  double phase = 2 * pi * (state % 64) / 64.0;
  for (int y = 0; y < 16 * whole_rows; y++)
    for (int x = 16 * band; x < 16 * whole_columns; x++)
      luma[(size_t)y * stride + x] =
          (uint16_t)(middle + amplitude * 0.9 * cos(2 * pi * (x + y) / period + phase) + 0.5);

  /* targets in a seeded order, the least placed allowed kind first */
  int order[MODE_TARGET_COUNT];
  int placed[MODE_TARGET_COUNT];
  for (int i = 0; i < MODE_TARGET_COUNT; i++) {
    order[i] = i;
    placed[i] = 0;
  }
  for (int i = MODE_TARGET_COUNT - 1; i > 0; i--) {
    next_random(&state);
    int j = (int)(state % (uint32_t)(i + 1));
    int swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (int row = 0; row < whole_rows; row++) {
    int above = row > 0 && inter_row_en;
    for (int column = 0; column + 1 < band; column += 2) {
      int whole = !above && column < 6;
      int choice = -1;
      for (int i = 0; i < MODE_TARGET_COUNT; i++) {
        const mode_target_t *target = &mode_targets[order[i]];
        if ((target->kind == TARGET_16) != whole) continue;
        if (choice < 0 || placed[order[i]] < placed[choice]) choice = order[i];
      }
      placed[choice]++;
      const mode_target_t *target = &mode_targets[choice];

      /* carrier */
      for (int y = 0; y < 16; y++) {
        int level = random_level(&state, middle, amplitude);
        for (int x = 0; x < 16; x++)
          luma[(size_t)(16 * row + y) * stride + 16 * column + x] = (uint16_t)level;
      }

      /* target CTU */
      uint16_t ctu[CTU_SIZE * CTU_SIZE];
      for (int i = 0; i < CTU_SIZE * CTU_SIZE; i++)
        ctu[i] = (uint16_t)random_level(&state, middle, amplitude);
      bly_ctu_pos_t pos;
      memset(&pos, 0, sizeof(pos));
      pos.frame = &frame;
      pos.row = row;
      pos.column = column + 1;
      pos.above_available = above;
      pos.left_available = 1;
      if (target->kind == TARGET_16) {
        place_cu(&pos, ctu, 0, 0, 16, target->modes[0]);
      } else if (target->kind == TARGET_8) {
        place_cu(&pos, ctu, 0, 8, 8, target->modes[0]);
        place_cu(&pos, ctu, 8, 8, 8, target->modes[1]);
      } else {
        for (int block = 0; block < 4; block++)
          place_cu(&pos, ctu, 8 + 4 * (block & 1), 8 + 4 * (block >> 1), 4, target->modes[block]);
      }
      for (int y = 0; y < 16; y++)
        memcpy(&luma[(size_t)(16 * row + y) * stride + 16 * (column + 1)], &ctu[y * 16],
               16 * sizeof(uint16_t));
    }
  }

  for (int c = 0; c < 3; c++) {
    int shift = c ? 1 : 0;
    for (int y = 0; y < plane_height(image, c); y++)
      memcpy(&image->plane[c][(size_t)y * plane_width(image, c)],
             &frame.original[c][(size_t)y * (stride >> shift)],
             plane_width(image, c) * sizeof(uint16_t));
    free(frame.original[c]);
  }
  return id;
}

/* MIP TARGETS */
/* The kinds of CTU that bly_tb_image_mip builds. Target CUs are the exact MIP prediction of
   one mode from the original references that search sees, so their Hadamard cost is zero and the
   mode leads its block's list. The other CUs are noise, which gives the targets rich boundaries
   and keeps the CTU from being coded whole. */
enum {
  MIP_CTU_NOISE,
  MIP_CTU_EDGE,  /* 4x4 CUs 1 to 3 and the 8x8 CU of quadrant 2, for the left picture edge */
  MIP_CTU_WHOLE, /* one 16x16 CU */
  MIP_CTU_PAIR8, /* 8x8 CUs in quadrants 1 and 3 */
  MIP_CTU_PAIR4, /* 4x4 CUs in quadrants 1 and 3 */
  MIP_CTU_ALL8,  /* 8x8 CUs in every quadrant */
  MIP_CTU_ALL4   /* 4x4 CUs everywhere */
};

static const int mip_layouts[2][8] = {
    {MIP_CTU_EDGE, MIP_CTU_WHOLE, MIP_CTU_PAIR8, MIP_CTU_PAIR4, MIP_CTU_EDGE, MIP_CTU_WHOLE,
     MIP_CTU_PAIR8, MIP_CTU_PAIR4},
    {MIP_CTU_EDGE, MIP_CTU_ALL4, MIP_CTU_ALL8, MIP_CTU_WHOLE, MIP_CTU_NOISE, MIP_CTU_ALL4,
     MIP_CTU_ALL8, MIP_CTU_WHOLE}};

static int mip_matrix_count(int size) { return size == 4 ? 16 : size == 8 ? 8 : 6; }

/* Overwrites one CU of the CTU copy and of the picture with the prediction of a MIP mode. */
static void mip_target(bly_frame_t *frame, const bly_ctu_pos_t *pos, uint16_t *ctu, int x0, int y0,
                       int size, int matrix, int transpose) {
  int16_t prediction[CTU_SIZE * CTU_SIZE];
  int code = MODE_MIP | (transpose ? MODE_TRANSPOSE : 0) | (matrix % mip_matrix_count(size));
  bly_predict(pos, 0, 0, ctu, CTU_SIZE, x0, y0, size, code, prediction);
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      uint16_t value = (uint16_t)prediction[y * size + x];
      ctu[(y0 + y) * CTU_SIZE + x0 + x] = value;
      frame->original[0][(size_t)(pos->row * CTU_SIZE + y0 + y) * frame->padded_width +
                         pos->column * CTU_SIZE + x0 + x] = value;
    }
}

/* Pictures whose CTUs follow one of the layouts above by column, for frames coded with MIP on
   and no row above. Odd CTU rows swap plain and transposed targets, and the matrices change with
   the CTU and the seed. Luma noise spans a quarter of the range. Width and height are multiples
   of 16. */
int bly_tb_image_mip(int width, int height, int depth, int layout, int seed) {
  if (width % CTU_SIZE || height % CTU_SIZE || layout < 0 || layout > 1) return -1;
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  image_t *image = &images[id];
  int middle = 1 << (depth - 1);
  int spread = 1 << (depth - 2);
  uint32_t state = 0x6a09e667u ^ (uint32_t)seed;
  for (int component = 0; component < 3; component++) {
    size_t count = (size_t)plane_width(image, component) * plane_height(image, component);
    int amplitude = component ? spread / 8 : spread / 2;
    for (size_t i = 0; i < count; i++) {
      next_random(&state);
      image->plane[component][i] =
          (uint16_t)(middle - amplitude / 2 + (int)(state % (uint32_t)amplitude));
    }
  }

  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.width = width;
  frame.height = height;
  frame.columns = width / CTU_SIZE;
  frame.rows = height / CTU_SIZE;
  frame.padded_width = width;
  frame.padded_height = height;
  frame.bit_depth = depth;
  frame.mip_en = 1;
  frame.mip_table = mip_table;
  frame.original[0] = image->plane[0];
  frame.recon[0] = image->plane[0];
  for (int row = 0; row < frame.rows; row++)
    for (int column = 0; column < frame.columns; column++) {
      bly_ctu_pos_t pos;
      memset(&pos, 0, sizeof(pos));
      pos.frame = &frame;
      pos.row = row;
      pos.column = column;
      pos.left_available = column > 0;
      uint16_t ctu[CTU_SIZE * CTU_SIZE];
      for (int y = 0; y < CTU_SIZE; y++)
        for (int x = 0; x < CTU_SIZE; x++)
          ctu[y * CTU_SIZE + x] =
              image->plane[0][(size_t)(row * CTU_SIZE + y) * width + column * CTU_SIZE + x];
      int kind = mip_layouts[layout][column % 8];
      int flip = row & 1;
      int matrix = 3 * column + 5 * row + seed;
      switch (kind) {
        case MIP_CTU_EDGE:
          for (int block = 1; block < 4; block++)
            mip_target(&frame, &pos, ctu, 4 * (block & 1), 4 * (block >> 1), 4, matrix + block,
                       (block & 1) ^ flip);
          mip_target(&frame, &pos, ctu, 0, 8, 8, matrix, 1 ^ flip);
          break;
        case MIP_CTU_WHOLE:
          mip_target(&frame, &pos, ctu, 0, 0, 16, matrix, flip);
          break;
        case MIP_CTU_PAIR8:
          mip_target(&frame, &pos, ctu, 8, 0, 8, matrix, flip);
          mip_target(&frame, &pos, ctu, 8, 8, 8, matrix + 1, 1 ^ flip);
          break;
        case MIP_CTU_PAIR4:
        case MIP_CTU_ALL4:
          for (int block = 0; block < 16; block++) {
            int quadrant = block >> 2;
            if (kind == MIP_CTU_PAIR4 && !(quadrant & 1)) continue;
            int x0 = 8 * (quadrant & 1) + 4 * (block & 1);
            int y0 = 8 * (quadrant >> 1) + 4 * ((block >> 1) & 1);
            mip_target(&frame, &pos, ctu, x0, y0, 4, matrix + block, (block & 1) ^ flip);
          }
          break;
        case MIP_CTU_ALL8:
          for (int quadrant = 0; quadrant < 4; quadrant++)
            mip_target(&frame, &pos, ctu, 8 * (quadrant & 1), 8 * (quadrant >> 1), 8,
                       matrix + quadrant, (quadrant & 1) ^ flip);
          break;
        default:
          break;
      }
    }
  return id;
}

/* A different kind of content in every CTU, in raster order of the CTUs and starting again after
   the last kind: flat, ramps in three directions, stripes of four widths and directions,
   checkerboards of 1, 2 and 4 samples, full-range noise and two levels of noise on flat. Every
   kind but flat and full-range noise carries uniform noise of a quarter to a thirty-second of its
   amplitude, which brings the split costs of many CUs near a tie. Chroma has the same kinds at half
   the amplitude in its 8x8 blocks. */
#define TILE_KINDS 14

static int tile_sample(int kind, int x, int y, int size, int depth, int amplitude,
                       uint32_t *state) {
  int middle = 1 << (depth - 1);
  int low = middle - amplitude / 2;
  int high = low + amplitude;
  int last = size - 1;
  int value = middle;
  next_random(state);
  switch (kind) {
    case 0: return middle;
    case 1: value = low + x * amplitude / last; break;
    case 2: value = low + y * amplitude / last; break;
    case 3: value = low + (x + y) * amplitude / (2 * last); break;
    case 4: value = x & 1 ? high : low; break;
    case 5: value = (x >> 1) & 1 ? high : low; break;
    case 6: value = (y >> 2) & 1 ? high : low; break;
    case 7: value = ((x + y) >> 1) & 1 ? high : low; break;
    case 8: value = (x ^ y) & 1 ? high : low; break;
    case 9: value = ((x ^ y) >> 1) & 1 ? high : low; break;
    case 10: value = ((x ^ y) >> 2) & 1 ? high : low; break;
    case 11: return (int)(*state & ((1u << depth) - 1));
    default: break;
  }
  int noise = amplitude >> (2 + kind % 4);
  return value - noise + (int)(*state % (uint32_t)(2 * noise + 1));
}

int bly_tb_image_tiles(int width, int height, int depth, int seed) {
  int id = image_new(width, height, depth);
  if (id < 0) return -1;
  uint32_t state = 0x27d4eb2fu ^ (uint32_t)seed;
  int columns = (width + 15) / 16;
  for (int component = 0; component < 3; component++) {
    int plane_w = plane_width(&images[id], component);
    int size = component ? 8 : 16;
    int amplitude = (component ? 1 : 2) << (depth - 3);
    for (int y = 0; y < plane_height(&images[id], component); y++)
      for (int x = 0; x < plane_w; x++) {
        int kind = ((y / size) * columns + x / size) % TILE_KINDS;
        int value = tile_sample(kind, x % size, y % size, size, depth, amplitude, &state);
        images[id].plane[component][(size_t)y * plane_w + x] = (uint16_t)value;
      }
  }
  return id;
}

/* MODEL AND DECODER */
static void encoding_free(encoding_t *encoding) {
  free(encoding->ctus);
  free(encoding->slices);
  free(encoding->slice_bytes);
  for (int i = 0; i < 3; i++) {
    free(encoding->model_recon[i]);
    free(encoding->rtl_recon[i]);
    free(encoding->observed[i]);
  }
  memset(encoding, 0, sizeof(*encoding));
}

static int decode_into(encoding_t *encoding, const uint8_t *slice, size_t bytes,
                       uint16_t *const recon[3]) {
#ifdef BLY_TB_NO_DECODER
  (void)encoding;
  (void)slice;
  (void)bytes;
  (void)recon;
  return DECODER_MISSING;
#else
  return bly_decode_slice(slice, bytes, &encoding->dec_cfg, recon[0], recon[1], recon[2],
                          encoding->padded_width);
#endif
}

/* MIP TABLE */
/* The weight file holds one hexadecimal word per line after its comment lines. It returns the
   number of words read, which is short of the table if the file is. */
int bly_tb_mip_table_load(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char line[256];
  int words = 0;
  while (fgets(line, sizeof(line), file) && words * 4 < BLY_MODEL_MIP_TABLE_BYTES) {
    if (line[0] == '#' || line[0] == '\n') continue;
    char *end;
    unsigned long word = strtoul(line, &end, 16);
    if (end == line || (*end != '\n' && *end != '\0')) {
      fclose(file);
      return -1;
    }
    for (int byte = 0; byte < 4; byte++) mip_table[words * 4 + byte] = (uint8_t)(word >> (8 * byte));
    words++;
  }
  fclose(file);
  return words;
}

int bly_tb_mip_table_word(int index) {
  if (index < 0 || index * 4 >= BLY_MODEL_MIP_TABLE_BYTES) return 0;
  const uint8_t *word = mip_table + index * 4;
  return (int)((uint32_t)word[0] | (uint32_t)word[1] << 8 | (uint32_t)word[2] << 16 |
               (uint32_t)word[3] << 24);
}

int bly_tb_model_encode(int image, int width, int height, int depth, int chroma_420, int bpp16,
                        int slot_offset, int mip_en, int mts_en, int dq_en, int inter_row_en,
                        int base_qp, int frame_number, int64_t capture_ns, int tools) {
  int id = 0;
  while (id < MAX_ENCODINGS && encodings[id].used) id++;
  if (id == MAX_ENCODINGS || image < 0 || image >= image_count) return -1;
  if (images[image].width != width || images[image].height != height) return -1;
  encoding_t *encoding = &encodings[id];
  const image_t *source = &images[image];

  bly_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.width = width;
  cfg.height = height;
  cfg.bit_depth = depth;
  cfg.chroma_420 = chroma_420;
  cfg.bpp16 = bpp16;
  cfg.slot_offset = slot_offset;
  cfg.mip_en = mip_en;
  cfg.mts_en = mts_en;
  cfg.dq_en = dq_en;
  cfg.inter_row_en = inter_row_en;
  cfg.base_qp = base_qp;
  cfg.frame_number = (uint32_t)frame_number;
  cfg.capture_time = (uint64_t)capture_ns;
  cfg.mip_table = mip_table;
  cfg.tools = tools < 0 ? BLY_MODEL_TOOLS_FIRST_RELEASE : (unsigned)tools;
  cfg.tools_valid = tools >= 0;

  int rows = (height + 15) / 16;
  int columns = (width + 15) / 16;
  int budget = bpp16 * columns * 16;
  encoding->slot_bytes = (size_t)(4 + (budget + 63) / 64) * 8;
  encoding->slices = calloc(encoding->slot_bytes * rows, 1);
  encoding->slice_bytes = calloc(rows, sizeof(size_t));
  encoding->padded_width = columns * 16;
  encoding->columns = columns;
  encoding->ctus = calloc((size_t)rows * columns, sizeof(bly_model_ctu_t));
  for (int i = 0; i < 3; i++) {
    size_t samples = (size_t)columns * 16 * rows * 16;
    encoding->model_recon[i] = calloc(samples, sizeof(uint16_t));
    encoding->rtl_recon[i] = calloc(samples, sizeof(uint16_t));
    encoding->observed[i] = calloc(samples, sizeof(uint16_t));
  }
  bly_model_trace_t trace;
  memset(&trace, 0, sizeof(trace));
  for (int i = 0; i < 3; i++) trace.recon[i] = encoding->model_recon[i];
  trace.ctus = encoding->ctus;
  int result = bly_model_encode_frame_trace(&cfg, source->plane[0], source->plane[1],
                                            source->plane[2], encoding->slices,
                                            encoding->slice_bytes, rows, &trace);
  if (result < 0) {
    fprintf(stderr, "bly_tb: model returned %d\n", result);
    encoding_free(encoding);
    return -2;
  }
  encoding->used = 1;
  encoding->cfg = cfg;
  encoding->image = image;
  encoding->rows = rows;
  encoding->chroma_420 = chroma_420;

#ifndef BLY_TB_NO_DECODER
  memset(&encoding->dec_cfg, 0, sizeof(encoding->dec_cfg));
  encoding->dec_cfg.mip_table = mip_table;
#endif
  return id;
}

static encoding_t *encoding_get(int id) {
  if (id < 0 || id >= MAX_ENCODINGS || !encodings[id].used) return NULL;
  return &encodings[id];
}

int bly_tb_model_slice_bytes(int id, int row) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding || row < 0 || row >= encoding->rows) return -1;
  return (int)encoding->slot_bytes;
}

int bly_tb_model_slice_byte(int id, int row, int index) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding || row < 0 || row >= encoding->rows || index < 0 ||
      (size_t)index >= encoding->slot_bytes)
    return -1;
  return encoding->slices[encoding->slot_bytes * row + index];
}

/* Class of a luma mode code: planar 0, DC 1, the angles in five groups around modes 2, 10, 18,
   26 and 34 as 2 to 6, and MIP 7. */
static int mode_class(int mode) {
  if (mode & 0x80) return 7;
  if (mode < 2) return mode;
  return 2 + (mode + 2) / 8;
}

/* Sizes, modes and MTS pairs of the CUs of a normally coded CTU, as masks. Sizes are bit 0 for
   4x4, bit 1 for 8x8 and bit 2 for 16x16. Angular modes are grouped by the search step that first
   reaches them: bit 0 the coarse angles, bit 1 the first refinement, bit 2 the second. */
static int cu_facts(const bly_model_ctu_t *ctu, int field) {
  int facts = 0;
  for (int block = 0; block < 16; block++) {
    int quadrant = block / 4;
    int size = !ctu->split16 ? 16 : ctu->split8[quadrant] ? 4 : 8;
    int first = size == 16 ? 0 : size == 8 ? 4 * quadrant : block;
    if (block != first) continue;
    int size_bit = size == 4 ? 1 : size == 8 ? 2 : 4;
    int mode = ctu->luma_mode[block];
    int coded = (ctu->coded_luma >> block) & 1;
    switch (field) {
      case 5:
        if (mode & 0x80) facts |= size_bit;
        break;
      case 6:
        if (!(mode & 0x80) && mode >= 2) facts |= size_bit;
        break;
      case 7:
        if (!(mode & 0x80) && mode >= 2) facts |= mode % 4 == 2 ? 1 : mode % 4 == 0 ? 2 : 4;
        break;
      case 8:
        if (coded) facts |= 1 << ctu->mts_index[block];
        break;
      case 9:
        facts |= 1 << (8 * (size_bit >> 1) + mode_class(mode));
        break;
      case 14:
        facts |= size_bit;
        break;
      case 15:
        if (coded) facts |= 1 << (5 * (size_bit >> 1) + ctu->mts_index[block]);
        break;
      case 16:
        if (mode & 0x80) facts |= 1 << (2 * (size_bit >> 1) + ((mode & 0x40) != 0));
        break;
      case 17:
        if (mode & 0x80) facts |= 1 << (size == 16 ? 20 : size == 8 ? 16 + quadrant : block);
        break;
      default: return -1;
    }
  }
  return facts;
}

/* One fact of the model's decision for a CTU: 0 fallback, 1 split down to 4x4 everywhere,
   2 a whole 16x16 CU with DST-VII in either direction, 3 its QP', 4 its partition with split16
   in bit 0 and split8 of quadrant i in bit i + 1, 5 the sizes of its MIP CUs, 6 the sizes of its
   angular CUs, 7 the search steps of its angles, 8 the MTS pairs of its luma CUs with a nonzero
   level, 9 the classes of its luma modes at each size, in bit 8 s + class with s 0 for 4x4, 1 for
   8x8 and 2 for 16x16, and 10 its chroma mode. Fields 5 to 9 are 0 and field 10 is -1 for a
   fallback CTU. Fields 11 to 13 hold the coder cycles, the context-coded bins and the bound of the
   normal coding, also for a fallback CTU, so that the reason for a fallback can be named. Field 14
   holds the sizes of its CUs, 15 the MTS pairs of its luma CUs with a nonzero level in bit
   5 s + pair, and 16 its MIP CUs in bit 2 s, plus 1 when transposed. Field 17 has bit b set for
   each MIP CU, with b the block number of the CU (4x4 0 to 15, 8x8 16 to 19, 16x16 20). They are
   0 for a fallback CTU. */
int bly_tb_model_ctu(int id, int row, int column, int field) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding || row < 0 || row >= encoding->rows || column < 0 || column >= encoding->columns)
    return -1;
  const bly_model_ctu_t *ctu = &encoding->ctus[(size_t)row * encoding->columns + column];
  switch (field) {
    case 0: return ctu->fallback;
    case 1:
      return !ctu->fallback && ctu->split16 && ctu->split8[0] && ctu->split8[1] && ctu->split8[2] &&
             ctu->split8[3];
    case 2:
      return !ctu->fallback && !ctu->split16 && ctu->mts_index[0] >= 1 && ctu->mts_index[0] <= 3;
    case 3: return ctu->qp;
    case 4: {
      int partition = ctu->split16 != 0;
      for (int i = 0; i < 4; i++) partition |= (ctu->split8[i] != 0) << (i + 1);
      return partition;
    }
    case 5:
    case 6:
    case 7:
    case 8:
    case 9:
    case 14:
    case 15:
    case 16:
    case 17: return ctu->fallback ? 0 : cu_facts(ctu, field);
    case 10: return ctu->fallback ? -1 : ctu->chroma_mode;
    case 11: return ctu->coder_cycles;
    case 12: return ctu->context_bins;
    case 13: return (int)ctu->normal_bound;
    default: return -1;
  }
}

/* Normally coded CTUs of an encoding whose partition decide would choose otherwise without the
   MTS rate term (16 x mb(p) for a luma TU with a nonzero level), at the QP and context snapshot of
   the model's own coding. Decide is run again on the original picture and the model's
   reconstruction above, once as coded and once with mts_en clear, which leaves only that term out
   when MTS is not searched. Returns -2 when the run as coded does not reproduce the model's
   decision, so that a wrong count is never taken for a result. */
int bly_tb_model_mts_term_ctus(int id) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding) return -1;
  const bly_model_cfg_t *cfg = &encoding->cfg;
  const image_t *image = &images[encoding->image];
  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.width = cfg->width;
  frame.height = cfg->height;
  frame.columns = encoding->columns;
  frame.rows = encoding->rows;
  frame.padded_width = 16 * frame.columns;
  frame.padded_height = 16 * frame.rows;
  frame.bit_depth = cfg->bit_depth;
  frame.depth_code = (cfg->bit_depth - 8) / 2;
  frame.chroma_420 = cfg->chroma_420 != 0;
  frame.bpp16 = cfg->bpp16;
  frame.budget = (long)cfg->bpp16 * frame.padded_width;
  frame.base_qp = cfg->base_qp;
  frame.qp_max = 51 + 12 * frame.depth_code;
  frame.mip_en = cfg->mip_en != 0;
  frame.mts_en = cfg->mts_en != 0;
  frame.dq_en = cfg->dq_en != 0;
  frame.inter_row_en = cfg->inter_row_en != 0;
  frame.tools = cfg->tools;
  frame.mip_table = cfg->mip_table;

  int maximum = (1 << cfg->bit_depth) - 1;
  for (int c = 0; c < 3; c++) {
    int divide = c ? 2 : 1;
    int plane_w = frame.padded_width / divide;
    int plane_h = frame.padded_height / divide;
    frame.original[c] = calloc((size_t)plane_w * plane_h, sizeof(uint16_t));
    frame.recon[c] = encoding->model_recon[c];
    if (c && !frame.chroma_420) continue;
    for (int y = 0; y < plane_h; y++)
      for (int x = 0; x < plane_w; x++) {
        int sx = x < plane_width(image, c) ? x : plane_width(image, c) - 1;
        int sy = y < plane_height(image, c) ? y : plane_height(image, c) - 1;
        int value = image->plane[c][(size_t)sy * plane_width(image, c) + sx] & 0xFFF;
        frame.original[c][(size_t)y * plane_w + x] = (uint16_t)(value > maximum ? maximum : value);
      }
  }

  bly_frame_t without = frame;
  without.mts_en = 0;
  int count = 0;
  for (int row = 0; row < frame.rows && count >= 0; row++)
    for (int column = 0; column < frame.columns && count >= 0; column++) {
      const bly_model_ctu_t *ctu = &encoding->ctus[(size_t)row * frame.columns + column];
      if (ctu->fallback) continue;
      bly_ctu_pos_t pos;
      pos.frame = &frame;
      pos.row = row;
      pos.column = column;
      pos.above_available = row > 0 && frame.inter_row_en;
      pos.left_available = column > 0;
      pos.first_in_slice = column == 0;
      pos.qp = ctu->qp;
      bly_states_t snapshot;
      memcpy(snapshot.state, ctu->snapshot, sizeof(snapshot.state));
      bly_candidates_t candidates;
      bly_search(&pos, &candidates);
      bly_decision_t coded, other;
      int64_t sample_cost;
      bly_decide(&pos, &candidates, &snapshot, &coded, &sample_cost);
      pos.frame = &without;
      bly_decide(&pos, &candidates, &snapshot, &other, &sample_cost);
      int same = coded.split16 == ctu->split16 &&
                 memcmp(coded.luma_mode, ctu->luma_mode, sizeof(coded.luma_mode)) == 0;
      for (int q = 0; q < 4; q++) same &= coded.split8[q] == (ctu->split16 && ctu->split8[q]);
      if (!same) {
        count = -2;
        break;
      }
      int differs = other.split16 != coded.split16;
      for (int q = 0; q < 4; q++) differs |= other.split8[q] != coded.split8[q];
      count += differs;
    }
  for (int c = 0; c < 3; c++) free(frame.original[c]);
  return count;
}

static int recon_sample(uint16_t *const recon[3], int width, int component, int x, int y) {
  int stride = component ? width / 2 : width;
  return recon[component][(size_t)y * stride + x];
}

int bly_tb_model_recon(int id, int component, int x, int y) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding) return -1;
  return recon_sample(encoding->model_recon, encoding->padded_width, component, x, y);
}

void bly_tb_slice_clear(void) { slice_beat_count = 0; }

void bly_tb_slice_push(int64_t beat) {
  if (slice_beat_count < MAX_SLICE_BEATS) slice_beats[slice_beat_count++] = (uint64_t)beat;
}

int bly_tb_slice_decode(int id, int row) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding) return -1;
  (void)row;
  uint8_t *bytes = malloc((size_t)slice_beat_count * 8 + 1);
  for (int i = 0; i < slice_beat_count; i++)
    for (int b = 0; b < 8; b++) bytes[i * 8 + b] = (uint8_t)(slice_beats[i] >> (8 * b));
  int status = decode_into(encoding, bytes, (size_t)slice_beat_count * 8, encoding->rtl_recon);
  free(bytes);
  last_decoded = id;
  return status;
}

int bly_tb_slice_recon(int component, int x, int y) {
  encoding_t *encoding = encoding_get(last_decoded);
  if (!encoding) return -1;
  return recon_sample(encoding->rtl_recon, encoding->padded_width, component, x, y);
}

void bly_tb_observe(int id, int component, int x, int y, int value) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding) return;
  int stride = component ? encoding->padded_width / 2 : encoding->padded_width;
  encoding->observed[component][(size_t)y * stride + x] = (uint16_t)value;
}

/* A row whose slice was cut or dropped is taken from the observation port, so that the next
   slice decodes against the row above that the encoder really used. */
void bly_tb_slice_skip(int id, int row) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding) return;
  for (int component = 0; component < 3; component++) {
    int size = component ? 8 : 16;
    int stride = component ? encoding->padded_width / 2 : encoding->padded_width;
    size_t first = (size_t)row * size * stride;
    memcpy(encoding->rtl_recon[component] + first, encoding->observed[component] + first,
           (size_t)size * stride * sizeof(uint16_t));
  }
}

/* Samples of one decoded RTL slice that differ from what the observation port showed. */
int bly_tb_slice_mismatches(int id, int row) {
  encoding_t *encoding = encoding_get(id);
  if (!encoding) return -1;
  int mismatches = 0;
  int components = encoding->chroma_420 ? 3 : 1;
  for (int component = 0; component < components; component++) {
    int size = component ? 8 : 16;
    int stride = component ? encoding->padded_width / 2 : encoding->padded_width;
    for (int y = row * size; y < (row + 1) * size; y++)
      for (int x = 0; x < stride; x++) {
        size_t index = (size_t)y * stride + x;
        mismatches += encoding->rtl_recon[component][index] != encoding->observed[component][index];
      }
  }
  return mismatches;
}

void bly_tb_release(int id) {
  encoding_t *encoding = encoding_get(id);
  if (encoding) encoding_free(encoding);
}
