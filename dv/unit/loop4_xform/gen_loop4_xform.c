/* Vectors for the 4x4 loop transforms: residual and coefficient blocks with the C model's forward
 * and inverse transforms of every MTS pair. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "bly_model.h"
#include "bly_model_int.h"

static uint64_t seed_state;

static uint32_t draw(void) {
  seed_state = seed_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(seed_state >> 33);
}

static int draw_range(int low, int high) { return low + (int)(draw() % (uint32_t)(high - low + 1)); }

/* Residuals within +-(2^bd - 1): random, full-scale sign patterns, small, or one corner */
static void residual_block(int32_t *residual, int depth) {
  int maximum = (1 << depth) - 1;
  int kind = draw_range(0, 3);
  for (int i = 0; i < 16; i++) {
    switch (kind) {
      case 0: residual[i] = draw_range(-maximum, maximum); break;
      case 1: residual[i] = draw_range(0, 1) ? maximum : -maximum; break;
      case 2: residual[i] = draw_range(-6, 6); break;
      default: residual[i] = i == 0 ? draw_range(-maximum, maximum) : 0; break;
    }
  }
}

/* Dequantized coefficients: full 16-bit range, the edges, or a sparse block */
static void coefficient_block(int32_t *coefficients) {
  int kind = draw_range(0, 2);
  for (int i = 0; i < 16; i++) {
    switch (kind) {
      case 0: coefficients[i] = draw_range(-32768, 32767); break;
      case 1: coefficients[i] = draw_range(0, 1) ? 32767 : -32768; break;
      default: coefficients[i] = draw_range(0, 3) == 0 ? draw_range(-4000, 4000) : 0; break;
    }
  }
}

int main(int argc, char **argv) {
  if (argc != 4) {
    fprintf(stderr, "usage: %s seed count out\n", argv[0]);
    return 2;
  }
  seed_state = strtoull(argv[1], NULL, 0) * 2654435761ULL + 1;
  int count = atoi(argv[2]);
  FILE *out = fopen(argv[3], "w");
  if (!out) {
    perror(argv[3]);
    return 1;
  }
  for (int vector = 0; vector < count; vector++) {
    int depth = 8 + 2 * draw_range(0, 2);
    int pair = vector % 5;
    int32_t residual[16], forward[16], coefficients[16], inverse[16];
    residual_block(residual, depth);
    coefficient_block(coefficients);
    bly_forward(4, pair, residual, forward, depth);
    bly_inverse(4, pair, coefficients, inverse, depth);
    fprintf(out, "%d %d", depth, pair);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", residual[i]);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", forward[i]);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", coefficients[i]);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", inverse[i]);
    fprintf(out, "\n");
  }
  fclose(out);
  return 0;
}
