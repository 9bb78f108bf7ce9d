/* Vectors for the 4x4 loop trellis: rate table, coefficients, and the model's levels and
 * dequantized coefficients. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model.h"
#include "bly_model_int.h"

#define CLASSES 3
#define GROUPS 3
#define KINDS 6

static uint64_t seed_state;

static uint32_t draw(void) {
  seed_state = seed_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(seed_state >> 33);
}

static int draw_range(int low, int high) { return low + (int)(draw() % (uint32_t)(high - low + 1)); }

/* rho0 of the Encoder algorithm for 4x4 luma, from the context numbers of its table */
static int rho0(const bly_states_t *states, int state, int position_class, int kind) {
  int d = state > 1 ? state - 1 : 0;
  int e = state >> 1;
  int sig = 48 + 9 * d + 3 * position_class;
  int gt1 = 93 + 4 * e;
  int par = 105;
  int gt3 = 111;
  if (kind == 0) return bly_bin_cost(states, sig, 0);
  if (kind == 1) return bly_bin_cost(states, sig, 1) + bly_bin_cost(states, gt1, 0) + 16;
  int parity = (kind == 2 || kind == 4) ? 0 : 1;
  int greater3 = kind >= 4;
  return bly_bin_cost(states, sig, 1) + bly_bin_cost(states, gt1, 1) +
         bly_bin_cost(states, par, parity) + bly_bin_cost(states, gt3, greater3) + 16;
}

static void coefficients(int32_t *coef, int depth) {
  int kind = draw_range(0, 5);
  for (int i = 0; i < 16; i++) {
    switch (kind) {
      case 0: coef[i] = draw_range(-32768, 32767); break;
      case 1: coef[i] = draw_range(-300, 300); break;
      case 2: {
        static const int32_t edge[] = {-32768, 32767, -1, 0, 1, 32766, -32767};
        coef[i] = edge[draw_range(0, 6)];
        break;
      }
      case 3: coef[i] = draw_range(-40, 40); break;
      case 4: coef[i] = (i < 4 ? draw_range(-4000, 4000) : draw_range(-20, 20)) << (depth - 8); break;
      default: coef[i] = draw_range(0, 3) == 0 ? draw_range(-2000, 2000) : 0; break;
    }
    coef[i] = coef[i] < -32768 ? -32768 : coef[i] > 32767 ? 32767 : coef[i];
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
  static const int group_state[GROUPS] = {0, 2, 3};
  for (int vector = 0; vector < count; vector++) {
    int depth = 8 + 2 * draw_range(0, 2);
    int qp_max = 51 + 6 * (depth - 8);
    int qp = draw_range(0, 3) == 0 ? (draw_range(0, 1) ? 0 : qp_max) : draw_range(0, qp_max);
    bly_states_t states;
    if (draw_range(0, 3) == 0) {
      bly_states_init(&states);
    } else {
      for (int i = 0; i < NUM_CONTEXTS; i++) states.state[i] = (uint8_t)draw_range(0, 127);
    }
    int k_minus = 2 * (15 - depth - 2);
    int64_t lambda = bly_lambda(qp, depth);
    int64_t unit = (lambda << k_minus) >> bly_lambda_frac_bits();

    int32_t coef[16], levels[16], dequantized[16];
    coefficients(coef, depth);
    if (bly_model_trellis(4, 1, qp, depth, states.state, coef, levels) != 0) {
      fprintf(stderr, "model refused depth %d qp %d\n", depth, qp);
      return 1;
    }
    bly_dequant(4, qp, depth, 1, levels, dequantized);

    fprintf(out, "%d %d %lld", depth, qp, (long long)unit);
    for (int position_class = 0; position_class < CLASSES; position_class++)
      for (int group = 0; group < GROUPS; group++)
        for (int kind = 0; kind < KINDS; kind++) {
          int64_t rate = rho0(&states, group_state[group], position_class, kind);
          fprintf(out, " %lld",
                  (long long)(((lambda * rate) << k_minus) >> (bly_lambda_frac_bits() + 4)));
        }
    for (int i = 0; i < 16; i++) fprintf(out, " %d", coef[i]);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", levels[i]);
    for (int i = 0; i < 16; i++) fprintf(out, " %d", dequantized[i]);
    fprintf(out, "\n");
  }
  fclose(out);
  return 0;
}
