#include <stdint.h>
#include <string.h>

#include "bly_model.h"
#include "bly_model_int.h"

/* DPI front of the model's trellis; the testbench loads a snapshot and a TU, then reads levels */

static uint8_t states[NUM_CONTEXTS];
static int32_t coefficients[256];
static int32_t levels[256];
static int scan[256][2];

void trellis_ref_state(int index, int value) { states[index] = (uint8_t)value; }

void trellis_ref_coefficient(int index, int value) { coefficients[index] = value; }

int trellis_ref_run(int size, int luma, int qp, int bit_depth) {
  memset(levels, 0, sizeof(levels));
  return bly_model_trellis(size, luma, qp, bit_depth, states, coefficients, levels);
}

int trellis_ref_level(int index) { return levels[index]; }

long long trellis_ref_lambda(int qp, int bit_depth) { return (long long)bly_lambda(qp, bit_depth); }

/* Raster index of scan position i */
int trellis_ref_scan(int size, int i) {
  bly_scan_order(size, scan);
  return scan[i][1] * size + scan[i][0];
}

int trellis_ref_class(int luma, int size, int raster) {
  return bly_position_class(luma, raster % size, raster / size);
}
