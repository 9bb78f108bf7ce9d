#include "slice_check.h"

#include <stdlib.h>
#include <string.h>

/* ARITHMETIC DECODER */
static int next_bit(decoder_t *decoder) {
  long byte = decoder->position >> 3;
  int bit = 0;
  if (byte < decoder->bytes) bit = (decoder->payload[byte] >> (7 - (decoder->position & 7))) & 1;
  decoder->position++;
  return bit;
}

void decoder_start(decoder_t *decoder, const uint8_t *payload, long bytes) {
  decoder->payload = payload;
  decoder->bytes = bytes;
  decoder->position = 0;
  decoder->range = 510;
  decoder->value = 0;
  for (int i = 0; i < 9; i++) decoder->value = decoder->value << 1 | (uint32_t)next_bit(decoder);
}

int decode_bin(decoder_t *decoder, int state) {
  int q = state < 127 - state ? state : 127 - state;
  int mps = state >= 64;
  uint32_t lps = (uint32_t)bly_rlps(q, (decoder->range >> 6) & 3);
  decoder->range -= lps;
  int bin = mps;
  if (decoder->value >= decoder->range) {
    bin = !mps;
    decoder->value -= decoder->range;
    decoder->range = lps;
  }
  while (decoder->range < 256) {
    decoder->range <<= 1;
    decoder->value = decoder->value << 1 | (uint32_t)next_bit(decoder);
  }
  return bin;
}

int decode_bypass(decoder_t *decoder) {
  decoder->value = decoder->value << 1 | (uint32_t)next_bit(decoder);
  if (decoder->value >= decoder->range) {
    decoder->value -= decoder->range;
    return 1;
  }
  return 0;
}

/* SYNTAX READER */
typedef struct {
  decoder_t coder;
  const bly_states_t *states;
  bly_counts_t counts;
  int context_bins;
} reader_t;

static int read_bin(reader_t *reader, int context) {
  int bin = decode_bin(&reader->coder, reader->states->state[context]);
  uint16_t *count = bin ? &reader->counts.n1[context] : &reader->counts.n0[context];
  if (*count < COUNT_MAX) (*count)++;
  reader->context_bins++;
  return bin;
}

static uint32_t read_bits(reader_t *reader, int length) {
  uint32_t value = 0;
  for (int i = 0; i < length; i++) value = value << 1 | (uint32_t)decode_bypass(&reader->coder);
  return value;
}

static uint32_t read_exp_golomb(reader_t *reader, int order) {
  uint32_t value = 0;
  while (decode_bypass(&reader->coder)) {
    value += 1u << order;
    order++;
  }
  return value + read_bits(reader, order);
}

static uint32_t read_remainder(reader_t *reader, int rice) {
  uint32_t prefix = 0;
  while (prefix < 4 && decode_bypass(&reader->coder)) prefix++;
  if (prefix < 4) return prefix << rice | read_bits(reader, rice);
  return (4u << rice) + read_exp_golomb(reader, rice + 1);
}

static int read_last_prefix(reader_t *reader, int base, int offset, int shift, int maximum) {
  int prefix = 0;
  while (prefix < maximum && read_bin(reader, base + offset + (prefix >> shift))) prefix++;
  return prefix;
}

/* RESIDUALS */
static const int prefix_start[8] = {0, 1, 2, 3, 4, 6, 8, 12};
static const int suffix_length[8] = {0, 0, 0, 0, 1, 1, 2, 2};

static int partial(int level) { return level < 4 ? level : 4 + (level & 1); }

static void read_residual(reader_t *reader, int32_t *levels, int size, int luma, int dq,
                          int reserve, int *in_bypass) {
  static int scan[256][2];
  bly_scan_order(size, scan);
  int grid = size / 4;
  int offset = !luma ? 10 : size == 4 ? 0 : size == 8 ? 3 : 6;
  int shift = luma && size == 4 ? 0 : 1;
  int maximum = size == 4 ? 3 : size == 8 ? 5 : 7;
  int prefix_x = read_last_prefix(reader, CTX_LAST_X, offset, shift, maximum);
  int prefix_y = read_last_prefix(reader, CTX_LAST_Y, offset, shift, maximum);
  int last_x = prefix_start[prefix_x] + (int)read_bits(reader, suffix_length[prefix_x]);
  int last_y = prefix_start[prefix_y] + (int)read_bits(reader, suffix_length[prefix_y]);
  int last = -1;
  for (int i = 0; i < size * size; i++)
    if (scan[i][0] == last_x && scan[i][1] == last_y) last = i;

  int magnitude[16][16];
  memset(magnitude, 0, sizeof(magnitude));
  int flags[4][4];
  memset(flags, 0, sizeof(flags));
  int last_group = last / 16;
  flags[scan[16 * last_group][1] / 4][scan[16 * last_group][0] / 4] = 1;
  static const int next_state[4][2] = {{0, 2}, {2, 0}, {1, 3}, {3, 1}};
  static const int neighbour[3][2] = {{1, 0}, {0, 1}, {1, 1}};
  int state = 0;

  for (int g = last_group; g >= 0; g--) {
    int gx = scan[16 * g][0] / 4;
    int gy = scan[16 * g][1] / 4;
    if (g != last_group && g != 0) {
      int right = gx + 1 < grid ? flags[gy][gx + 1] : 0;
      int below = gy + 1 < grid ? flags[gy + 1][gx] : 0;
      flags[gy][gx] = read_bin(reader, CTX_GROUP + 2 * !luma + (right + below > 0));
      if (!flags[gy][gx]) {
        for (int i = 0; i < 16; i++) state = next_state[state][0];
        continue;
      }
    }
    int first = g == last_group ? last : 16 * g + 15;
    int count = first - 16 * g + 1;
    if (!*in_bypass && reader->context_bins + 4 * count + reserve > CONTEXT_BIN_LIMIT)
      *in_bypass = 1;

    int state_at[256];
    int gt3[256];
    if (!*in_bypass) {
      for (int i = first; i >= 16 * g; i--) {
        int x = scan[i][0];
        int y = scan[i][1];
        int sum = 0;
        int nonzero = 0;
        for (int t = 0; t < 3; t++) {
          int nx = x + neighbour[t][0];
          int ny = y + neighbour[t][1];
          if (nx >= size || ny >= size) continue;
          sum += partial(magnitude[ny][nx]);
          nonzero += magnitude[ny][nx] != 0;
        }
        int u = (sum + 1) >> 1 > 2 ? 2 : (sum + 1) >> 1;
        int gsel = sum - nonzero > 3 ? 3 : sum - nonzero;
        int gchroma = gsel > 1 ? 1 : gsel;
        int p = bly_position_class(luma, x, y);
        int d = dq ? (state > 1 ? state - 1 : 0) : 0;
        int e = dq ? state >> 1 : 0;
        state_at[i] = state;
        int a = 1;
        gt3[i] = 0;
        if (i != last)
          a = read_bin(reader, luma ? CTX_SIG_LUMA + 9 * d + 3 * p + u
                                    : CTX_SIG_CHROMA + 6 * d + 3 * p + u);
        if (a) {
          int gt1 = read_bin(reader, luma ? CTX_GT1_LUMA + 4 * e + gsel
                                          : CTX_GT1_CHROMA + 2 * e + gchroma);
          a += gt1;
          if (gt1) {
            a += read_bin(reader, luma ? CTX_PAR_LUMA + gsel : CTX_PAR_CHROMA + gchroma);
            gt3[i] = read_bin(reader, luma ? CTX_GT3_LUMA + gsel : CTX_GT3_CHROMA + gchroma);
            a += 2 * gt3[i];
          }
        }
        magnitude[y][x] = a;
        state = next_state[state][a & 1];
      }
    }
    (void)state_at;

    /* Remainders or bypass levels take the template of full levels */
    for (int i = first; i >= 16 * g; i--) {
      int x = scan[i][0];
      int y = scan[i][1];
      if (!*in_bypass && !gt3[i]) continue;
      int sum = 0;
      for (int t = 0; t < 3; t++) {
        int nx = x + neighbour[t][0];
        int ny = y + neighbour[t][1];
        if (nx < size && ny < size) sum += magnitude[ny][nx];
      }
      if (!*in_bypass) {
        magnitude[y][x] += 2 * (int)read_remainder(reader, bly_rice_r2(sum));
      } else {
        magnitude[y][x] = (int)read_remainder(reader, bly_rice_r3(sum)) + (i == last);
        state = next_state[state][magnitude[y][x] & 1];
      }
    }

    for (int i = first; i >= 16 * g; i--) {
      int x = scan[i][0];
      int y = scan[i][1];
      int sign = magnitude[y][x] ? decode_bypass(&reader->coder) : 0;
      levels[y * size + x] = sign ? -magnitude[y][x] : magnitude[y][x];
    }
  }
}

/* RECONSTRUCTION */
static void rebuild(const bly_ctu_pos_t *pos, int component, uint16_t *inside, int stride, int x0,
                    int y0, int size, int mode, int pair, const int32_t *levels, int qp) {
  const bly_frame_t *frame = pos->frame;
  int16_t prediction[256];
  int32_t coefficients[256], residual[256];
  bly_predict(pos, component, 1, inside, stride, x0, y0, size, mode, prediction);
  bly_dequant(size, qp, frame->bit_depth, frame->dq_en, levels, coefficients);
  bly_inverse(size, pair, coefficients, residual, frame->bit_depth);
  int maximum = (1 << frame->bit_depth) - 1;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++) {
      int value = prediction[y * size + x] + residual[y * size + x];
      value = value < 0 ? 0 : value > maximum ? maximum : value;
      inside[(y0 + y) * stride + x0 + x] = (uint16_t)value;
    }
}

static void store(bly_frame_t *frame, int component, int row, int column, const uint16_t *block) {
  int size = component ? CHROMA_SIZE : CTU_SIZE;
  int stride = component ? frame->padded_width / 2 : frame->padded_width;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      frame->recon[component][(size_t)(row * size + y) * stride + column * size + x] =
          block[y * size + x];
}

/* SLICE */
int slice_decode(bly_frame_t *frame, const uint8_t *slot, int row, int *fallbacks) {
  long length = slot[18] | slot[19] << 8;
  reader_t reader;
  memset(&reader, 0, sizeof(reader));
  decoder_start(&reader.coder, slot + 32, length);
  bly_states_t states, previous_counts_state;
  bly_states_init(&states);
  (void)previous_counts_state;
  bly_counts_t counts[2];
  memset(counts, 0, sizeof(counts));
  int qp_pred = QP_PRED_START;
  bly_mode_map_t left_map;
  memset(&left_map, 0, sizeof(left_map));
  *fallbacks = 0;

  for (int k = 0; k < frame->columns; k++) {
    if (k >= 2) bly_states_update(&states, &counts[k & 1]);
    reader.states = &states;
    memset(&reader.counts, 0, sizeof(reader.counts));
    reader.context_bins = 0;
    bly_ctu_pos_t pos = {frame, row, k, row > 0 && frame->inter_row_en, k > 0, 0, k == 0};
    uint16_t luma[256], cb[64], cr[64];

    if (decode_bin(&reader.coder, FALLBACK_FLAG_STATE)) {
      (*fallbacks)++;
      int step = bly_fallback_step(frame->bit_depth);
      int maximum = (1 << frame->bit_depth) - 1;
      int blocks = frame->chroma_420 ? 6 : 4;
      for (int i = 0; i < blocks; i++) {
        int offset = (int)read_bits(&reader, 9);
        if (offset >= 256) offset -= 512;
        int component = i < 4 ? 0 : i - 3;
        int size = component ? CHROMA_SIZE : CTU_SIZE;
        int value = bly_dc_value(&pos, component, size) + offset * step;
        value = value < 0 ? 0 : value > maximum ? maximum : value;
        uint16_t *block = component == 0 ? luma : component == 1 ? cb : cr;
        int x0 = component ? 0 : (i & 1) * 8;
        int y0 = component ? 0 : (i >> 1) * 8;
        for (int y = 0; y < 8; y++)
          for (int x = 0; x < 8; x++) block[(y0 + y) * size + x0 + x] = (uint16_t)value;
      }
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) left_map.mode[y][x] = MODE_DC;
      left_map.valid = 1;
      memset(&counts[k & 1], 0, sizeof(counts[0]));
    } else {
      reader.context_bins = 1;

      /* Prediction information */
      int qp = qp_pred;
      if (read_bin(&reader, CTX_QP_DELTA)) {
        int negative = decode_bypass(&reader.coder);
        int magnitude = (int)read_exp_golomb(&reader, 0) + 1;
        qp += negative ? -magnitude : magnitude;
      }
      qp_pred = qp;
      bly_decision_t decision;
      memset(&decision, 0, sizeof(decision));
      decision.split16 = read_bin(&reader, CTX_SPLIT16);
      if (decision.split16)
        for (int q = 0; q < 4; q++) decision.split8[q] = read_bin(&reader, CTX_SPLIT8);
      bly_cu_t cus[16];
      int count = bly_cu_list(&decision, cus);
      bly_mode_map_t map;
      memset(&map, 0, sizeof(map));
      for (int i = 0; i < count; i++) {
        int size = cus[i].size;
        int code = -1;
        if (frame->mip_en && read_bin(&reader, CTX_MIP + (size == 4 ? 0 : size == 8 ? 1 : 2))) {
          int transpose = decode_bypass(&reader.coder);
          int index;
          if (size == 4)
            index = (int)read_bits(&reader, 4);
          else if (size == 8)
            index = (int)read_bits(&reader, 3);
          else {
            index = (int)read_bits(&reader, 2);
            if (index >= 2) index = (index << 1 | decode_bypass(&reader.coder)) - 2;
          }
          code = MODE_MIP | transpose * MODE_TRANSPOSE | index;
        } else {
          int left = MODE_DC;
          int above = MODE_DC;
          if (cus[i].x > 0)
            left = map.mode[cus[i].y / 4][cus[i].x / 4 - 1];
          else if (k > 0)
            left = left_map.mode[cus[i].y / 4][3];
          if (cus[i].y > 0) above = map.mode[cus[i].y / 4 - 1][cus[i].x / 4];
          int list[3];
          bly_mpm_list(left, above, list);
          if (read_bin(&reader, CTX_MPM)) {
            int index = decode_bypass(&reader.coder) ? 1 + decode_bypass(&reader.coder) : 0;
            code = list[index];
          } else {
            int rank = (int)read_bits(&reader, 5);
            for (int mode = 0; mode < 35; mode++) {
              if (mode == list[0] || mode == list[1] || mode == list[2]) continue;
              if (rank-- == 0) {
                code = mode;
                break;
              }
            }
          }
        }
        decision.luma_mode[cus[i].index] = (uint8_t)code;
        int shown = (code & MODE_MIP) ? MODE_PLANAR : code;
        for (int y = cus[i].y / 4; y < (cus[i].y + size) / 4; y++)
          for (int x = cus[i].x / 4; x < (cus[i].x + size) / 4; x++)
            map.mode[y][x] = (uint8_t)shown;
      }
      int chroma_mode = CHROMA_DC;
      if (frame->chroma_420)
        chroma_mode = read_bin(&reader, CTX_CHROMA_MODE) ? (int)read_bits(&reader, 2) : CHROMA_DM;

      /* Residuals */
      static const int tu_reserve[3] = {11, 17, 33};
      static const int group_reserve[3] = {0, 2, 14};
      int reserve = 0;
      for (int i = 0; i < count; i++)
        reserve += tu_reserve[cus[i].size == 4 ? 0 : cus[i].size == 8 ? 1 : 2];
      int in_bypass = 0;
      int32_t chroma_levels[2][64];
      memset(chroma_levels, 0, sizeof(chroma_levels));
      if (frame->chroma_420)
        for (int c = 0; c < 2; c++)
          if (read_bin(&reader, CTX_CBF_CHROMA + c))
            read_residual(&reader, chroma_levels[c], 8, 0, frame->dq_en,
                          reserve + (c == 0 ? 13 : 0) + 2, &in_bypass);
      int32_t luma_levels[16][256];
      memset(luma_levels, 0, sizeof(luma_levels));
      for (int i = 0; i < count; i++) {
        int sc = cus[i].size == 4 ? 0 : cus[i].size == 8 ? 1 : 2;
        reserve -= tu_reserve[sc];
        if (!read_bin(&reader, CTX_CBF_LUMA + sc)) continue;
        int pair = 0;
        if (frame->mts_en)
          while (pair < 4 && read_bin(&reader, CTX_MTS + pair)) pair++;
        decision.mts_index[cus[i].index] = (uint8_t)pair;
        read_residual(&reader, luma_levels[i], cus[i].size, 1, frame->dq_en,
                      reserve + group_reserve[sc], &in_bypass);
      }
      if (reader.context_bins > CONTEXT_BIN_LIMIT) return -2;

      /* Rebuild */
      memset(luma, 0, sizeof(luma));
      for (int i = 0; i < count; i++)
        rebuild(&pos, 0, luma, CTU_SIZE, cus[i].x, cus[i].y, cus[i].size,
                decision.luma_mode[cus[i].index], decision.mts_index[cus[i].index],
                luma_levels[i], qp);
      if (frame->chroma_420) {
        int intra;
        if (chroma_mode == CHROMA_DM) {
          int code = map.mode[2][2];
          intra = code;
        } else {
          static const int chroma_intra[4] = {MODE_PLANAR, MODE_DC, MODE_HOR, MODE_VER};
          intra = chroma_intra[chroma_mode];
        }
        rebuild(&pos, 1, cb, CHROMA_SIZE, 0, 0, 8, intra, 0, chroma_levels[0], qp);
        rebuild(&pos, 2, cr, CHROMA_SIZE, 0, 0, 8, intra, 0, chroma_levels[1], qp);
      }
      left_map = map;
      left_map.valid = 1;
      counts[k & 1] = reader.counts;
      counts[k & 1].n0[0] = counts[k & 1].n1[0] = 0;
    }

    store(frame, 0, row, k, luma);
    if (frame->chroma_420) {
      store(frame, 1, row, k, cb);
      store(frame, 2, row, k, cr);
    }
  }
  return 0;
}
