#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* REFERENCE SAMPLES */
static int z_index(int unit_x, int unit_y) {
  int index = 0;
  for (int bit = 0; bit < 2; bit++) {
    index |= ((unit_x >> bit) & 1) << (2 * bit);
    index |= ((unit_y >> bit) & 1) << (2 * bit + 1);
  }
  return index;
}

typedef struct {
  const bly_ctu_pos_t *pos;
  int component;
  int source_recon;
  const uint16_t *inside;
  int inside_stride;
  int block_z; /* z-order index of the first 4x4 unit of the block */
} source_t;

/* Returns the sample at (x, y) relative to the CTU, or -1 when it is unavailable */
static int reference_sample(const source_t *source, int x, int y) {
  const bly_ctu_pos_t *pos = source->pos;
  const bly_frame_t *frame = pos->frame;
  int size = source->component ? CHROMA_SIZE : CTU_SIZE;
  int stride = source->component ? frame->padded_width / 2 : frame->padded_width;
  if (y >= size) return -1;
  if (y < 0) {
    int column = pos->column + (x < 0 ? -1 : x / size);
    if (!pos->above_available || column < 0 || column >= frame->columns) return -1;
    return frame->recon[source->component][(size_t)(pos->row * size - 1) * stride +
                                           pos->column * size + x];
  }
  if (x < 0) {
    if (!pos->left_available) return -1;
    const uint16_t *plane =
        source->source_recon ? frame->recon[source->component] : frame->original[source->component];
    return plane[(size_t)(pos->row * size + y) * stride + pos->column * size - 1];
  }
  if (x >= size) return -1;
  if (source->component) return -1;
  if (z_index(x / 4, y / 4) >= source->block_z) return -1;
  return source->inside[y * source->inside_stride + x];
}

/* top[0] and left[0] hold the corner, top[1 + x] is p(x, -1) and left[1 + y] is p(-1, y) */
static void gather(const source_t *source, int x0, int y0, int size, int bit_depth, int32_t *top,
                   int32_t *left) {
  int count = 4 * size + 1;
  int32_t line[4 * CTU_SIZE + 1];
  int available[4 * CTU_SIZE + 1];
  /* Order: left from the bottom up, the corner, then top from left to right */
  for (int i = 0; i < count; i++) {
    int x, y;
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
    int value = reference_sample(source, x, y);
    available[i] = value >= 0;
    line[i] = value;
  }
  int first = -1;
  for (int i = 0; i < count && first < 0; i++)
    if (available[i]) first = i;
  if (first < 0) {
    for (int i = 0; i < count; i++) line[i] = 1 << (bit_depth - 1);
  } else {
    for (int i = 0; i < first; i++) line[i] = line[first];
    for (int i = first + 1; i < count; i++)
      if (!available[i]) line[i] = line[i - 1];
  }
  for (int i = 0; i < 2 * size; i++) left[1 + i] = line[2 * size - 1 - i];
  left[0] = line[2 * size];
  top[0] = line[2 * size];
  for (int i = 0; i < 2 * size; i++) top[1 + i] = line[2 * size + 1 + i];
}

static int smoothing_wanted(int component, int size, int mode) {
  if (component || mode == MODE_DC || (mode & MODE_MIP) || size == 4) return 0;
  int distance = abs(mode - MODE_VER) < abs(mode - MODE_HOR) ? abs(mode - MODE_VER)
                                                              : abs(mode - MODE_HOR);
  if (mode == MODE_PLANAR) distance = 100;
  return distance > (size == 8 ? 7 : 1);
}

static void smooth(int size, int32_t *top, int32_t *left) {
  int32_t line[4 * CTU_SIZE + 1], filtered[4 * CTU_SIZE + 1];
  int count = 4 * size + 1;
  for (int i = 0; i < 2 * size; i++) line[i] = left[2 * size - i];
  line[2 * size] = top[0];
  for (int i = 0; i < 2 * size; i++) line[2 * size + 1 + i] = top[1 + i];
  filtered[0] = line[0];
  filtered[count - 1] = line[count - 1];
  for (int i = 1; i < count - 1; i++)
    filtered[i] = (line[i - 1] + 2 * line[i] + line[i + 1] + 2) >> 2;
  for (int i = 0; i < 2 * size; i++) left[1 + i] = filtered[2 * size - 1 - i];
  left[0] = top[0] = filtered[2 * size];
  for (int i = 0; i < 2 * size; i++) top[1 + i] = filtered[2 * size + 1 + i];
}

/* PREDICTION MODES */
static int log2_of(int size) { return size == 4 ? 2 : size == 8 ? 3 : 4; }

static int clip_sample(int value, int bit_depth) {
  int maximum = (1 << bit_depth) - 1;
  return value < 0 ? 0 : value > maximum ? maximum : value;
}

static void predict_planar(int size, const int32_t *top, const int32_t *left, int16_t *out) {
  int shift = log2_of(size) + 1;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      out[y * size + x] =
          (int16_t)(((size - 1 - x) * left[1 + y] + (x + 1) * top[1 + size] +
                     (size - 1 - y) * top[1 + x] + (y + 1) * left[1 + size] + size) >>
                    shift);
}

static int dc_of(int size, const int32_t *top, const int32_t *left) {
  int sum = size;
  for (int i = 0; i < size; i++) sum += top[1 + i] + left[1 + i];
  return sum >> (log2_of(size) + 1);
}

static void predict_dc(int component, int size, const int32_t *top, const int32_t *left,
                       int16_t *out) {
  int dc = dc_of(size, top, left);
  for (int i = 0; i < size * size; i++) out[i] = (int16_t)dc;
  if (component || size > 16) return;
  out[0] = (int16_t)((left[1] + 2 * dc + top[1] + 2) >> 2);
  for (int x = 1; x < size; x++) out[x] = (int16_t)((top[1 + x] + 3 * dc + 2) >> 2);
  for (int y = 1; y < size; y++) out[y * size] = (int16_t)((left[1 + y] + 3 * dc + 2) >> 2);
}

static const int angle_table[35] = {0,   0,   32,  26,  21,  17, 13, 9,  5,  2,  0,  -2,
                                    -5,  -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                    -5,  -2,  0,   2,   5,   9,  13, 17, 21, 26, 32};
static const int inverse_angle_table[35] = {0,    0,    0,   0,    0,    0,    0,   0,   0,
                                            0,    0,    -4096, -1638, -910, -630, -482, -390, -315,
                                            -256, -315, -390, -482, -630, -910, -1638, -4096, 0,
                                            0,    0,    0,   0,    0,    0,    0,   0};

static void predict_angular(int component, int size, int mode, int bit_depth, const int32_t *top,
                            const int32_t *left, int16_t *out) {
  int vertical = mode >= 18;
  int angle = angle_table[mode];
  int32_t reference_storage[3 * CTU_SIZE + 2];
  int32_t *reference = reference_storage + CTU_SIZE;
  const int32_t *main_side = vertical ? top : left;
  const int32_t *other_side = vertical ? left : top;
  for (int i = 0; i <= 2 * size; i++) reference[i] = main_side[i];
  if (angle < 0) {
    int last = (size * angle) >> 5;
    for (int k = -1; k >= last; k--)
      reference[k] = other_side[(k * inverse_angle_table[mode] + 128) >> 8];
  }
  for (int y = 0; y < size; y++) {
    int position = (y + 1) * angle;
    int whole = position >> 5;
    int fraction = position & 31;
    for (int x = 0; x < size; x++) {
      int value;
      if (fraction)
        value = ((32 - fraction) * reference[x + whole + 1] +
                 fraction * reference[x + whole + 2] + 16) >>
                5;
      else
        value = reference[x + whole + 1];
      if (vertical)
        out[y * size + x] = (int16_t)value;
      else
        out[x * size + y] = (int16_t)value;
    }
  }
  if (component || angle != 0) return;
  for (int i = 0; i < size; i++) {
    int value = main_side[1] + ((other_side[1 + i] - other_side[0]) >> 1);
    if (vertical)
      out[i * size] = (int16_t)clip_sample(value, bit_depth);
    else
      out[i] = (int16_t)clip_sample(value, bit_depth);
  }
}

/* MIP */
static const int mip_inputs[3] = {4, 8, 8};
static const int mip_reduced[3] = {4, 4, 8};
static const int mip_matrix_bytes[3] = {64, 128, 512};
static const int mip_offset[3] = {0, 1024, 2048};

static void predict_mip(const bly_frame_t *frame, int size, int code, const int32_t *top,
                        const int32_t *left, int16_t *out) {
  int sc = size == 4 ? 0 : size == 8 ? 1 : 2;
  int inputs = mip_inputs[sc];
  int reduced = mip_reduced[sc];
  int transpose = (code & MODE_TRANSPOSE) != 0;
  int matrix = code & 63;
  int bit_depth = frame->bit_depth;

  /* Boundary averaging */
  int group = 2 * size / inputs;
  int group_log2 = group == 2 ? 1 : 2;
  int averaged_top[4], averaged_left[4];
  for (int i = 0; i < inputs / 2; i++) {
    int sum_top = group / 2;
    int sum_left = group / 2;
    for (int j = 0; j < group; j++) {
      sum_top += top[1 + i * group + j];
      sum_left += left[1 + i * group + j];
    }
    averaged_top[i] = sum_top >> group_log2;
    averaged_left[i] = sum_left >> group_log2;
  }
  int u[8];
  for (int i = 0; i < inputs / 2; i++) {
    u[i] = transpose ? averaged_left[i] : averaged_top[i];
    u[inputs / 2 + i] = transpose ? averaged_top[i] : averaged_left[i];
  }

  /* Matrix product */
  int v[8];
  v[0] = u[0] - (1 << (bit_depth - 1));
  for (int i = 1; i < inputs; i++) v[i] = u[i] - u[0];
  int maximum = (1 << bit_depth) - 1;
  int block[16 * 16];
  int step = size / reduced;
  for (int o = 0; o < reduced * reduced; o++) {
    int sum = 32;
    for (int i = 0; i < inputs; i++) {
      int weight = 0;
      if (frame->mip_table)
        weight = (int8_t)frame->mip_table[mip_offset[sc] + matrix * mip_matrix_bytes[sc] +
                                          o * inputs + i];
      sum += weight * v[i];
    }
    int value = u[0] + (sum >> 6);
    value = value < 0 ? 0 : value > maximum ? maximum : value;
    int x = o % reduced;
    int y = o / reduced;
    if (transpose) {
      int swap = x;
      x = y;
      y = swap;
    }
    block[(step * y + step - 1) * size + step * x + step - 1] = value;
  }

  /* Upsampling, odd rows first, then every column */
  if (step == 2) {
    for (int y = 1; y < size; y += 2)
      for (int x = 0; x < size; x += 2) {
        int before = x == 0 ? left[1 + y] : block[y * size + x - 1];
        block[y * size + x] = (before + block[y * size + x + 1] + 1) >> 1;
      }
    for (int x = 0; x < size; x++)
      for (int y = 0; y < size; y += 2) {
        int above = y == 0 ? top[1 + x] : block[(y - 1) * size + x];
        block[y * size + x] = (above + block[(y + 1) * size + x] + 1) >> 1;
      }
  }
  for (int i = 0; i < size * size; i++) out[i] = (int16_t)block[i];
}

/* ENTRY POINTS */
void bly_predict(const bly_ctu_pos_t *pos, int component, int source_recon, const uint16_t *inside,
                 int inside_stride, int x0, int y0, int size, int mode, int16_t *prediction) {
  source_t source = {pos, component, source_recon, inside, inside_stride,
                     component ? 64 : z_index(x0 / 4, y0 / 4)};
  int32_t top[2 * CTU_SIZE + 1], left[2 * CTU_SIZE + 1];
  int bit_depth = pos->frame->bit_depth;
  gather(&source, x0, y0, size, bit_depth, top, left);
  if (smoothing_wanted(component, size, mode)) smooth(size, top, left);
  if (mode & MODE_MIP)
    predict_mip(pos->frame, size, mode, top, left, prediction);
  else if (mode == MODE_PLANAR)
    predict_planar(size, top, left, prediction);
  else if (mode == MODE_DC)
    predict_dc(component, size, top, left, prediction);
  else
    predict_angular(component, size, mode, bit_depth, top, left, prediction);
}

int bly_dc_value(const bly_ctu_pos_t *pos, int component, int size) {
  source_t source = {pos, component, 1, NULL, 0, 0};
  int32_t top[2 * CTU_SIZE + 1], left[2 * CTU_SIZE + 1];
  gather(&source, 0, 0, size, pos->frame->bit_depth, top, left);
  return dc_of(size, top, left);
}
