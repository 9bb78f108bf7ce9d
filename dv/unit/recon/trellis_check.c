/* Levels and dependent dequantization of the C model for TUs read from stdin, so that the
 * reconstruct reference can be checked against the model. Each input line holds the size, luma
 * flag, QP, bit depth, 117 context states and the coefficients in raster order. */
#include <stdint.h>
#include <stdio.h>

#include "bly_model.h"
#include "bly_model_int.h"

int main(void) {
  int size, luma, qp, depth;
  while (scanf("%d %d %d %d", &size, &luma, &qp, &depth) == 4) {
    bly_states_t states;
    int32_t coef[256], levels[256], values[256];
    for (int i = 0; i < NUM_CONTEXTS; i++) {
      int state;
      if (scanf("%d", &state) != 1) return 1;
      states.state[i] = (uint8_t)state;
    }
    for (int i = 0; i < size * size; i++) {
      int value;
      if (scanf("%d", &value) != 1) return 1;
      coef[i] = value;
    }
    if (bly_model_trellis(size, luma, qp, depth, states.state, coef, levels) != 0) {
      printf("refused\n");
      continue;
    }
    bly_dequant(size, qp, depth, 1, levels, values);
    for (int i = 0; i < size * size; i++) printf("%d ", levels[i]);
    for (int i = 0; i < size * size; i++) printf("%d ", values[i]);
    printf("\n");
  }
  return 0;
}
