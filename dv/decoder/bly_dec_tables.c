#include "bly_dec_int.h"

/* KERNEL MAGNITUDES */
static const int cosine[17] = {64, 90, 89, 87, 83, 80, 75, 70, 64, 57, 50, 43, 36, 25, 18, 9, 0};
static const int sine4[5] = {0, 29, 55, 74, 84};
static const int sine8[9] = {0, 17, 32, 46, 60, 71, 78, 85, 86};
static const int sine16[17] = {0, 8, 17, 25, 33, 40, 48, 55, 62, 68, 73, 77, 81, 85, 87, 88, 88};

static int16_t kernels[3][3][16 * 16]; /* type, log2 size - 2 */
static uint8_t scans[3][256][2];
static int16_t scan_index[3][16][16];
static int tables_ready;

static int size_index(int size) { return size == 4 ? 0 : size == 8 ? 1 : 2; }

static int dct2_entry(int size, int k, int j) {
  int m = ((2 * j + 1) * k * (16 / size)) % 64;
  if (m <= 16) return cosine[m];
  if (m <= 32) return -cosine[32 - m];
  if (m <= 48) return -cosine[m - 32];
  return cosine[64 - m];
}

static int sine_entry(int size, int angle) {
  const int *magnitude = size == 4 ? sine4 : size == 8 ? sine8 : sine16;
  int period = 2 * (2 * size + 1);
  int sign = 1;

  angle %= period;
  if (angle < 0) angle += period;
  if (angle >= 2 * size + 1) {
    sign = -1;
    angle -= 2 * size + 1;
  }
  if (angle > size) angle = 2 * size + 1 - angle;
  return sign * magnitude[angle];
}

/* DIAGONAL SCAN */
static int diagonal(int size, uint8_t out[][2]) {
  int count = 0;
  for (int sum = 0; sum <= 2 * (size - 1); sum++)
    for (int x = 0; x < size; x++) {
      int y = sum - x;
      if (y < 0 || y >= size) continue;
      out[count][0] = (uint8_t)x;
      out[count][1] = (uint8_t)y;
      count++;
    }
  return count;
}

void bly_dec_tables_init(void) {
  if (tables_ready) return;

  for (int s = 0; s < 3; s++) {
    int size = 4 << s;
    for (int k = 0; k < size; k++)
      for (int j = 0; j < size; j++) {
        kernels[KERNEL_DCT2][s][k * size + j] = (int16_t)dct2_entry(size, k, j);
        kernels[KERNEL_DST7][s][k * size + j] = (int16_t)sine_entry(size, (2 * k + 1) * (j + 1));
        kernels[KERNEL_DCT8][s][k * size + j] =
            (int16_t)sine_entry(size, size - 2 * k * j - k - j);
      }
  }

  uint8_t group_order[16][2];
  uint8_t inner_order[16][2];
  diagonal(4, inner_order);
  for (int s = 0; s < 3; s++) {
    int size = 4 << s;
    int groups = diagonal(size / 4, group_order);
    for (int group = 0; group < groups; group++)
      for (int i = 0; i < 16; i++) {
        int x = 4 * group_order[group][0] + inner_order[i][0];
        int y = 4 * group_order[group][1] + inner_order[i][1];
        scans[s][16 * group + i][0] = (uint8_t)x;
        scans[s][16 * group + i][1] = (uint8_t)y;
        scan_index[s][y][x] = (int16_t)(16 * group + i);
      }
  }

  tables_ready = 1;
}

const int16_t *bly_dec_kernel(int type, int size) {
  bly_dec_tables_init();
  return kernels[type][size_index(size)];
}

void bly_dec_mts_pair(int index, int *horizontal, int *vertical) {
  static const int pairs[5][2] = {{KERNEL_DCT2, KERNEL_DCT2},
                                  {KERNEL_DST7, KERNEL_DST7},
                                  {KERNEL_DCT8, KERNEL_DST7},
                                  {KERNEL_DST7, KERNEL_DCT8},
                                  {KERNEL_DCT8, KERNEL_DCT8}};
  *horizontal = pairs[index][0];
  *vertical = pairs[index][1];
}

const uint8_t (*bly_dec_scan(int size))[2] {
  bly_dec_tables_init();
  return scans[size_index(size)];
}

int bly_dec_scan_index(int size, int x, int y) {
  bly_dec_tables_init();
  return scan_index[size_index(size)][y][x];
}
