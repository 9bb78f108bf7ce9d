#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* Candidates of the C model for one CTU of a random picture, read back by the search testbench */

static bly_frame_t frame;
static bly_candidates_t result;
static uint32_t random_state;
static uint8_t mip_table[BLY_MODEL_MIP_TABLE_BYTES];
static int mip_mode[21][3];
static uint32_t mip_cost[21][3];

static void mip_lists(const bly_ctu_pos_t *pos);

static uint32_t next_random(void) {
  random_state = random_state * 1103515245u + 12345u;
  return random_state >> 8;
}

/* Each CTU gets flat, gradient, noisy or full-scale content so that sums reach their widths */
static void fill_plane(uint16_t *plane, int width, int height, int unit, int bit_depth,
                       int directed) {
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
          if (directed) value = (x ^ y) & 1 ? (cx / unit + cy / unit) % 3 * maximum / 2 : base;
          plane[y * width + x] = (uint16_t)(value < 0 ? 0 : value > maximum ? maximum : value);
        }
    }
}

/* Random weights, or in a directed frame the extremes -128 and 127 in runs, so that dot products
   and the clip reach their limits */
static void fill_table(int directed) {
  for (int i = 0; i < BLY_MODEL_MIP_TABLE_BYTES; i++) {
    if (!directed) mip_table[i] = (uint8_t)next_random();
    else mip_table[i] = (i / 3 + i / 64) % 2 ? 0x7F : 0x80;
  }
}

int search_ref_setup(int columns, int rows, int bit_depth, int base_qp, int seed, int directed) {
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
  frame.tools = BLY_MODEL_TOOLS_SECOND_RELEASE | BLY_MODEL_TOOL_MIP;
  fill_table(directed);
  frame.mip_table = mip_table;
  for (int c = 0; c < 3; c++) {
    int width = c ? frame.width / 2 : frame.width;
    int height = c ? frame.height / 2 : frame.height;
    int unit = c ? CTU_SIZE / 2 : CTU_SIZE;
    frame.original[c] = malloc(sizeof(uint16_t) * (size_t)(width * height));
    frame.recon[c] = malloc(sizeof(uint16_t) * (size_t)(width * height));
    if (!frame.original[c] || !frame.recon[c]) return -1;
    fill_plane(frame.original[c], width, height, unit, bit_depth, directed);
    fill_plane(frame.recon[c], width, height, unit, bit_depth, directed);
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

int search_ref_table_word(int word) {
  return (int)((uint32_t)mip_table[4 * word] | (uint32_t)mip_table[4 * word + 1] << 8 |
               (uint32_t)mip_table[4 * word + 2] << 16 | (uint32_t)mip_table[4 * word + 3] << 24);
}

void search_ref_run(int row, int column, int above_available, int left_available, int qp,
                    int mip_en) {
  bly_ctu_pos_t pos;
  memset(&pos, 0, sizeof pos);
  pos.frame = &frame;
  pos.row = row;
  pos.column = column;
  pos.above_available = above_available;
  pos.left_available = left_available;
  pos.qp = qp;
  frame.mip_en = mip_en;
  bly_search(&pos, &result);
  mip_lists(&pos);
}

/* MIP-ONLY LISTS
   The three best MIP modes of every block from the model's predictor, with the Hadamard cost and
   mode bits of the Encoder algorithm written out here, to check the MIP list before the merge */
static long hadamard(const int32_t *block, int stride, int n) {
  int32_t work[64];
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) work[y * n + x] = block[y * stride + x];
  for (int span = 1; span < n; span <<= 1)
    for (int i = 0; i < n; i++)
      for (int j = 0; j < n; j += 2 * span)
        for (int k = j; k < j + span; k++) {
          int32_t a = work[i * n + k], b = work[i * n + k + span];
          work[i * n + k] = a + b;
          work[i * n + k + span] = a - b;
        }
  for (int span = 1; span < n; span <<= 1)
    for (int i = 0; i < n; i++)
      for (int j = 0; j < n; j += 2 * span)
        for (int k = j; k < j + span; k++) {
          int32_t a = work[k * n + i], b = work[(k + span) * n + i];
          work[k * n + i] = a + b;
          work[(k + span) * n + i] = a - b;
        }
  long sum = 0;
  for (int i = 0; i < n * n; i++) sum += labs(work[i]);
  return sum;
}

static void mip_lists(const bly_ctu_pos_t *pos) {
  static const int sqrt_lambda[6] = {193, 217, 244, 273, 307, 344};
  long lambda = (long)sqrt_lambda[pos->qp % 6] << (pos->qp / 6);
  uint16_t original[CTU_SIZE * CTU_SIZE];
  for (int y = 0; y < CTU_SIZE; y++)
    for (int x = 0; x < CTU_SIZE; x++)
      original[y * CTU_SIZE + x] =
          frame.original[0][(pos->row * CTU_SIZE + y) * frame.width + pos->column * CTU_SIZE + x];
  for (int b = 0; b < 21; b++) {
    int x0, y0, size;
    bly_block_position(b, &x0, &y0, &size);
    int matrices = size == 4 ? 16 : size == 8 ? 8 : 6;
    int bits = size == 4 ? 6 : 5;
    for (int i = 0; i < 3; i++) {
      mip_mode[b][i] = 0;
      mip_cost[b][i] = EMPTY_COST;
    }
    if (!frame.mip_en) continue;
    for (int code = MODE_MIP; code < MODE_MIP + 2 * MODE_TRANSPOSE; code++) {
      if ((code & 63) >= matrices) continue;
      int16_t prediction[256];
      int32_t residual[256];
      bly_predict(pos, 0, 0, original, CTU_SIZE, x0, y0, size, code, prediction);
      for (int y = 0; y < size; y++)
        for (int x = 0; x < size; x++)
          residual[y * size + x] = original[(y0 + y) * CTU_SIZE + x0 + x] - prediction[y * size + x];
      long satd = 0;
      if (size == 4) satd = (hadamard(residual, 4, 4) + 1) >> 1;
      else
        for (int y = 0; y < size; y += 8)
          for (int x = 0; x < size; x += 8)
            satd += (hadamard(&residual[y * size + x], size, 8) + 2) >> 2;
      uint32_t cost = (uint32_t)(satd + ((lambda * bits) >> 10));
      for (int i = 0; i < 3; i++) {
        if (cost < mip_cost[b][i] || (cost == mip_cost[b][i] && code < mip_mode[b][i])) {
          for (int j = 2; j > i; j--) {
            mip_cost[b][j] = mip_cost[b][j - 1];
            mip_mode[b][j] = mip_mode[b][j - 1];
          }
          mip_cost[b][i] = cost;
          mip_mode[b][i] = code;
          break;
        }
      }
    }
  }
}

int search_ref_mip_mode(int block, int rank) { return mip_mode[block][rank]; }

int64_t search_ref_mip_cost(int block, int rank) { return mip_cost[block][rank]; }

int search_ref_mode(int block, int rank) { return result.mode[block][rank]; }

int64_t search_ref_cost(int block, int rank) { return result.cost[block][rank]; }

int search_ref_chroma(int rank) { return result.chroma_mode[rank]; }

int64_t search_ref_complexity(void) { return result.complexity; }
