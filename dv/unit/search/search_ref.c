#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* Candidates of the C model for one CTU of a random picture, read back by the search testbench */

static bly_frame_t frame;
static bly_candidates_t result;
static uint32_t random_state;

static uint32_t next_random(void) {
  random_state = random_state * 1103515245u + 12345u;
  return random_state >> 8;
}

/* Each CTU gets flat, gradient, noisy or full-scale content so that sums reach their widths */
static void fill_plane(uint16_t *plane, int width, int height, int unit, int bit_depth) {
  int maximum = (1 << bit_depth) - 1;
  for (int cy = 0; cy < height; cy += unit)
    for (int cx = 0; cx < width; cx += unit) {
      int kind = (int)(next_random() % 4);
      int base = (int)(next_random() % (uint32_t)(maximum + 1));
      for (int y = cy; y < cy + unit; y++)
        for (int x = cx; x < cx + unit; x++) {
          int value;
          if (kind == 0) value = base;
          else if (kind == 1) value = base + 3 * (x - cx) - 2 * (y - cy);
          else if (kind == 2) value = (int)(next_random() % (uint32_t)(maximum + 1));
          else value = ((x ^ y) & 1) ? maximum : 0;
          plane[y * width + x] = (uint16_t)(value < 0 ? 0 : value > maximum ? maximum : value);
        }
    }
}

int search_ref_setup(int columns, int rows, int bit_depth, int base_qp, int seed) {
  for (int c = 0; c < 3; c++) {
    free(frame.original[c]);
    free(frame.recon[c]);
  }
  memset(&frame, 0, sizeof frame);
  random_state = (uint32_t)seed;
  frame.width = columns * CTU_SIZE;
  frame.height = rows * CTU_SIZE;
  frame.columns = columns;
  frame.rows = rows;
  frame.padded_width = frame.width;
  frame.padded_height = frame.height;
  frame.bit_depth = bit_depth;
  frame.depth_code = (bit_depth - 8) / 2;
  frame.chroma_420 = 1;
  frame.base_qp = base_qp;
  frame.tools = BLY_MODEL_TOOLS_SECOND_RELEASE;
  for (int c = 0; c < 3; c++) {
    int width = c ? frame.width / 2 : frame.width;
    int height = c ? frame.height / 2 : frame.height;
    int unit = c ? CTU_SIZE / 2 : CTU_SIZE;
    frame.original[c] = malloc(sizeof(uint16_t) * (size_t)(width * height));
    frame.recon[c] = malloc(sizeof(uint16_t) * (size_t)(width * height));
    if (!frame.original[c] || !frame.recon[c]) return -1;
    fill_plane(frame.original[c], width, height, unit, bit_depth);
    fill_plane(frame.recon[c], width, height, unit, bit_depth);
  }
  return 0;
}

int search_ref_original(int component, int x, int y) {
  int width = component ? frame.width / 2 : frame.width;
  return frame.original[component][y * width + x];
}

int search_ref_recon(int component, int x, int y) {
  int width = component ? frame.width / 2 : frame.width;
  return frame.recon[component][y * width + x];
}

void search_ref_run(int row, int column, int above_available, int left_available, int qp) {
  bly_ctu_pos_t pos;
  memset(&pos, 0, sizeof pos);
  pos.frame = &frame;
  pos.row = row;
  pos.column = column;
  pos.above_available = above_available;
  pos.left_available = left_available;
  pos.qp = qp;
  bly_search(&pos, &result);
}

int search_ref_mode(int block, int rank) { return result.mode[block][rank]; }

int64_t search_ref_cost(int block, int rank) { return result.cost[block][rank]; }

int search_ref_chroma(int rank) { return result.chroma_mode[rank]; }

int64_t search_ref_complexity(void) { return result.complexity; }
