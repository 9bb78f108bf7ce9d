/* Vectors for the 4x4 loop predictor: raw references as the lane gathers them, run flags, mode,
 * and the C model's prediction. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model.h"
#include "bly_model_int.h"

#define COLUMNS 3
#define TABLE_BYTES 5120
#define LOOP_TABLE_BYTES 1024

static uint64_t seed_state;

static uint32_t draw(void) {
  seed_state = seed_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(seed_state >> 33);
}

static int draw_range(int low, int high) { return low + (int)(draw() % (uint32_t)(high - low + 1)); }

static int z_of(int unit_x, int unit_y) {
  return (unit_y >> 1 & 1) << 3 | (unit_x >> 1 & 1) << 2 | (unit_y & 1) << 1 | (unit_x & 1);
}

static int load_table(const char *path, uint8_t *table) {
  FILE *in = fopen(path, "r");
  if (!in) {
    perror(path);
    return -1;
  }
  char text[256];
  int word = 0;
  while (fgets(text, sizeof text, in) && word < TABLE_BYTES / 4) {
    if (text[0] == '#' || text[0] == '\n') continue;
    unsigned long value = strtoul(text, NULL, 16);
    for (int b = 0; b < 4; b++) table[4 * word + b] = (uint8_t)(value >> (8 * b));
    word++;
  }
  fclose(in);
  if (word != TABLE_BYTES / 4) {
    fprintf(stderr, "%s: %d words, expected %d\n", path, word, TABLE_BYTES / 4);
    return -1;
  }
  return 0;
}

/* Sample value of a picture area: smooth, noisy or at the extremes of the range */
static int draw_sample(int kind, int depth, int base, int x, int y) {
  int maximum = (1 << depth) - 1;
  int value;
  switch (kind) {
    case 0: value = draw_range(0, maximum); break;
    case 1: value = base + 3 * x - 2 * y + draw_range(-2, 2); break;
    case 2: value = draw_range(0, 1) ? maximum : 0; break;
    default: value = base + draw_range(-8, 8); break;
  }
  return value < 0 ? 0 : value > maximum ? maximum : value;
}

int main(int argc, char **argv) {
  if (argc != 4 && argc != 5) {
    fprintf(stderr, "usage: %s seed count out [weights]\n", argv[0]);
    return 2;
  }
  seed_state = strtoull(argv[1], NULL, 0) * 2654435761ULL + 1;
  int count = atoi(argv[2]);
  static uint8_t table[TABLE_BYTES];
  if (argc == 5) {
    if (load_table(argv[4], table)) return 1;
  } else {
    for (int i = 0; i < TABLE_BYTES; i++) table[i] = (uint8_t)draw();
  }
  FILE *out = fopen(argv[3], "w");
  if (!out) {
    perror(argv[3]);
    return 1;
  }
  for (int i = 0; i < LOOP_TABLE_BYTES; i++) fprintf(out, "%d%c", table[i], i % 64 == 63 ? '\n' : ' ');

  static uint16_t plane[(2 * CTU_SIZE) * (COLUMNS * CTU_SIZE)];
  for (int vector = 0; vector < count; vector++) {
    int depth = 8 + 2 * draw_range(0, 2);
    int kind = draw_range(0, 3);
    int base = draw_range(0, (1 << depth) - 1);
    bly_frame_t frame;
    memset(&frame, 0, sizeof frame);
    frame.columns = COLUMNS;
    frame.rows = 2;
    frame.padded_width = COLUMNS * CTU_SIZE;
    frame.padded_height = 2 * CTU_SIZE;
    frame.bit_depth = depth;
    frame.mip_table = table;
    frame.recon[0] = plane;
    for (int y = 0; y < 2 * CTU_SIZE; y++)
      for (int x = 0; x < COLUMNS * CTU_SIZE; x++)
        plane[y * COLUMNS * CTU_SIZE + x] = (uint16_t)draw_sample(kind, depth, base, x, y);

    bly_ctu_pos_t pos;
    memset(&pos, 0, sizeof pos);
    pos.frame = &frame;
    pos.row = 1;
    pos.column = draw_range(0, COLUMNS - 1);
    pos.left_available = pos.column > 0;
    pos.above_available = draw_range(0, 3) != 0;

    uint16_t inside[CTU_SIZE * CTU_SIZE];
    for (int y = 0; y < CTU_SIZE; y++)
      for (int x = 0; x < CTU_SIZE; x++)
        inside[y * CTU_SIZE + x] = (uint16_t)draw_sample(kind, depth, base, x, y + 16);

    int block_x = draw_range(0, 3);
    int block_y = draw_range(0, 3);
    int x0 = 4 * block_x;
    int y0 = 4 * block_y;
    int own = z_of(block_x, block_y);

    int mip = draw_range(0, 2) == 0;
    int transpose = draw_range(0, 1);
    int matrix = draw_range(0, 15);
    int index = draw_range(0, 4) == 0 ? draw_range(0, 1) : draw_range(0, 34);
    int code = mip ? MODE_MIP | (transpose ? MODE_TRANSPOSE : 0) | matrix : index;

    int16_t prediction[16];
    bly_predict(&pos, 0, 1, inside, CTU_SIZE, x0, y0, 4, code, prediction);

    /* Raw references and run flags as the lane hands them over, garbage where unavailable */
    int stride = COLUMNS * CTU_SIZE;
    int above[8], left[8], above_ok[8], left_ok[8], corner, corner_ok;
    int ctu_x = pos.column * CTU_SIZE;
    int ctu_y = pos.row * CTU_SIZE;
    for (int i = 0; i < 8; i++) {
      int x = x0 + i;
      above[i] = draw_range(0, (1 << depth) - 1);
      above_ok[i] = 0;
      if (y0 == 0) {
        int column_ok = x < CTU_SIZE || (x < 2 * CTU_SIZE && pos.column + 1 < COLUMNS);
        if (column_ok) above[i] = plane[(ctu_y - 1) * stride + ctu_x + x];
        above_ok[i] = pos.above_available && column_ok;
      } else if (x < CTU_SIZE) {
        above[i] = inside[(y0 - 1) * CTU_SIZE + x];
        above_ok[i] = i < 4 || z_of(x / 4, block_y - 1) < own;
      }
      int y = y0 + i;
      left[i] = draw_range(0, (1 << depth) - 1);
      left_ok[i] = 0;
      if (y < CTU_SIZE) {
        if (x0 == 0) {
          if (pos.column > 0) left[i] = plane[(ctu_y + y) * stride + ctu_x - 1];
          left_ok[i] = pos.left_available;
        } else {
          left[i] = inside[y * CTU_SIZE + x0 - 1];
          left_ok[i] = i < 4 || z_of(block_x - 1, y / 4) < own;
        }
      }
    }
    if (x0 == 0 && y0 == 0) {
      corner_ok = pos.above_available && pos.left_available;
      corner = corner_ok ? plane[(ctu_y - 1) * stride + ctu_x - 1] : draw_range(0, (1 << depth) - 1);
    } else if (x0 == 0) {
      corner_ok = pos.left_available;
      corner = corner_ok ? plane[(ctu_y + y0 - 1) * stride + ctu_x - 1]
                         : draw_range(0, (1 << depth) - 1);
    } else if (y0 == 0) {
      corner_ok = pos.above_available;
      corner = plane[(ctu_y - 1) * stride + ctu_x + x0 - 1];
    } else {
      corner_ok = 1;
      corner = inside[(y0 - 1) * CTU_SIZE + x0 - 1];
    }
    int runs = left_ok[4] | left_ok[0] << 1 | corner_ok << 2 | above_ok[0] << 3 | above_ok[4] << 4;

    fprintf(out, "%d %d %d %d %d", depth, mip, transpose, mip ? matrix : index, runs);
    for (int i = 0; i < 8; i++) fprintf(out, " %d", above[i]);
    for (int i = 0; i < 8; i++) fprintf(out, " %d", left[i]);
    fprintf(out, " %d", corner);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", prediction[i]);
    fprintf(out, "\n");
  }
  fclose(out);
  return 0;
}
