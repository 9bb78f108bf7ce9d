#include <string.h>

#include "bly_dec_int.h"

typedef struct {
  int size;
  int corner;     /* p(-1, -1) */
  int left[32];   /* p(-1, y) */
  int above[32];  /* p(x, -1) */
} refs_t;

static const int dequant_scale[6] = {40, 45, 51, 57, 64, 72};

static int log2_size(int size) { return size == 4 ? 2 : size == 8 ? 3 : 4; }

static int clip16(int64_t value) {
  return value < -32768 ? -32768 : value > 32767 ? 32767 : (int)value;
}

/* Z-order index of a 4x4 block inside the CTU. */
static int zorder(int column, int line) {
  return (column & 1) | (line & 1) << 1 | (column & 2) << 1 | (line & 2) << 2;
}

/* REFERENCE SAMPLES */
static int available(const bly_dec_picture_t *picture, int component, int k, int z_first, int x,
                     int y) {
  int ctu_size = component ? 8 : 16;
  int top = picture->row * ctu_size;
  if (x < 0 || y < 0 || x >= picture->ctus * ctu_size) return 0;
  if (y < top) return y == top - 1 && picture->inter_row_en;
  if (y >= top + ctu_size) return 0;
  int column = x / ctu_size;
  if (column != k) return column < k;
  if (component) return 0;
  return zorder((x % 16) / 4, (y - top) / 4) < z_first;
}

static void gather(const bly_dec_picture_t *picture, int component, int k, int x0, int y0,
                   int size, int z_first, refs_t *refs) {
  int count = 4 * size + 1;
  int value[129];
  int valid[129];
  int any = 0;
  const uint16_t *plane = picture->plane[component];
  int stride = picture->stride[component];

  /* Visit order: left column bottom-up, corner, above row left to right. */
  for (int i = 0; i < count; i++) {
    int x;
    int y;
    if (i < 2 * size) {
      x = x0 - 1;
      y = y0 + 2 * size - 1 - i;
    } else if (i == 2 * size) {
      x = x0 - 1;
      y = y0 - 1;
    } else {
      x = x0 + i - 2 * size - 1;
      y = y0 - 1;
    }
    valid[i] = available(picture, component, k, z_first, x, y);
    value[i] = valid[i] ? plane[(size_t)y * stride + x] : 0;
    any |= valid[i];
  }

  /* SUBSTITUTION */
  if (!any) {
    for (int i = 0; i < count; i++) value[i] = 1 << (picture->bit_depth - 1);
  } else {
    if (!valid[0]) {
      int first = 1;
      while (!valid[first]) first++;
      value[0] = value[first];
    }
    for (int i = 1; i < count; i++)
      if (!valid[i]) value[i] = value[i - 1];
  }

  refs->size = size;
  for (int i = 0; i < 2 * size; i++) {
    refs->left[i] = value[2 * size - 1 - i];
    refs->above[i] = value[2 * size + 1 + i];
  }
  refs->corner = value[2 * size];
}

static void smooth(const refs_t *in, refs_t *out) {
  int last = 2 * in->size - 1;
  out->size = in->size;
  out->corner = (in->left[0] + 2 * in->corner + in->above[0] + 2) >> 2;
  for (int i = 0; i < last; i++) {
    int previous_left = i == 0 ? in->corner : in->left[i - 1];
    int previous_above = i == 0 ? in->corner : in->above[i - 1];
    out->left[i] = (in->left[i + 1] + 2 * in->left[i] + previous_left + 2) >> 2;
    out->above[i] = (previous_above + 2 * in->above[i] + in->above[i + 1] + 2) >> 2;
  }
  out->left[last] = in->left[last];
  out->above[last] = in->above[last];
}

static int needs_smoothing(int size, int mode) {
  if (size == 4 || mode == MODE_DC) return 0;
  int distance_ver = mode > MODE_VER ? mode - MODE_VER : MODE_VER - mode;
  int distance_hor = mode > MODE_HOR ? mode - MODE_HOR : MODE_HOR - mode;
  int distance = distance_ver < distance_hor ? distance_ver : distance_hor;
  return size == 8 ? distance > 7 : distance > 1;
}

/* DC, PLANAR, ANGULAR */
static int dc_value(const refs_t *refs) {
  int size = refs->size;
  int sum = size;
  for (int i = 0; i < size; i++) sum += refs->above[i] + refs->left[i];
  return sum >> (log2_size(size) + 1);
}

static void predict_dc(const refs_t *refs, int edge_filter, int *pred) {
  int size = refs->size;
  int dc = dc_value(refs);
  for (int i = 0; i < size * size; i++) pred[i] = dc;
  if (!edge_filter) return;
  pred[0] = (refs->left[0] + 2 * dc + refs->above[0] + 2) >> 2;
  for (int i = 1; i < size; i++) {
    pred[i] = (refs->above[i] + 3 * dc + 2) >> 2;
    pred[i * size] = (refs->left[i] + 3 * dc + 2) >> 2;
  }
}

static void predict_planar(const refs_t *refs, int *pred) {
  int size = refs->size;
  int shift = log2_size(size) + 1;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      pred[y * size + x] = ((size - 1 - x) * refs->left[y] + (x + 1) * refs->above[size] +
                            (size - 1 - y) * refs->above[x] + (y + 1) * refs->left[size] + size) >>
                           shift;
}

static void predict_angular(const refs_t *refs, int mode, int edge_filter, int bit_depth,
                            int *pred) {
  static const int angles[33] = {32,  26,  21,  17,  13,  9,  5,  2,  0,  -2, -5,
                                 -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                 -5,  -2,  0,   2,   5,   9,  13, 17, 21, 26, 32};
  static const int inverse[8] = {-4096, -1638, -910, -630, -482, -390, -315, -256};
  static const int negative[8] = {-2, -5, -9, -13, -17, -21, -26, -32};
  int size = refs->size;
  int angle = angles[mode - 2];
  int vertical = mode >= 18;
  const int *main_side = vertical ? refs->above : refs->left;
  const int *other_side = vertical ? refs->left : refs->above;
  int buffer[100];
  int *ref = buffer + 40;

  ref[0] = refs->corner;
  for (int i = 1; i <= 2 * size; i++) ref[i] = main_side[i - 1];
  int extent = (int)bly_dec_shift((int64_t)size * angle, 5);
  if (angle < 0 && extent < -1) {
    int inverse_angle = 0;
    for (int i = 0; i < 8; i++)
      if (negative[i] == angle) inverse_angle = inverse[i];
    for (int i = extent; i <= -1; i++) {
      int index = -1 + ((i * inverse_angle + 128) >> 8);
      ref[i] = index < 0 ? refs->corner : other_side[index];
    }
  }

  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      int along = vertical ? x : y;
      int line = vertical ? y : x;
      int t = (line + 1) * angle;
      int k = (int)bly_dec_shift(t, 5);
      int f = t & 31;
      int index = along + k + 1;
      pred[y * size + x] =
          f ? ((32 - f) * ref[index] + f * ref[index + 1] + 16) >> 5 : ref[index];
    }

  if (!edge_filter) return;
  int maximum = (1 << bit_depth) - 1;
  if (mode == MODE_VER)
    for (int y = 0; y < size; y++)
      pred[y * size] = bly_dec_clip(
          0, maximum, refs->above[0] + (int)bly_dec_shift(refs->left[y] - refs->corner, 1));
  if (mode == MODE_HOR)
    for (int x = 0; x < size; x++)
      pred[x] = bly_dec_clip(0, maximum,
                             refs->left[0] + (int)bly_dec_shift(refs->above[x] - refs->corner, 1));
}

static void predict_mode(const refs_t *refs, int mode, int luma, int bit_depth, int *pred) {
  refs_t smoothed;
  const refs_t *used = refs;
  if (luma && needs_smoothing(refs->size, mode)) {
    smooth(refs, &smoothed);
    used = &smoothed;
  }
  if (mode == MODE_DC)
    predict_dc(used, luma, pred);
  else if (mode == MODE_PLANAR)
    predict_planar(used, pred);
  else
    predict_angular(used, mode, luma, bit_depth, pred);
}

/* MIP */
static int predict_mip(const refs_t *refs, const bly_dec_cu_t *cu, const uint8_t *table,
                       int bit_depth, int *pred) {
  int size = refs->size;
  int inputs = size == 4 ? 4 : 8;
  int reduced = size == 16 ? 8 : 4;
  int matrix_bytes = reduced * reduced * inputs;
  int table_offset = size == 4 ? 0 : size == 8 ? 1024 : 2048;
  int group = 2 * size / inputs;
  int group_shift = group == 2 ? 1 : 2;
  int maximum = (1 << bit_depth) - 1;
  int top[4];
  int left[4];
  int u[8];
  int v[8];
  int block[16 * 16];

  if (!table) return BLY_DEC_ERR_MIP_TABLE;

  /* BOUNDARY AVERAGING */
  for (int i = 0; i < inputs / 2; i++) {
    int sum_top = group / 2;
    int sum_left = group / 2;
    for (int j = 0; j < group; j++) {
      sum_top += refs->above[i * group + j];
      sum_left += refs->left[i * group + j];
    }
    top[i] = sum_top >> group_shift;
    left[i] = sum_left >> group_shift;
  }
  for (int i = 0; i < inputs / 2; i++) {
    u[i] = cu->transpose ? left[i] : top[i];
    u[inputs / 2 + i] = cu->transpose ? top[i] : left[i];
  }
  v[0] = u[0] - (1 << (bit_depth - 1));
  for (int i = 1; i < inputs; i++) v[i] = u[i] - u[0];

  /* MATRIX PRODUCT */
  const uint8_t *weights = table + table_offset + cu->matrix * matrix_bytes;
  for (int o = 0; o < reduced * reduced; o++) {
    int64_t sum = 32;
    for (int i = 0; i < inputs; i++) sum += (int8_t)weights[o * inputs + i] * (int64_t)v[i];
    int sample = bly_dec_clip(0, maximum, u[0] + (int)bly_dec_shift(sum, 6));
    int x = o % reduced;
    int y = o / reduced;
    if (cu->transpose) {
      int swap = x;
      x = y;
      y = swap;
    }
    if (size == reduced)
      block[y * size + x] = sample;
    else
      block[(2 * y + 1) * size + 2 * x + 1] = sample;
  }

  /* UPSAMPLING */
  if (size != reduced) {
    for (int y = 1; y < size; y += 2)
      for (int x = 0; x < size; x += 2) {
        int a = x == 0 ? refs->left[y] : block[y * size + x - 1];
        block[y * size + x] = (a + block[y * size + x + 1] + 1) >> 1;
      }
    for (int x = 0; x < size; x++)
      for (int y = 0; y < size; y += 2) {
        int a = y == 0 ? refs->above[x] : block[(y - 1) * size + x];
        block[y * size + x] = (a + block[(y + 1) * size + x] + 1) >> 1;
      }
  }
  memcpy(pred, block, sizeof(int) * size * size);
  return BLY_DEC_OK;
}

/* RESIDUAL */
static void residual(const bly_dec_picture_t *picture, const bly_dec_tu_t *tu, int qp, int chroma,
                     int *out) {
  int size = tu->size;
  int n = log2_size(size);
  int bit_depth = picture->bit_depth;
  int coefficient[256];
  int column_pass[256];

  if (!tu->cbf) {
    memset(out, 0, sizeof(int) * size * size);
    return;
  }

  /* DEQUANTIZATION */
  int t = bit_depth + n - 9;
  for (int i = 0; i < size * size; i++) {
    int64_t level = tu->level[i];
    if (!picture->dq_en) {
      int64_t scale = (int64_t)dequant_scale[qp % 6] << (qp / 6);
      coefficient[i] = clip16(bly_dec_shift(level * scale + ((int64_t)1 << (t - 1)), t));
    } else {
      int q = qp + 1;
      int64_t scale = (int64_t)dequant_scale[q % 6] << (q / 6);
      int64_t w = 2 * level;
      if (tu->quantizer[i] >= 2) w -= level > 0 ? 1 : level < 0 ? -1 : 0;
      coefficient[i] = clip16(bly_dec_shift(w * scale + ((int64_t)1 << t), t + 1));
    }
  }

  /* INVERSE TRANSFORM */
  int horizontal_type = KERNEL_DCT2;
  int vertical_type = KERNEL_DCT2;
  if (!chroma && picture->mts_en) bly_dec_mts_pair(tu->mts, &horizontal_type, &vertical_type);
  const int16_t *horizontal = bly_dec_kernel(horizontal_type, size);
  const int16_t *vertical = bly_dec_kernel(vertical_type, size);

  for (int y = 0; y < size; y++)
    for (int u = 0; u < size; u++) {
      int64_t sum = 64;
      for (int v = 0; v < size; v++)
        sum += (int64_t)vertical[v * size + y] * coefficient[v * size + u];
      column_pass[y * size + u] = clip16(bly_dec_shift(sum, 7));
    }
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      int64_t sum = (int64_t)1 << (19 - bit_depth);
      for (int u = 0; u < size; u++)
        sum += (int64_t)horizontal[u * size + x] * column_pass[y * size + u];
      out[y * size + x] = (int)bly_dec_shift(sum, 20 - bit_depth);
    }
}

/* RECONSTRUCTION */
static void store(const bly_dec_picture_t *picture, int component, int x0, int y0, int size,
                  const int *pred, const int *res) {
  int maximum = (1 << picture->bit_depth) - 1;
  uint16_t *plane = picture->plane[component];
  int stride = picture->stride[component];
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      plane[(size_t)(y0 + y) * stride + x0 + x] =
          (uint16_t)bly_dec_clip(0, maximum, pred[y * size + x] + (res ? res[y * size + x] : 0));
}

static void recon_fallback(const bly_dec_picture_t *picture, int k, const bly_dec_ctu_t *ctu) {
  int step = 2 << (picture->bit_depth - 8);
  int components = picture->chroma_420 ? 3 : 1;
  int flat[64];
  refs_t refs;

  for (int component = 0; component < components; component++) {
    int ctu_size = component ? 8 : 16;
    int x0 = k * ctu_size;
    int y0 = picture->row * ctu_size;
    gather(picture, component, k, x0, y0, ctu_size, 0, &refs);
    int dc = dc_value(&refs);
    int blocks = component ? 1 : 4;
    for (int block = 0; block < blocks; block++) {
      int offset = ctu->offset[component ? 3 + component : block];
      for (int i = 0; i < 64; i++) flat[i] = dc + offset * step;
      store(picture, component, x0 + 8 * (block & 1), y0 + 8 * (block >> 1), 8, flat, NULL);
    }
  }
}

int bly_dec_recon_ctu(const bly_dec_picture_t *picture, int k, const bly_dec_ctu_t *ctu) {
  int pred[256];
  int res[256];
  refs_t refs;

  if (ctu->fallback) {
    recon_fallback(picture, k, ctu);
    return BLY_DEC_OK;
  }

  /* LUMA */
  for (int i = 0; i < ctu->cu_count; i++) {
    const bly_dec_cu_t *cu = &ctu->cu[i];
    int x0 = 16 * k + cu->x;
    int y0 = 16 * picture->row + cu->y;
    gather(picture, 0, k, x0, y0, cu->size, zorder(cu->x / 4, cu->y / 4), &refs);
    if (cu->mip) {
      int status = predict_mip(&refs, cu, picture->mip_table, picture->bit_depth, pred);
      if (status) return status;
    } else {
      predict_mode(&refs, cu->mode, 1, picture->bit_depth, pred);
    }
    residual(picture, &cu->tu, ctu->qp, 0, res);
    store(picture, 0, x0, y0, cu->size, pred, res);
  }

  /* CHROMA */
  if (picture->chroma_420)
    for (int component = 1; component < 3; component++) {
      int x0 = 8 * k;
      int y0 = 8 * picture->row;
      gather(picture, component, k, x0, y0, 8, 0, &refs);
      predict_mode(&refs, ctu->chroma_mode, 0, picture->bit_depth, pred);
      residual(picture, &ctu->chroma[component - 1], ctu->qp, 1, res);
      store(picture, component, x0, y0, 8, pred, res);
    }
  return BLY_DEC_OK;
}
