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

/* Context state of the slice start, before any adaptation */
int trellis_ref_initial_state(int index) {
  bly_states_t initial;
  bly_states_init(&initial);
  return index >= 0 && index < NUM_CONTEXTS ? initial.state[index] : 64;
}

/* A residual of plus or minus the largest sample value through the model's forward transform.
   Kind 0 is positive everywhere, 1 negative, 2 a checkerboard, 3 alternating rows, 4 alternating
   columns and 5 random signs. The coefficients replace those of the last TU loaded. */
void trellis_ref_full_scale(int size, int pair, int bit_depth, int kind, int seed) {
  int32_t residual[256];
  int top = (1 << bit_depth) - 1;
  uint32_t random = 0x2545f491u ^ (uint32_t)seed;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      int negative;
      random ^= random << 13;
      random ^= random >> 17;
      random ^= random << 5;
      switch (kind) {
        case 0: negative = 0; break;
        case 1: negative = 1; break;
        case 2: negative = (x + y) & 1; break;
        case 3: negative = y & 1; break;
        case 4: negative = x & 1; break;
        default: negative = random & 1; break;
      }
      residual[y * size + x] = negative ? -top : top;
    }
  bly_forward(size, pair, residual, coefficients, bit_depth);
}

int trellis_ref_coefficient_of(int index) { return coefficients[index]; }
