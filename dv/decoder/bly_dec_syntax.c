#include <string.h>

#include "bly_dec_int.h"

#define EXP_GOLOMB_MAX_ORDER 18

static const int quantizer_next[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};

static int size_class(int size) { return size == 4 ? 0 : size == 8 ? 1 : 2; }

/* Reserve of a TU not yet started, and of the group flags of the current TU. */
static int tu_reserve(int size, int chroma) {
  if (chroma) return 13;
  return size == 4 ? 11 : size == 8 ? 17 : 33;
}

static int group_reserve(int size, int chroma) {
  if (chroma) return 2;
  return size == 4 ? 0 : size == 8 ? 2 : 14;
}

void bly_dec_parser_slice_start(bly_dec_parser_t *parser) {
  parser->qp_pred = 32;
  parser->error = BLY_DEC_OK;
  for (int i = 0; i < 4; i++) parser->left_modes[i] = MODE_DC;
}

/* BYPASS CODES */
static unsigned exp_golomb(bly_dec_parser_t *parser, int order) {
  unsigned value = 0;
  while (bly_dec_bypass_bin(&parser->coder)) {
    value += 1u << order;
    order++;
    if (order > EXP_GOLOMB_MAX_ORDER) {
      parser->error = BLY_DEC_ERR_SYNTAX;
      return 0;
    }
  }
  return value + bly_dec_bypass_bits(&parser->coder, order);
}

static int rice(bly_dec_parser_t *parser, int parameter) {
  int prefix = 0;
  while (prefix < 4 && bly_dec_bypass_bin(&parser->coder)) prefix++;
  if (prefix < 4)
    return (prefix << parameter) + (int)bly_dec_bypass_bits(&parser->coder, parameter);
  return (4 << parameter) + (int)exp_golomb(parser, parameter + 1);
}

static void rice_parameters(int sum, int *flag_parameter, int *bypass_parameter) {
  static const int limit[8] = {3, 9, 11, 21, 23, 45, 47, 1 << 30};
  static const int flag_value[8] = {0, 0, 0, 1, 1, 2, 2, 3};
  static const int bypass_value[8] = {0, 1, 2, 2, 3, 3, 4, 4};
  int i = 0;
  while (sum > limit[i]) i++;
  *flag_parameter = flag_value[i];
  *bypass_parameter = bypass_value[i];
}

/* TEMPLATE */
static int partial_level(int level) { return level < 4 ? level : 4 + (level & 1); }

static void neighbours(const int *absolute, int size, int x, int y, int partial, int *sum,
                       int *nonzero) {
  static const int offsets[3][2] = {{1, 0}, {0, 1}, {1, 1}};
  *sum = 0;
  *nonzero = 0;
  for (int i = 0; i < 3; i++) {
    int nx = x + offsets[i][0];
    int ny = y + offsets[i][1];
    if (nx >= size || ny >= size) continue;
    int level = absolute[ny * size + nx];
    *sum += partial ? partial_level(level) : level;
    *nonzero += level != 0;
  }
}

/* RESIDUAL CODING */
static int last_coordinate(bly_dec_parser_t *parser, int prefix) {
  if (prefix < 4) return prefix;
  int bins = (prefix >> 1) - 1;
  return ((2 + (prefix & 1)) << bins) + (int)bly_dec_bypass_bits(&parser->coder, bins);
}

static void parse_residual(bly_dec_parser_t *parser, bly_dec_tu_t *tu, int chroma) {
  bly_dec_coder_t *coder = &parser->coder;
  int size = tu->size;
  int side = size / 4;
  const uint8_t(*scan)[2] = bly_dec_scan(size);
  int absolute[256];
  uint8_t greater3[256];
  uint8_t group_flag[16];

  memset(absolute, 0, sizeof(absolute));
  memset(greater3, 0, sizeof(greater3));
  memset(group_flag, 0, sizeof(group_flag));
  memset(tu->level, 0, sizeof(tu->level));
  memset(tu->quantizer, 0, sizeof(tu->quantizer));

  /* LAST POSITION */
  int offset = chroma ? 10 : size == 4 ? 0 : size == 8 ? 3 : 6;
  int shift = !chroma && size == 4 ? 0 : 1;
  int prefix_max = size == 4 ? 3 : size == 8 ? 5 : 7;
  int prefix[2];
  for (int axis = 0; axis < 2; axis++) {
    int base = axis ? CTX_LAST_Y : CTX_LAST_X;
    int value = 0;
    while (value < prefix_max && bly_dec_context_bin(coder, base + offset + (value >> shift)))
      value++;
    prefix[axis] = value;
  }
  int last_x = last_coordinate(parser, prefix[0]);
  int last_y = last_coordinate(parser, prefix[1]);
  int last_index = bly_dec_scan_index(size, last_x, last_y);
  int last_group = last_index >> 4;

  int state = 0;
  int reserve = parser->reserve_rest + group_reserve(size, chroma);
  group_flag[last_group] = 1;

  for (int group = last_group; group >= 0; group--) {
    int group_x = scan[16 * group][0] >> 2;
    int group_y = scan[16 * group][1] >> 2;
    int first = group == last_group ? last_index & 15 : 15;

    /* CODED GROUP FLAG */
    if (group != last_group && group != 0) {
      int right = group_x + 1 < side
                      ? group_flag[bly_dec_scan_index(size, 4 * group_x + 4, 4 * group_y) >> 4]
                      : 0;
      int below = group_y + 1 < side
                      ? group_flag[bly_dec_scan_index(size, 4 * group_x, 4 * group_y + 4) >> 4]
                      : 0;
      int near = right + below > 0;
      group_flag[group] = (uint8_t)bly_dec_context_bin(coder, CTX_GROUP + 2 * chroma + near);
      if (!group_flag[group]) {
        for (int i = 15; i >= 0; i--) {
          int position = scan[16 * group + i][1] * size + scan[16 * group + i][0];
          tu->quantizer[position] = (uint8_t)state;
          state = quantizer_next[state][0];
        }
        continue;
      }
    } else {
      group_flag[group] = 1;
    }

    /* MODE OF THE GROUP */
    if (!parser->bypass_mode &&
        coder->context_bins + 4 * (first + 1) + reserve > BLY_DEC_BIN_LIMIT)
      parser->bypass_mode = 1;

    if (!parser->bypass_mode) {
      /* PASS 1 FLAGS */
      for (int i = first; i >= 0; i--) {
        int x = scan[16 * group + i][0];
        int y = scan[16 * group + i][1];
        int position = y * size + x;
        int sum;
        int nonzero;
        neighbours(absolute, size, x, y, 1, &sum, &nonzero);
        int u = (sum + 1) >> 1 < 2 ? (sum + 1) >> 1 : 2;
        int g = sum - nonzero < 3 ? sum - nonzero : 3;
        int p = chroma ? (x + y < 2 ? 0 : 1) : (x + y < 2 ? 0 : x + y < 5 ? 1 : 2);
        int d = parser->dq_en && state > 1 ? state - 1 : 0;
        int e = parser->dq_en ? state >> 1 : 0;
        int g1 = g < 1 ? g : 1;

        tu->quantizer[position] = (uint8_t)state;
        int significant = 1;
        if (!(group == last_group && i == first)) {
          int context = chroma ? CTX_SIG_CHROMA + 6 * d + 3 * p + u
                               : CTX_SIG_LUMA + 9 * d + 3 * p + u;
          significant = bly_dec_context_bin(coder, context);
        }
        int partial = significant;
        if (significant) {
          int gt1 = bly_dec_context_bin(coder, chroma ? CTX_GT1_CHROMA + 2 * e + g1
                                                      : CTX_GT1_LUMA + 4 * e + g);
          partial += gt1;
          if (gt1) {
            int parity =
                bly_dec_context_bin(coder, chroma ? CTX_PAR_CHROMA + g1 : CTX_PAR_LUMA + g);
            int gt3 = bly_dec_context_bin(coder, chroma ? CTX_GT3_CHROMA + g1 : CTX_GT3_LUMA + g);
            partial += parity + 2 * gt3;
            greater3[position] = (uint8_t)gt3;
          }
        }
        absolute[position] = partial;
        state = quantizer_next[state][partial & 1];
      }

      /* PASS 2 REMAINDERS */
      for (int i = first; i >= 0; i--) {
        int x = scan[16 * group + i][0];
        int y = scan[16 * group + i][1];
        int position = y * size + x;
        if (!greater3[position]) continue;
        int sum;
        int nonzero;
        int flag_parameter;
        int bypass_parameter;
        neighbours(absolute, size, x, y, 0, &sum, &nonzero);
        rice_parameters(sum, &flag_parameter, &bypass_parameter);
        absolute[position] += 2 * rice(parser, flag_parameter);
        if (absolute[position] > BLY_DEC_LEVEL_MAX) parser->error = BLY_DEC_ERR_SYNTAX;
      }
    } else {
      /* PASS 3 LEVELS */
      for (int i = first; i >= 0; i--) {
        int x = scan[16 * group + i][0];
        int y = scan[16 * group + i][1];
        int position = y * size + x;
        int sum;
        int nonzero;
        int flag_parameter;
        int bypass_parameter;
        neighbours(absolute, size, x, y, 0, &sum, &nonzero);
        rice_parameters(sum, &flag_parameter, &bypass_parameter);
        tu->quantizer[position] = (uint8_t)state;
        int level = rice(parser, bypass_parameter) + (group == last_group && i == first);
        if (level > BLY_DEC_LEVEL_MAX) {
          parser->error = BLY_DEC_ERR_SYNTAX;
          level = BLY_DEC_LEVEL_MAX;
        }
        absolute[position] = level;
        state = quantizer_next[state][level & 1];
      }
    }

    /* PASS 4 SIGNS */
    int any = 0;
    for (int i = first; i >= 0; i--) {
      int position = scan[16 * group + i][1] * size + scan[16 * group + i][0];
      if (!absolute[position]) continue;
      any = 1;
      int negative = bly_dec_bypass_bin(coder);
      tu->level[position] = negative ? -absolute[position] : absolute[position];
    }
    if (!any && group != last_group && group != 0) parser->error = BLY_DEC_ERR_SYNTAX;
    if (parser->error) return;
  }
}

/* LUMA MODE */
static void most_probable(int left, int above, int list[3]) {
  if (left == above) {
    if (left < 2) {
      list[0] = MODE_PLANAR;
      list[1] = MODE_DC;
      list[2] = MODE_VER;
    } else {
      list[0] = left;
      list[1] = 2 + ((left + 29) % 32);
      list[2] = 2 + ((left - 1) % 32);
    }
    return;
  }
  list[0] = left;
  list[1] = above;
  static const int fill[3] = {MODE_PLANAR, MODE_DC, MODE_VER};
  for (int i = 0; i < 3; i++)
    if (fill[i] != left && fill[i] != above) {
      list[2] = fill[i];
      break;
    }
}

static void parse_luma_mode(bly_dec_parser_t *parser, int k, bly_dec_cu_t *cu) {
  bly_dec_coder_t *coder = &parser->coder;
  int cells = cu->size / 4;
  int column = cu->x / 4;
  int line = cu->y / 4;

  if (parser->mip_en && bly_dec_context_bin(coder, CTX_MIP + size_class(cu->size))) {
    cu->mip = 1;
    cu->transpose = bly_dec_bypass_bin(coder);
    if (cu->size == 4) {
      cu->matrix = (int)bly_dec_bypass_bits(coder, 4);
    } else if (cu->size == 8) {
      cu->matrix = (int)bly_dec_bypass_bits(coder, 3);
    } else {
      int code = (int)bly_dec_bypass_bits(coder, 2);
      cu->matrix = code < 2 ? code : 2 * code + bly_dec_bypass_bin(coder) - 2;
    }
    cu->mode = MODE_PLANAR;
  } else {
    int left = column > 0 ? parser->mode_map[line][column - 1]
               : k > 0    ? parser->left_modes[line]
                          : MODE_DC;
    int above = line > 0 ? parser->mode_map[line - 1][column] : MODE_DC;
    int list[3];
    most_probable(left, above, list);

    if (bly_dec_context_bin(coder, CTX_MPM)) {
      int index = bly_dec_bypass_bin(coder) ? 1 + bly_dec_bypass_bin(coder) : 0;
      cu->mode = list[index];
    } else {
      int sorted[3] = {list[0], list[1], list[2]};
      for (int i = 0; i < 2; i++)
        for (int j = i + 1; j < 3; j++)
          if (sorted[j] < sorted[i]) {
            int swap = sorted[i];
            sorted[i] = sorted[j];
            sorted[j] = swap;
          }
      int mode = (int)bly_dec_bypass_bits(coder, 5);
      for (int i = 0; i < 3; i++)
        if (mode >= sorted[i]) mode++;
      cu->mode = mode;
    }
  }

  for (int y = 0; y < cells; y++)
    for (int x = 0; x < cells; x++) parser->mode_map[line + y][column + x] = cu->mode;
}

/* CTU */
static void add_cu(bly_dec_ctu_t *ctu, int x, int y, int size) {
  bly_dec_cu_t *cu = &ctu->cu[ctu->cu_count++];
  cu->x = x;
  cu->y = y;
  cu->size = size;
  cu->tu.size = size;
}

void bly_dec_parse_ctu(bly_dec_parser_t *parser, int k, bly_dec_ctu_t *ctu) {
  bly_dec_coder_t *coder = &parser->coder;

  memset(ctu, 0, sizeof(*ctu));
  ctu->fallback = bly_dec_context_bin(coder, CTX_FALLBACK);

  /* FALLBACK */
  if (ctu->fallback) {
    int blocks = parser->chroma_420 ? 6 : 4;
    for (int block = 0; block < blocks; block++) {
      int raw = (int)bly_dec_bypass_bits(coder, 9);
      ctu->offset[block] = raw >= 256 ? raw - 512 : raw;
    }
    ctu->qp = -1;
    for (int i = 0; i < 4; i++) parser->left_modes[i] = MODE_DC;
    return;
  }

  /* QP DELTA */
  int delta = 0;
  if (bly_dec_context_bin(coder, CTX_QP_DELTA)) {
    int negative = bly_dec_bypass_bin(coder);
    int magnitude = (int)exp_golomb(parser, 0) + 1;
    delta = negative ? -magnitude : magnitude;
  }
  ctu->qp = parser->qp_pred + delta;
  if (ctu->qp < 0 || ctu->qp > parser->qp_max) {
    parser->error = BLY_DEC_ERR_SYNTAX;
    return;
  }
  parser->qp_pred = ctu->qp;

  /* PARTITION */
  if (!bly_dec_context_bin(coder, CTX_SPLIT16)) {
    add_cu(ctu, 0, 0, 16);
  } else {
    int split[4];
    for (int quadrant = 0; quadrant < 4; quadrant++)
      split[quadrant] = bly_dec_context_bin(coder, CTX_SPLIT8);
    for (int quadrant = 0; quadrant < 4; quadrant++) {
      int x = 8 * (quadrant & 1);
      int y = 8 * (quadrant >> 1);
      if (!split[quadrant]) {
        add_cu(ctu, x, y, 8);
        continue;
      }
      for (int block = 0; block < 4; block++)
        add_cu(ctu, x + 4 * (block & 1), y + 4 * (block >> 1), 4);
    }
  }

  /* MODES */
  for (int i = 0; i < ctu->cu_count; i++) parse_luma_mode(parser, k, &ctu->cu[i]);
  if (parser->chroma_420) {
    if (!bly_dec_context_bin(coder, CTX_CHROMA_MODE)) {
      ctu->chroma_mode = parser->mode_map[2][2];
    } else {
      static const int modes[4] = {MODE_PLANAR, MODE_DC, MODE_HOR, MODE_VER};
      ctu->chroma_mode = modes[bly_dec_bypass_bits(coder, 2)];
    }
  }

  /* RESIDUALS */
  parser->bypass_mode = 0;
  parser->reserve_rest = parser->chroma_420 ? 2 * tu_reserve(8, 1) : 0;
  for (int i = 0; i < ctu->cu_count; i++) parser->reserve_rest += tu_reserve(ctu->cu[i].size, 0);

  if (parser->chroma_420)
    for (int component = 0; component < 2; component++) {
      bly_dec_tu_t *tu = &ctu->chroma[component];
      tu->size = 8;
      parser->reserve_rest -= tu_reserve(8, 1);
      tu->cbf = bly_dec_context_bin(coder, CTX_CHROMA_CBF + component);
      if (tu->cbf) parse_residual(parser, tu, 1);
      if (parser->error) return;
    }

  for (int i = 0; i < ctu->cu_count; i++) {
    bly_dec_tu_t *tu = &ctu->cu[i].tu;
    parser->reserve_rest -= tu_reserve(tu->size, 0);
    tu->cbf = bly_dec_context_bin(coder, CTX_LUMA_CBF + size_class(tu->size));
    if (!tu->cbf) continue;
    if (parser->mts_en)
      while (tu->mts < 4 && bly_dec_context_bin(coder, CTX_MTS + tu->mts)) tu->mts++;
    parse_residual(parser, tu, 0);
    if (parser->error) return;
  }

  for (int i = 0; i < 4; i++) parser->left_modes[i] = parser->mode_map[i][3];
}
