#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model.h"
#include "bly_model_int.h"

static uint8_t states[NUM_CONTEXTS];
static int32_t coefficients[256];
static int32_t levels[256];
static int32_t dequantized[256];
static int scan[256][2];

void feed_ref_state(int index, int value) { states[index] = (uint8_t)value; }

int feed_ref_initial_state(int index) {
  bly_states_t initial;
  bly_states_init(&initial);
  return index >= 0 && index < NUM_CONTEXTS ? initial.state[index] : 64;
}

long long feed_ref_lambda(int qp, int bit_depth) { return (long long)bly_lambda(qp, bit_depth); }

void feed_ref_coefficient(int raster, int value) { coefficients[raster] = value; }

/* Levels of one TU from the trellis or the scalar quantizer, and their dequantized values */
int feed_ref_run(int size, int luma, int qp, int bit_depth, int dq) {
  int status = 0;
  memset(levels, 0, sizeof(levels));
  if (dq)
    status = bly_model_trellis(size, luma, qp, bit_depth, states, coefficients, levels);
  else
    bly_quant_scalar(size, qp, bit_depth, coefficients, levels);
  bly_dequant(size, qp, bit_depth, dq, levels, dequantized);
  return status;
}

int feed_ref_level(int raster) { return levels[raster]; }

int feed_ref_dequantized(int raster) { return dequantized[raster]; }

int feed_ref_scan(int size, int i) {
  bly_scan_order(size, scan);
  return scan[i][1] * size + scan[i][0];
}
