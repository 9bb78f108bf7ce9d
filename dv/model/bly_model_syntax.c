#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* CU LAYOUT */
void bly_block_position(int block, int *x, int *y, int *size) {
  if (block < 16) {
    *x = ((block >> 2) & 1) * 8 + (block & 1) * 4;
    *y = ((block >> 3) & 1) * 8 + ((block >> 1) & 1) * 4;
    *size = 4;
  } else if (block < 20) {
    *x = ((block - 16) & 1) * 8;
    *y = ((block - 16) >> 1) * 8;
    *size = 8;
  } else {
    *x = 0;
    *y = 0;
    *size = 16;
  }
}

int bly_cu_list(const bly_decision_t *decision, bly_cu_t cus[16]) {
  int count = 0;
  if (!decision->split16) {
    cus[0] = (bly_cu_t){0, 0, 16, 0};
    return 1;
  }
  for (int quadrant = 0; quadrant < 4; quadrant++) {
    if (!decision->split8[quadrant]) {
      int x, y, size;
      bly_block_position(16 + quadrant, &x, &y, &size);
      cus[count++] = (bly_cu_t){x, y, 8, 4 * quadrant};
      continue;
    }
    for (int j = 0; j < 4; j++) {
      int block = 4 * quadrant + j;
      int x, y, size;
      bly_block_position(block, &x, &y, &size);
      cus[count++] = (bly_cu_t){x, y, 4, block};
    }
  }
  return count;
}

/* MOST PROBABLE MODES */
static int mpm_mode(uint8_t code) { return (code & MODE_MIP) ? MODE_PLANAR : code; }

void bly_mode_map_build(const bly_decision_t *decision, bly_mode_map_t *map) {
  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);
  for (int i = 0; i < count; i++)
    for (int y = cus[i].y / 4; y < (cus[i].y + cus[i].size) / 4; y++)
      for (int x = cus[i].x / 4; x < (cus[i].x + cus[i].size) / 4; x++)
        map->mode[y][x] = (uint8_t)mpm_mode(decision->luma_mode[cus[i].index]);
  map->valid = 1;
}

void bly_mpm_list(int left, int above, int list[3]) {
  if (left == above && left < 2) {
    list[0] = MODE_PLANAR;
    list[1] = MODE_DC;
    list[2] = MODE_VER;
  } else if (left == above) {
    list[0] = left;
    list[1] = 2 + ((left + 29) % 32);
    list[2] = 2 + ((left - 1) % 32);
  } else {
    static const int fill[3] = {MODE_PLANAR, MODE_DC, MODE_VER};
    list[0] = left;
    list[1] = above;
    for (int i = 0; i < 3; i++) {
      if (fill[i] != left && fill[i] != above) {
        list[2] = fill[i];
        break;
      }
    }
  }
}

/* SCAN AND CONTEXT HELPERS */
static void diagonal_order(int size, int order[][2]) {
  int index = 0;
  for (int diagonal = 0; diagonal <= 2 * (size - 1); diagonal++)
    for (int x = 0; x < size; x++) {
      int y = diagonal - x;
      if (y < 0 || y >= size) continue;
      order[index][0] = x;
      order[index][1] = y;
      index++;
    }
}

void bly_scan_order(int size, int scan[256][2]) {
  int groups[16][2];
  int inner[16][2];
  int grid = size / 4;
  diagonal_order(grid, groups);
  diagonal_order(4, inner);
  for (int g = 0; g < grid * grid; g++)
    for (int i = 0; i < 16; i++) {
      scan[16 * g + i][0] = 4 * groups[g][0] + inner[i][0];
      scan[16 * g + i][1] = 4 * groups[g][1] + inner[i][1];
    }
}

int bly_position_class(int luma, int x, int y) {
  int diagonal = x + y;
  if (diagonal < 2) return 0;
  if (!luma) return 1;
  return diagonal < 5 ? 1 : 2;
}

int bly_rice_r2(int sum) {
  if (sum < 12) return 0;
  if (sum < 24) return 1;
  if (sum < 48) return 2;
  return 3;
}

int bly_rice_r3(int sum) {
  if (sum < 4) return 0;
  if (sum < 10) return 1;
  if (sum < 22) return 2;
  if (sum < 46) return 3;
  return 4;
}

static void put_exp_golomb(bly_bins_t *bins, uint32_t value, int order) {
  while (value >= (1u << order)) {
    bly_bins_put(bins, -1, 1);
    value -= 1u << order;
    order++;
  }
  bly_bins_put(bins, -1, 0);
  bly_bins_bypass(bins, value, order);
}

static void put_remainder(bly_bins_t *bins, uint32_t value, int rice) {
  uint32_t prefix = value >> rice;
  if (prefix < 4) {
    for (uint32_t i = 0; i < prefix; i++) bly_bins_put(bins, -1, 1);
    bly_bins_put(bins, -1, 0);
    bly_bins_bypass(bins, value & ((1u << rice) - 1), rice);
    return;
  }
  for (int i = 0; i < 4; i++) bly_bins_put(bins, -1, 1);
  put_exp_golomb(bins, value - (4u << rice), rice + 1);
}

int bly_remainder_bins(int value, int rice) {
  int prefix = value >> rice;
  if (prefix < 4) return prefix + 1 + rice;
  int rest = value - (4 << rice);
  int order = rice + 1;
  int count = 4;
  while (rest >= (1 << order)) {
    count++;
    rest -= 1 << order;
    order++;
  }
  return count + 1 + order;
}

/* RESIDUAL CODING */
typedef struct {
  int in_bypass;   /* the CTU switched to bypass mode */
  int later_reserve; /* Rtu of the TUs after the current one */
} residual_state_t;

static int last_prefix(int value) {
  if (value < 4) return value;
  if (value < 6) return 4;
  if (value < 8) return 5;
  if (value < 12) return 6;
  return 7;
}

static const int prefix_start[8] = {0, 1, 2, 3, 4, 6, 8, 12};
static const int suffix_length[8] = {0, 0, 0, 0, 1, 1, 2, 2};

static int partial_level(int level) { return level < 4 ? level : 4 + (level & 1); }

static void code_last_position(bly_bins_t *bins, int luma, int size, int last_x, int last_y) {
  int offset, shift;
  if (!luma) {
    offset = 10;
    shift = 1;
  } else if (size == 4) {
    offset = 0;
    shift = 0;
  } else if (size == 8) {
    offset = 3;
    shift = 1;
  } else {
    offset = 6;
    shift = 1;
  }
  int maximum = last_prefix(size - 1);
  int prefix[2] = {last_prefix(last_x), last_prefix(last_y)};
  int base[2] = {CTX_LAST_X, CTX_LAST_Y};
  for (int axis = 0; axis < 2; axis++) {
    for (int n = 0; n < prefix[axis]; n++)
      bly_bins_put(bins, base[axis] + offset + (n >> shift), 1);
    if (prefix[axis] < maximum)
      bly_bins_put(bins, base[axis] + offset + (prefix[axis] >> shift), 0);
  }
  int value[2] = {last_x, last_y};
  for (int axis = 0; axis < 2; axis++)
    bly_bins_bypass(bins, (uint32_t)(value[axis] - prefix_start[prefix[axis]]),
                    suffix_length[prefix[axis]]);
}

/* levels holds level (x, y) at levels[y * stride + x] */
static void code_residual(bly_bins_t *bins, const int32_t *levels, int stride, int size, int luma,
                          int dq, int group_reserve, residual_state_t *residual) {
  static int scan[256][2];
  bly_scan_order(size, scan);
  int positions = size * size;
  int grid = size / 4;

  int last = -1;
  for (int i = positions - 1; i >= 0; i--)
    if (levels[scan[i][1] * stride + scan[i][0]] != 0) {
      last = i;
      break;
    }
  int last_x = scan[last][0];
  int last_y = scan[last][1];
  code_last_position(bins, luma, size, last_x, last_y);

  /* Quantizer state of every position in coding order */
  static const int next_state[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};
  int state_at[256];
  int state = 0;
  for (int i = last; i >= 0; i--) {
    state_at[i] = state;
    int level = abs(levels[scan[i][1] * stride + scan[i][0]]);
    state = next_state[state][level & 1];
  }

  int group_flag[4][4];
  memset(group_flag, 0, sizeof(group_flag));
  int last_group = last / 16;
  int group_grid[16][2];
  for (int g = 0; g < grid * grid; g++) {
    group_grid[g][0] = scan[16 * g][0] / 4;
    group_grid[g][1] = scan[16 * g][1] / 4;
  }
  group_flag[group_grid[last_group][1]][group_grid[last_group][0]] = 1;

  int component_class = luma ? 0 : 1;
  int reserve = residual->later_reserve + group_reserve;

  for (int g = last_group; g >= 0; g--) {
    int gx = group_grid[g][0];
    int gy = group_grid[g][1];
    int coded = 1;
    if (g != last_group && g != 0) {
      int right = gx + 1 < grid ? group_flag[gy][gx + 1] : 0;
      int below = gy + 1 < grid ? group_flag[gy + 1][gx] : 0;
      int m = right + below > 0 ? 1 : 0;
      int flag = 0;
      for (int i = 0; i < 16; i++)
        if (levels[scan[16 * g + i][1] * stride + scan[16 * g + i][0]] != 0) flag = 1;
      bly_bins_put(bins, CTX_GROUP + 2 * component_class + m, flag);
      group_flag[gy][gx] = flag;
      coded = flag;
    } else if (g == 0) {
      int flag = 0;
      for (int i = 0; i < 16; i++)
        if (levels[scan[i][1] * stride + scan[i][0]] != 0) flag = 1;
      group_flag[gy][gx] = flag;
    }
    if (!coded) continue;

    int first = g == last_group ? last : 16 * g + 15;
    int positions = first - 16 * g + 1;
    if (!residual->in_bypass &&
        bins->context_bins + 4 * positions + reserve > CONTEXT_BIN_LIMIT)
      residual->in_bypass = 1;
    int flag_mode = !residual->in_bypass;

    /* Pass 1 */
    for (int i = first; i >= 16 * g && flag_mode; i--) {
      int x = scan[i][0];
      int y = scan[i][1];
      int level = abs(levels[y * stride + x]);

      int sum = 0;
      int nonzero = 0;
      static const int template_offset[3][2] = {{1, 0}, {0, 1}, {1, 1}};
      for (int t = 0; t < 3; t++) {
        int nx = x + template_offset[t][0];
        int ny = y + template_offset[t][1];
        if (nx >= size || ny >= size) continue;
        int neighbour = abs(levels[ny * stride + nx]);
        sum += partial_level(neighbour);
        nonzero += neighbour != 0;
      }
      int u = (sum + 1) >> 1;
      if (u > 2) u = 2;
      int gsel = sum - nonzero;
      if (gsel > 3) gsel = 3;
      int p = bly_position_class(luma, x, y);
      int d = dq ? (state_at[i] > 1 ? state_at[i] - 1 : 0) : 0;
      int e = dq ? state_at[i] >> 1 : 0;
      int gchroma = gsel > 1 ? 1 : gsel;

      if (i != last)
        bly_bins_put(bins,
                     luma ? CTX_SIG_LUMA + 9 * d + 3 * p + u : CTX_SIG_CHROMA + 6 * d + 3 * p + u,
                     level != 0);
      if (level == 0) continue;
      bly_bins_put(bins, luma ? CTX_GT1_LUMA + 4 * e + gsel : CTX_GT1_CHROMA + 2 * e + gchroma,
                   level > 1);
      if (level < 2) continue;
      bly_bins_put(bins, luma ? CTX_PAR_LUMA + gsel : CTX_PAR_CHROMA + gchroma, level & 1);
      bly_bins_put(bins, luma ? CTX_GT3_LUMA + gsel : CTX_GT3_CHROMA + gchroma, level > 3);
    }

    /* Pass 2 and pass 3 share the template of full levels */
    for (int pass = 2; pass <= 3; pass++) {
      for (int i = first; i >= 16 * g; i--) {
        int x = scan[i][0];
        int y = scan[i][1];
        int level = abs(levels[y * stride + x]);
        if (pass == 2 && !(flag_mode && level >= 4)) continue;
        if (pass == 3 && flag_mode) continue;
        int sum = 0;
        static const int template_offset[3][2] = {{1, 0}, {0, 1}, {1, 1}};
        for (int t = 0; t < 3; t++) {
          int nx = x + template_offset[t][0];
          int ny = y + template_offset[t][1];
          if (nx >= size || ny >= size) continue;
          sum += abs(levels[ny * stride + nx]);
        }
        if (pass == 2)
          put_remainder(bins, (uint32_t)((level - 4) >> 1), bly_rice_r2(sum));
        else
          put_remainder(bins, (uint32_t)(i == last ? level - 1 : level), bly_rice_r3(sum));
      }
    }

    /* Pass 4 */
    for (int i = first; i >= 16 * g; i--) {
      int value = levels[scan[i][1] * stride + scan[i][0]];
      if (value != 0) bly_bins_put(bins, -1, value < 0);
    }
  }
}

/* CTU SYNTAX */
static const int tu_reserve_luma[3] = {11, 17, 33}; /* 4x4, 8x8, 16x16 */
static const int group_reserve_luma[3] = {0, 2, 14};
#define TU_RESERVE_CHROMA 13
#define GROUP_RESERVE_CHROMA 2

static int size_class(int size) { return size == 4 ? 0 : size == 8 ? 1 : 2; }

static int all_zero(const int32_t *levels, int stride, int size) {
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      if (levels[y * stride + x]) return 0;
  return 1;
}

static void code_luma_mode(bly_bins_t *bins, const bly_frame_t *frame, int code, int size,
                           int left, int above) {
  if (frame->mip_en) {
    int mip = (code & MODE_MIP) != 0;
    bly_bins_put(bins, CTX_MIP + size_class(size), mip);
    if (mip) {
      int index = code & 63;
      bly_bins_put(bins, -1, (code & MODE_TRANSPOSE) != 0);
      if (size == 4)
        bly_bins_bypass(bins, (uint32_t)index, 4);
      else if (size == 8)
        bly_bins_bypass(bins, (uint32_t)index, 3);
      else if (index < 2)
        bly_bins_bypass(bins, (uint32_t)index, 2);
      else
        bly_bins_bypass(bins, (uint32_t)(index + 2), 3);
      return;
    }
  }
  int list[3];
  bly_mpm_list(left, above, list);
  for (int i = 0; i < 3; i++) {
    if (list[i] != code) continue;
    bly_bins_put(bins, CTX_MPM, 1);
    if (i == 0)
      bly_bins_put(bins, -1, 0);
    else
      bly_bins_bypass(bins, (uint32_t)(i == 1 ? 2 : 3), 2);
    return;
  }
  bly_bins_put(bins, CTX_MPM, 0);
  int rank = 0;
  for (int mode = 0; mode < code; mode++)
    if (mode != list[0] && mode != list[1] && mode != list[2]) rank++;
  bly_bins_bypass(bins, (uint32_t)rank, 5);
}

/* Appends the bins of a normal CTU. Returns 0, or -1 when the bin list overflows. */
int bly_syntax_ctu(const bly_frame_t *frame, const bly_decision_t *decision,
                   const bly_levels_t *levels, int qp, const bly_syntax_in_t *in,
                   bly_bins_t *bins, int *bypass_switch) {
  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);

  /* Prediction information */
  bly_bins_put(bins, CTX_FALLBACK, 0);
  int delta = qp - in->qp_pred;
  bly_bins_put(bins, CTX_QP_DELTA, delta != 0);
  if (delta != 0) {
    bly_bins_put(bins, -1, delta < 0);
    put_exp_golomb(bins, (uint32_t)(abs(delta) - 1), 0);
  }
  bly_bins_put(bins, CTX_SPLIT16, decision->split16);
  if (decision->split16)
    for (int quadrant = 0; quadrant < 4; quadrant++)
      bly_bins_put(bins, CTX_SPLIT8, decision->split8[quadrant]);

  bly_mode_map_t map;
  bly_mode_map_build(decision, &map);
  for (int i = 0; i < count; i++) {
    int left = MODE_DC;
    int above = MODE_DC;
    if (cus[i].x > 0)
      left = map.mode[cus[i].y / 4][cus[i].x / 4 - 1];
    else if (in->left_map && in->left_map->valid)
      left = in->left_map->mode[cus[i].y / 4][3];
    if (cus[i].y > 0) above = map.mode[cus[i].y / 4 - 1][cus[i].x / 4];
    code_luma_mode(bins, frame, decision->luma_mode[cus[i].index], cus[i].size, left, above);
  }
  if (frame->chroma_420) {
    if (decision->chroma_mode == CHROMA_DM) {
      bly_bins_put(bins, CTX_CHROMA_MODE, 0);
    } else {
      bly_bins_put(bins, CTX_CHROMA_MODE, 1);
      bly_bins_bypass(bins, (uint32_t)decision->chroma_mode, 2);
    }
  }

  /* Reserve of the TUs still to come, chroma first */
  int reserve = 0;
  for (int i = 0; i < count; i++) reserve += tu_reserve_luma[size_class(cus[i].size)];
  residual_state_t residual = {0, 0};

  if (frame->chroma_420) {
    const int32_t *chroma[2] = {levels->cb, levels->cr};
    for (int c = 0; c < 2; c++) {
      int cbf = !all_zero(chroma[c], CHROMA_SIZE, CHROMA_SIZE);
      residual.later_reserve = reserve + (c == 0 ? TU_RESERVE_CHROMA : 0);
      bly_bins_put(bins, CTX_CBF_CHROMA + c, cbf);
      if (cbf)
        code_residual(bins, chroma[c], CHROMA_SIZE, CHROMA_SIZE, 0, frame->dq_en,
                      GROUP_RESERVE_CHROMA, &residual);
    }
  }

  for (int i = 0; i < count; i++) {
    const int32_t *tu = &levels->luma[cus[i].y * CTU_SIZE + cus[i].x];
    int cbf = !all_zero(tu, CTU_SIZE, cus[i].size);
    int sc = size_class(cus[i].size);
    reserve -= tu_reserve_luma[sc];
    residual.later_reserve = reserve;
    bly_bins_put(bins, CTX_CBF_LUMA + sc, cbf);
    if (!cbf) continue;
    if (frame->mts_en) {
      int index = decision->mts_index[cus[i].index];
      for (int n = 0; n < 4; n++) {
        bly_bins_put(bins, CTX_MTS + n, n < index);
        if (n >= index) break;
      }
    }
    code_residual(bins, tu, CTU_SIZE, cus[i].size, 1, frame->dq_en, group_reserve_luma[sc],
                  &residual);
  }

  *bypass_switch = residual.in_bypass;
  return bins->overflow ? -1 : 0;
}

/* FALLBACK CTU */
void bly_syntax_fallback(const bly_frame_t *frame, const bly_levels_t *levels, bly_bins_t *bins) {
  bly_bins_put(bins, CTX_FALLBACK, 1);
  int blocks = frame->chroma_420 ? 6 : 4;
  for (int i = 0; i < blocks; i++)
    bly_bins_bypass(bins, (uint32_t)levels->fallback_offset[i] & 0x1FF, 9);
}

int bly_fallback_cost(const bly_frame_t *frame) {
  int bypass = 9 * (frame->chroma_420 ? 6 : 4);
  int flag = bly_bound(FALLBACK_FLAG_STATE, 1);
  return (flag + 16 * bypass + 15) / 16 + 1;
}
