#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

#define SLOT_CYCLES 448
#define R_MIN 5
#define T_FLUSH 64
#define DEFAULT_MAX_WIDTH 3840
#define MAX_HEIGHT 2160

/* CONFIGURATION */
static int depth_code_of(int bit_depth) {
  switch (bit_depth) {
    case 8:
      return 0;
    case 10:
      return 1;
    case 12:
      return 2;
    default:
      return -1;
  }
}

static int slot_beats_of(int bpp16, int columns) {
  long budget = (long)bpp16 * columns * 16;
  return (int)(4 + (budget + 63) / 64);
}

int bly_model_config_check(const bly_model_cfg_t *cfg) {
  int max_width = cfg->max_width ? cfg->max_width : DEFAULT_MAX_WIDTH;
  int code = depth_code_of(cfg->bit_depth);
  if (cfg->width < 64 || cfg->width > max_width || (cfg->width & 1)) return BLY_MODEL_ERR_CONFIG;
  if (cfg->height < 16 || cfg->height > MAX_HEIGHT || (cfg->height & 1))
    return BLY_MODEL_ERR_CONFIG;
  if (code < 0 || cfg->bpp16 < 16 || cfg->bpp16 > 48) return BLY_MODEL_ERR_CONFIG;
  if (cfg->base_qp < 0 || cfg->base_qp > 51 + 12 * code) return BLY_MODEL_ERR_CONFIG;

  long columns = (cfg->width + 15) / 16;
  long period = (columns > R_MIN ? columns : R_MIN) * SLOT_CYCLES;
  long offset_min = (columns + 4) * SLOT_CYCLES + T_FLUSH;
  long offset_max = 2 * period + 4 * SLOT_CYCLES - slot_beats_of(cfg->bpp16, (int)columns);
  if (cfg->slot_offset < offset_min || cfg->slot_offset > offset_max) return BLY_MODEL_ERR_CONFIG;

  unsigned tools = cfg->tools_valid ? cfg->tools : BLY_MODEL_TOOLS_FIRST_RELEASE;
  if (cfg->dq_en && !(tools & BLY_MODEL_TOOL_DQ)) return BLY_MODEL_ERR_TOOL;
  return 0;
}

long bly_model_slot_bytes(const bly_model_cfg_t *cfg) {
  int status = bly_model_config_check(cfg);
  if (status < 0) return status;
  return 8L * slot_beats_of(cfg->bpp16, (cfg->width + 15) / 16);
}

/* FRAME SETUP */
static void pad_plane(uint16_t *padded, int padded_width, int padded_height, const uint16_t *source,
                      int width, int height, int maximum) {
  for (int y = 0; y < padded_height; y++) {
    int sy = y < height ? y : height - 1;
    for (int x = 0; x < padded_width; x++) {
      int sx = x < width ? x : width - 1;
      int value = source ? (source[(size_t)sy * width + sx] & 0xFFF) : 0;
      padded[(size_t)y * padded_width + x] = (uint16_t)(value > maximum ? maximum : value);
    }
  }
}

static void frame_free(bly_frame_t *frame) {
  for (int c = 0; c < 3; c++) {
    free(frame->original[c]);
    free(frame->recon[c]);
  }
}

static int frame_setup(bly_frame_t *frame, const bly_model_cfg_t *cfg, const uint16_t *luma,
                       const uint16_t *cb, const uint16_t *cr) {
  memset(frame, 0, sizeof(*frame));
  frame->width = cfg->width;
  frame->height = cfg->height;
  frame->columns = (cfg->width + 15) / 16;
  frame->rows = (cfg->height + 15) / 16;
  frame->padded_width = 16 * frame->columns;
  frame->padded_height = 16 * frame->rows;
  frame->bit_depth = cfg->bit_depth;
  frame->depth_code = depth_code_of(cfg->bit_depth);
  frame->chroma_420 = cfg->chroma_420 != 0;
  frame->bpp16 = cfg->bpp16;
  frame->budget = (long)cfg->bpp16 * frame->padded_width;
  frame->slot_beats = slot_beats_of(cfg->bpp16, frame->columns);
  frame->base_qp = cfg->base_qp;
  frame->qp_max = 51 + 12 * frame->depth_code;
  frame->mip_en = cfg->mip_en != 0;
  frame->mts_en = cfg->mts_en != 0;
  frame->dq_en = cfg->dq_en != 0;
  frame->inter_row_en = cfg->inter_row_en != 0;
  frame->tools = cfg->tools_valid ? cfg->tools : BLY_MODEL_TOOLS_FIRST_RELEASE;
  frame->mip_table = cfg->mip_table;

  int maximum = (1 << cfg->bit_depth) - 1;
  for (int c = 0; c < 3; c++) {
    int divide = c ? 2 : 1;
    size_t samples = (size_t)(frame->padded_width / divide) * (frame->padded_height / divide);
    frame->original[c] = calloc(samples, sizeof(uint16_t));
    frame->recon[c] = calloc(samples, sizeof(uint16_t));
    if (!frame->original[c] || !frame->recon[c]) return BLY_MODEL_ERR_MEMORY;
  }
  pad_plane(frame->original[0], frame->padded_width, frame->padded_height, luma, cfg->width,
            cfg->height, maximum);
  if (frame->chroma_420) {
    pad_plane(frame->original[1], frame->padded_width / 2, frame->padded_height / 2, cb,
              cfg->width / 2, cfg->height / 2, maximum);
    pad_plane(frame->original[2], frame->padded_width / 2, frame->padded_height / 2, cr,
              cfg->width / 2, cfg->height / 2, maximum);
  }
  return 0;
}

/* RATE CONTROL */
#define RATE_ANCHOR -34     /* estimate at 8 bits for delta 0, before the clamp */
#define RATE_SLOPE 7        /* QP steps per octave of complexity */
#define RATE_FALLBACK_STEP 6
#define RATE_PLAN_SIXTEENTHS 15 /* plan per CTU in sixteenths of T, below T for the bound margin */
#define RATE_OPENING_CTUS 3     /* CTUs of a slice before the first commit report */
#define RATE_OPENING_STEP 12
#define RATE_FLOOR_LIFT 7         /* estimate held this far above the relieved load line */
#define RATE_LOAD_AIM 420         /* coder cycles aimed at on the load line */
#define RATE_RELIEF_SHIFT 4       /* coder cycles of headroom per step of relief, as a shift */
#define RATE_RELIEF_MAX 24
/* Load line anchors, fitted by dv/tools/bly_fit_floor.py, which builds the model with the line
   out of reach to see the coder load below it. */
#ifndef RATE_FLOOR_ANCHOR_420
#define RATE_FLOOR_ANCHOR_420 -48
#endif
#ifndef RATE_FLOOR_ANCHOR_400
#define RATE_FLOOR_ANCHOR_400 -53
#endif

typedef struct {
  int shift;          /* s */
  long *position;     /* t(k) of the slice */
  uint32_t *bound;
  uint32_t *complexity;
  uint8_t *fallback;
  int *qp;
  int *cycles;
  long *relief;
} rate_t;

static long floor_shift(long value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (1L << shift) - 1) >> shift);
}

static int floor_log2(unsigned long value) {
  int result = -1;
  while (value) {
    result++;
    value >>= 1;
  }
  return result;
}

/* log2 in eighths of an octave: the leading one's position and the three bits below it */
static int log2_eighths(unsigned long value) {
  int whole = floor_log2(value);
  unsigned long mantissa = whole >= 3 ? value >> (whole - 3) : value << (3 - whole);
  return 8 * whole + (int)(mantissa & 7);
}

static long clamp_long(long value, long low, long high) {
  return value < low ? low : value > high ? high : value;
}

/* 2^(i/8) in 256ths */
static const int rate_exp2[8] = {256, 279, 304, 332, 362, 395, 431, 470};

/* QN(j), the load line: the QP' at which the CTU's bins are expected to fill the coder's slot */
static long rate_load(const bly_frame_t *frame, uint32_t complexity) {
  long anchor = frame->chroma_420 ? RATE_FLOOR_ANCHOR_420 : RATE_FLOOR_ANCHOR_400;
  return floor_shift(3L * log2_eighths((unsigned long)complexity + 1), 2) + anchor;
}

/* QE(j) before its clamp, never below the load line plus the lift */
static long rate_estimate(const bly_frame_t *frame, uint32_t complexity, long relief) {
  long delta = log2_eighths((unsigned long)complexity + 1) -
               log2_eighths((unsigned long)frame->bpp16) - 16L * frame->depth_code;
  long estimate = RATE_ANCHOR + 12L * frame->depth_code + floor_shift(RATE_SLOPE * delta, 3);
  long lifted = rate_load(frame, complexity) - relief + RATE_FLOOR_LIFT;
  return estimate > lifted ? estimate : lifted;
}

/* G(j), the bits that CTU j is expected to spend at its QP */
static long rate_expected(const bly_frame_t *frame, const rate_t *rate, int j) {
  long margin = rate_estimate(frame, rate->complexity[j], rate->relief[j]) - rate->qp[j];
  long eighths = clamp_long(margin + floor_shift(margin, 3), -64, 16);
  long scaled = 16L * frame->bpp16 * rate_exp2[eighths & 7];
  long whole = floor_shift(eighths, 3);
  return whole >= 0 ? (scaled << whole) >> 8 : scaled >> (8 - whole);
}

/* QP(k) is settled before search starts CTU k, when code has reported CTU k - 4 and reconstruct
   has committed CTU k - 3. CTUs k - 2 and k - 1 are counted at their expected bits. */
static int rate_qp(const bly_frame_t *frame, rate_t *rate, int k) {
  long known = 0;
  long fallbacks = 0;
  if (k >= 3) {
    known = (k >= 4 ? rate->position[k - 4] : 0) + rate->bound[k - 3];
    for (int j = 0; j <= k - 3; j++) fallbacks += rate->fallback[j];
  }
  long expected = 0;
  for (int j = k >= 2 ? k - 2 : 0; j < k; j++) expected += rate_expected(frame, rate, j);
  long buffer = known + expected - (long)k * RATE_PLAN_SIXTEENTHS * frame->bpp16;
  long buffer_qp = clamp_long(floor_shift(buffer, rate->shift), -12, 24);
  long relief = 0;
  if (k >= 3 && !rate->fallback[k - 3]) {
    long load_margin = rate->qp[k - 3] - rate_load(frame, rate->complexity[k - 3]);
    relief = clamp_long(floor_shift(RATE_LOAD_AIM - rate->cycles[k - 3], RATE_RELIEF_SHIFT) -
                            load_margin, 0, RATE_RELIEF_MAX);
  }
  rate->relief[k] = relief;
  long estimate = clamp_long(rate_estimate(frame, rate->complexity[k], relief), 0, frame->qp_max);
  long qp = estimate + buffer_qp + RATE_FALLBACK_STEP * fallbacks;

  if (k < RATE_OPENING_CTUS) {
    long previous = k ? rate->qp[k - 1] : frame->base_qp;
    qp = clamp_long(qp, previous - RATE_OPENING_STEP, previous + RATE_OPENING_STEP);
  }
  qp = clamp_long(qp, 0, frame->qp_max);
  long floor_qp = clamp_long(rate_load(frame, rate->complexity[k]) - relief, 0, frame->qp_max);
  return (int)(qp > floor_qp ? qp : floor_qp);
}

/* SLICE HEADER */
static void put_le(uint8_t *bytes, uint64_t value, int count) {
  for (int i = 0; i < count; i++) bytes[i] = (uint8_t)(value >> (8 * i));
}

static void write_header(uint8_t *slot, const bly_model_cfg_t *cfg, const bly_frame_t *frame,
                         int row, long payload_bytes, int slice_qp) {
  put_le(slot + 0, SYNC_WORD, 4);
  put_le(slot + 4, cfg->frame_number, 4);
  put_le(slot + 8, cfg->capture_time, 8);
  put_le(slot + 16, (uint64_t)row, 2);
  put_le(slot + 18, (uint64_t)payload_bytes, 2);
  slot[20] = (uint8_t)slice_qp;
  slot[21] = (uint8_t)(frame->mip_en | frame->mts_en << 1 | frame->dq_en << 2 |
                       frame->inter_row_en << 3 | frame->chroma_420 << 4);
  slot[22] = (uint8_t)frame->depth_code;
  slot[23] = (uint8_t)(cfg->row_late && cfg->row_late[row] ? 1 : 0);
  put_le(slot + 24, (uint64_t)cfg->width, 2);
  put_le(slot + 26, (uint64_t)cfg->height, 2);
  slot[28] = (uint8_t)cfg->bpp16;
  slot[29] = (uint8_t)cfg->base_qp;
  slot[30] = HEADER_VERSION;
  slot[31] = 0;
}

/* CTU SAMPLES */
static void store_ctu(bly_frame_t *frame, int row, int column, const uint16_t *luma,
                      const uint16_t *cb, const uint16_t *cr) {
  for (int y = 0; y < CTU_SIZE; y++)
    memcpy(&frame->recon[0][(size_t)(row * CTU_SIZE + y) * frame->padded_width + column * CTU_SIZE],
           &luma[y * CTU_SIZE], CTU_SIZE * sizeof(uint16_t));
  if (!frame->chroma_420) return;
  int stride = frame->padded_width / 2;
  for (int y = 0; y < CHROMA_SIZE; y++) {
    size_t offset = (size_t)(row * CHROMA_SIZE + y) * stride + column * CHROMA_SIZE;
    memcpy(&frame->recon[1][offset], &cb[y * CHROMA_SIZE], CHROMA_SIZE * sizeof(uint16_t));
    memcpy(&frame->recon[2][offset], &cr[y * CHROMA_SIZE], CHROMA_SIZE * sizeof(uint16_t));
  }
}

static void fill_record(bly_model_ctu_t *record, const bly_decision_t *decision,
                        const bly_levels_t *levels) {
  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);
  record->coded_luma = 0;
  for (int i = 0; i < count; i++)
    for (int y = cus[i].y; y < cus[i].y + cus[i].size; y++)
      for (int x = cus[i].x; x < cus[i].x + cus[i].size; x++)
        if (levels->luma[y * CTU_SIZE + x]) record->coded_luma |= (uint16_t)(1u << cus[i].index);
  record->split16 = decision->split16;
  memcpy(record->split8, decision->split8, sizeof(record->split8));
  memcpy(record->luma_mode, decision->luma_mode, sizeof(record->luma_mode));
  memcpy(record->mts_index, decision->mts_index, sizeof(record->mts_index));
  record->chroma_mode = decision->chroma_mode;
  memcpy(record->fallback_offset, levels->fallback_offset, sizeof(record->fallback_offset));
}

/* SLICE */
typedef struct {
  bly_bins_t normal;
  bly_bins_t fallback;
  bly_counts_t counts[2]; /* CTUs k - 1 and k - 2 by parity */
  bly_levels_t levels;
  bly_levels_t fallback_levels;
} slice_work_t;

static long encode_slice(bly_frame_t *frame, const bly_model_cfg_t *cfg, int row, uint8_t *slot,
                         slice_work_t *work, bly_model_trace_t *trace) {
  int columns = frame->columns;
  int fallback_cost = bly_fallback_cost(frame);
  rate_t rate;
  memset(&rate, 0, sizeof(rate));
  rate.shift = 3 + floor_log2((unsigned long)frame->bpp16);
  rate.position = calloc((size_t)columns, sizeof(long));
  rate.bound = calloc((size_t)columns, sizeof(uint32_t));
  rate.complexity = calloc((size_t)columns, sizeof(uint32_t));
  rate.fallback = calloc((size_t)columns, sizeof(uint8_t));
  rate.qp = calloc((size_t)columns, sizeof(int));
  rate.cycles = calloc((size_t)columns, sizeof(int));
  rate.relief = calloc((size_t)columns, sizeof(long));

  bly_coder_t coder;
  bly_coder_init(&coder, frame->budget + 64);
  bly_states_t states;
  bly_states_t snapshot;
  bly_states_init(&states);
  bly_states_init(&snapshot);
  memset(work->counts, 0, sizeof(work->counts));

  int qp_pred = QP_PRED_START;
  int slice_qp = 0;
  bly_mode_map_t left_map;
  memset(&left_map, 0, sizeof(left_map));

  for (int k = 0; k < columns; k++) {
    /* Context states S(k) and the snapshot S(k - 1) */
    snapshot = states;
    if (k >= 2) bly_states_update(&states, &work->counts[k & 1]);

    bly_ctu_pos_t pos;
    pos.frame = frame;
    pos.row = row;
    pos.column = k;
    pos.above_available = row > 0 && frame->inter_row_en;
    pos.left_available = k > 0;
    pos.first_in_slice = k == 0;

    /* Rate control, then search at the QP of the CTU */
    rate.complexity[k] = bly_complexity(&pos);
    pos.qp = rate_qp(frame, &rate, k);
    rate.qp[k] = pos.qp;
    if (k == 0) slice_qp = pos.qp;
    bly_candidates_t candidates;
    bly_search(&pos, &candidates);

    /* Decide, reconstruct and the fallback beside it */
    bly_decision_t decision;
    int64_t rd_sample_cost = 0;
    int64_t rd_cost = bly_decide(&pos, &candidates, &snapshot, &decision, &rd_sample_cost);
    if (cfg->forced) {
      const bly_model_ctu_t *forced = &cfg->forced[(size_t)row * columns + k];
      decision.split16 = forced->split16;
      for (int q = 0; q < 4; q++) decision.split8[q] = forced->split16 && forced->split8[q];
      memcpy(decision.luma_mode, forced->luma_mode, sizeof(decision.luma_mode));
      memcpy(decision.mts_index, forced->mts_index, sizeof(decision.mts_index));
      decision.chroma_mode = forced->chroma_mode;
    }
    int64_t rd_cost_exhaustive = 0;
    int64_t rd_sample_cost_exhaustive = 0;
    if (cfg->exhaustive_reference && trace && trace->ctus) {
      bly_decision_t reference;
      rd_cost_exhaustive =
          bly_decide_exhaustive(&pos, &snapshot, &reference, &rd_sample_cost_exhaustive);
    }
    uint16_t luma[CTU_SIZE * CTU_SIZE], cb[64], cr[64];
    uint16_t fallback_luma[CTU_SIZE * CTU_SIZE], fallback_cb[64], fallback_cr[64];
    memset(cb, 0, sizeof(cb));
    memset(cr, 0, sizeof(cr));
    memset(fallback_cb, 0, sizeof(fallback_cb));
    memset(fallback_cr, 0, sizeof(fallback_cr));
    bly_reconstruct(&pos, &decision, &snapshot, &work->levels, luma, cb, cr);
    bly_fallback(&pos, &work->levels, fallback_luma, fallback_cb, fallback_cr);
    work->fallback_levels = work->levels;

    /* Bins, bound and commit */
    bly_bins_reset(&work->normal);
    bly_syntax_in_t syntax_in;
    syntax_in.qp_pred = qp_pred;
    syntax_in.left_map = k > 0 ? &left_map : NULL;
    int bypass_switch = 0;
    int overflow = bly_syntax_ctu(frame, &decision, &work->levels, pos.qp, &syntax_in,
                                  &work->normal, &bypass_switch);
    int cycles = bly_bins_groups(&work->normal) + CTU_CODER_OVERHEAD;
    uint32_t normal_bound = bly_bins_bound(&work->normal, &states);
    long exact = k >= 2 ? rate.position[k - 2] : 0;
    long previous_bound = k >= 1 ? rate.bound[k - 1] : 0;
    int keep = overflow == 0 && cycles <= C_MAX && work->normal.context_bins <= CONTEXT_BIN_LIMIT &&
               exact + previous_bound + normal_bound + (long)(columns - 1 - k) * fallback_cost +
                       T_BITS <= frame->budget;

    bly_counts_t *counts = &work->counts[k & 1];
    memset(counts, 0, sizeof(*counts));
    if (keep) {
      bly_coder_code(&coder, &states, &work->normal);
      bly_counts_add(counts, &work->normal);
      rate.bound[k] = normal_bound;
      qp_pred = pos.qp;
      bly_mode_map_build(&decision, &left_map);
      store_ctu(frame, row, k, luma, cb, cr);
    } else {
      bly_bins_reset(&work->fallback);
      bly_syntax_fallback(frame, &work->fallback_levels, &work->fallback);
      bly_coder_code(&coder, &states, &work->fallback);
      rate.bound[k] = (uint32_t)fallback_cost;
      rate.fallback[k] = 1;
      memset(&left_map, 0, sizeof(left_map));
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) left_map.mode[y][x] = MODE_DC;
      left_map.valid = 1;
      store_ctu(frame, row, k, fallback_luma, fallback_cb, fallback_cr);
    }
    rate.position[k] = coder.t;
    rate.cycles[k] = cycles;

    if (trace && trace->ctus) {
      bly_model_ctu_t *record = &trace->ctus[(size_t)row * columns + k];
      memset(record, 0, sizeof(*record));
      record->row = row;
      record->column = k;
      record->qp = pos.qp;
      record->fallback = !keep;
      fill_record(record, &decision, &work->levels);
      record->complexity = candidates.complexity;
      record->bits = (uint32_t)(coder.t - (k ? rate.position[k - 1] : 0));
      record->bound = rate.bound[k];
      record->normal_bound = normal_bound;
      record->context_bins = work->normal.context_bins;
      record->bypass_bins = work->normal.bypass_bins;
      record->coder_cycles = cycles;
      record->bypass_switch = bypass_switch;
      record->rd_cost = rd_cost;
      record->rd_cost_exhaustive = rd_cost_exhaustive;
      record->rd_sample_cost = rd_sample_cost;
      record->rd_sample_cost_exhaustive = rd_sample_cost_exhaustive;
      memcpy(record->snapshot, snapshot.state, sizeof(record->snapshot));
    }
  }

  long slot_bytes = 8L * frame->slot_beats;
  memset(slot, 0, (size_t)slot_bytes);
  long payload = bly_coder_finish(&coder, slot + SLOT_HEADER_BYTES, frame->budget / 8);
  bly_coder_free(&coder);
  free(rate.position);
  free(rate.bound);
  free(rate.complexity);
  free(rate.fallback);
  free(rate.qp);
  free(rate.cycles);
  free(rate.relief);
  if (payload < 0) return BLY_MODEL_ERR_OVERRUN;
  write_header(slot, cfg, frame, row, payload, slice_qp);
  if (trace && trace->payload_bytes) trace->payload_bytes[row] = (uint32_t)payload;
  return payload;
}

/* FRAME */
int bly_model_encode_frame_trace(const bly_model_cfg_t *cfg, const uint16_t *luma,
                                 const uint16_t *cb, const uint16_t *cr, uint8_t *slices_out,
                                 size_t *slice_bytes, int max_rows, bly_model_trace_t *trace) {
  int status = bly_model_config_check(cfg);
  if (status < 0) return status;

  bly_frame_t frame;
  status = frame_setup(&frame, cfg, luma, cb, cr);
  slice_work_t *work = calloc(1, sizeof(*work));
  if (status < 0 || !work) {
    frame_free(&frame);
    free(work);
    return BLY_MODEL_ERR_MEMORY;
  }

  int rows = frame.rows < max_rows ? frame.rows : max_rows;
  if (rows < 0) rows = 0;
  size_t slot_bytes = 8u * (size_t)frame.slot_beats;
  int result = rows;
  for (int row = 0; row < rows; row++) {
    long payload = encode_slice(&frame, cfg, row, slices_out + slot_bytes * row, work, trace);
    if (payload < 0) {
      result = (int)payload;
      break;
    }
    if (slice_bytes) slice_bytes[row] = slot_bytes;
  }

  if (trace) {
    for (int c = 0; c < 3; c++) {
      if (!trace->recon[c]) continue;
      int divide = c ? 2 : 1;
      size_t samples = (size_t)(frame.padded_width / divide) * (frame.padded_height / divide);
      memcpy(trace->recon[c], frame.recon[c], samples * sizeof(uint16_t));
    }
  }
  frame_free(&frame);
  free(work);
  return result;
}

int bly_model_encode_frame(const bly_model_cfg_t *cfg, const uint16_t *luma, const uint16_t *cb,
                           const uint16_t *cr, uint8_t *slices_out, size_t *slice_bytes,
                           int max_rows) {
  return bly_model_encode_frame_trace(cfg, luma, cb, cr, slices_out, slice_bytes, max_rows, NULL);
}
