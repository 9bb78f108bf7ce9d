/* Vectors for the reconstruct rate tables: a snapshot, the QP and bit depth of the CTU, and the
 * four rate tables that the Encoder algorithm builds from them with the C model's bin costs. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "bly_model.h"
#include "bly_model_int.h"

#define CLASSES 3
#define GROUPS 3
#define KINDS 6
#define TABLES 4

static uint64_t seed_state;

static uint32_t draw(void) {
  seed_state = seed_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (uint32_t)(seed_state >> 33);
}

static int draw_range(int low, int high) { return low + (int)(draw() % (uint32_t)(high - low + 1)); }

/* rho0 of the Encoder algorithm, rate terms section, for luma or chroma */
static int rho0(const bly_states_t *states, int luma, int state, int position_class, int kind) {
  int d = state > 1 ? state - 1 : 0;
  int e = state >> 1;
  int sig = luma ? 48 + 9 * d + 3 * position_class : 75 + 6 * d + 3 * position_class;
  int gt1 = luma ? 93 + 4 * e : 101 + 2 * e;
  int par = luma ? 105 : 109;
  int gt3 = luma ? 111 : 115;
  if (kind == 0) return bly_bin_cost(states, sig, 0);
  if (kind == 1) return bly_bin_cost(states, sig, 1) + bly_bin_cost(states, gt1, 0) + 16;
  int parity = (kind == 2 || kind == 4) ? 0 : 1;
  int greater3 = kind >= 4;
  return bly_bin_cost(states, sig, 1) + bly_bin_cost(states, gt1, 1) +
         bly_bin_cost(states, par, parity) + bly_bin_cost(states, gt3, greater3) + 16;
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

  /* tables in the order of the RTL set: luma 4x4, 8x8, 16x16, then chroma 8x8 */
  static const int table_log2[TABLES] = {2, 3, 4, 3};
  static const int table_luma[TABLES] = {1, 1, 1, 0};
  static const int group_state[GROUPS] = {0, 2, 3};

  for (int vector = 0; vector < count; vector++) {
    int depth = 8 + 2 * draw_range(0, 2);
    int qp_max = 51 + 6 * (depth - 8);
    int qp = draw_range(0, 3) == 0 ? (draw_range(0, 1) ? 0 : qp_max) : draw_range(0, qp_max);
    int gap = draw_range(0, 7) == 0 ? draw_range(1, 2) : 0;
    int reset = draw_range(0, 31) == 0;
    bly_states_t states;
    int kind_of_states = draw_range(0, 3);
    if (kind_of_states == 0) {
      bly_states_init(&states);
    } else if (kind_of_states == 1) {
      int edge = draw_range(0, 1) ? 0 : 127;
      for (int i = 0; i < NUM_CONTEXTS; i++) states.state[i] = (uint8_t)edge;
    } else {
      for (int i = 0; i < NUM_CONTEXTS; i++) states.state[i] = (uint8_t)draw_range(0, 127);
    }
    int64_t lambda = bly_lambda(qp, depth);

    fprintf(out, "%d %d %d %d %d", gap, reset, depth, qp, NUM_CONTEXTS);
    for (int i = 0; i < NUM_CONTEXTS; i++) fprintf(out, " %d", states.state[i]);
    for (int table = 0; table < TABLES; table++) {
      int k = 2 * (depth + table_log2[table] - 15);
      int k_minus = k < 0 ? -k : 0;
      int classes = table_luma[table] ? 3 : 2;
      fprintf(out, " %lld", (long long)((lambda << k_minus) >> bly_lambda_frac_bits()));
      for (int position_class = 0; position_class < classes; position_class++)
        for (int group = 0; group < GROUPS; group++)
          for (int kind = 0; kind < KINDS; kind++) {
            int64_t rate = rho0(&states, table_luma[table], group_state[group], position_class, kind);
            fprintf(out, " %lld",
                    (long long)(((lambda * rate) << k_minus) >> (bly_lambda_frac_bits() + 4)));
          }
    }
    fprintf(out, "\n");
  }
  fclose(out);
  return 0;
}
