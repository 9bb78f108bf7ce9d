#include <stdlib.h>
#include <string.h>

#include "bly_dec_int.h"

#define SYNC_WORD 0x53594C42u
#define HEADER_VERSION 1
#define WIDTH_MIN 64
#define WIDTH_MAX 3840
#define HEIGHT_MIN 16
#define HEIGHT_MAX 2160
#define BPP16_MIN 16
#define BPP16_MAX 48
#define FALLBACK_OFFSET_BITS 9
#define FALLBACK_OFFSET_MAX 128

typedef struct {
  bly_dec_parser_t parser;
  bly_dec_ctu_t ctu;
  uint16_t counts[2][BLY_DEC_CONTEXTS][2]; /* CTUs k - 1 and k - 2 */
  long shifts[BLY_DEC_MAX_CTUS];
} slice_state_t;

static uint64_t little_endian(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; i--) value = value << 8 | bytes[i];
  return value;
}

static int qp_max(int bit_depth) { return 51 + 6 * (bit_depth - 8); }

/* The fallback flag is priced as an LPS at its fixed state, and every offset bin as bypass. */
static int fallback_cost(int chroma_420) {
  int bypass = (chroma_420 ? 6 : 4) * FALLBACK_OFFSET_BITS;
  return (bly_dec_bound[BLY_DEC_FALLBACK_STATE][1] + 15) / 16 + bypass + 1;
}

/* HEADER */
int bly_decode_header(const uint8_t *slice, size_t bytes, bly_dec_info_t *info) {
  if (!slice || !info) return BLY_DEC_ERR_ARGUMENT;
  memset(info, 0, sizeof(*info));
  info->error_ctu = -1;
  if (bytes < BLY_DEC_HEADER_BYTES) return BLY_DEC_ERR_SHORT;
  if (little_endian(slice, 4) != SYNC_WORD) return BLY_DEC_ERR_SYNC;

  info->frame_number = (uint32_t)little_endian(slice + 4, 4);
  info->capture_time = little_endian(slice + 8, 8);
  info->row = (int)little_endian(slice + 16, 2);
  info->payload_bytes = (int)little_endian(slice + 18, 2);
  info->slice_qp = slice[20];
  info->tool_flags = slice[21];
  info->bit_depth = 8 + 2 * (slice[22] & 3);
  info->late = slice[23] & 1;
  info->width = (int)little_endian(slice + 24, 2);
  info->height = (int)little_endian(slice + 26, 2);
  info->bpp16 = slice[28];
  info->base_qp = slice[29];

  /* FIELD CHECKS */
  if (slice[30] != HEADER_VERSION || slice[31] != 0) return BLY_DEC_ERR_HEADER;
  if ((slice[21] & 0xE0) || (slice[22] & 0xFC) || (slice[22] & 3) == 3 || (slice[23] & 0xFE))
    return BLY_DEC_ERR_HEADER;
  if (info->width < WIDTH_MIN || info->width > WIDTH_MAX || (info->width & 1))
    return BLY_DEC_ERR_HEADER;
  if (info->height < HEIGHT_MIN || info->height > HEIGHT_MAX || (info->height & 1))
    return BLY_DEC_ERR_HEADER;
  if (info->bpp16 < BPP16_MIN || info->bpp16 > BPP16_MAX) return BLY_DEC_ERR_HEADER;
  if (info->base_qp > qp_max(info->bit_depth) || info->slice_qp > qp_max(info->bit_depth))
    return BLY_DEC_ERR_HEADER;
  if (info->row >= (info->height + 15) / 16) return BLY_DEC_ERR_HEADER;

  /* SLOT AND BUDGET */
  info->ctus = (info->width + 15) / 16;
  info->budget_bits = info->bpp16 * 16 * info->ctus;
  info->slot_bytes = 8 * (4 + (info->budget_bits + 63) / 64);
  if (8 * info->payload_bytes > info->budget_bits) return BLY_DEC_ERR_LENGTH;
  if (bytes > (size_t)info->slot_bytes) return BLY_DEC_ERR_LENGTH;
  if (bytes < (size_t)(BLY_DEC_HEADER_BYTES + info->payload_bytes)) return BLY_DEC_ERR_SHORT;
  return BLY_DEC_OK;
}

/* SLICE */
static void tally_tools(const bly_dec_ctu_t *ctu, const bly_dec_parser_t *parser,
                        bly_dec_info_t *info) {
  if (ctu->fallback) return;
  for (int i = 0; i < ctu->cu_count; i++) {
    const bly_dec_cu_t *cu = &ctu->cu[i];
    info->cu_sizes[cu->size == 4 ? 0 : cu->size == 8 ? 1 : 2]++;
    info->cu_modes[cu->mip ? 3 : cu->mode < 2 ? cu->mode : 2]++;
    info->coded_tus += cu->tu.cbf;
    info->mts_tus += cu->tu.mts != 0;
  }
  info->coded_tus += ctu->chroma[0].cbf + ctu->chroma[1].cbf;
  info->bypass_mode_ctus += parser->bypass_mode;
}

static int decode_ctus(slice_state_t *state, const bly_dec_cfg_t *cfg,
                       const bly_dec_picture_t *picture, bly_dec_info_t *info) {
  bly_dec_parser_t *parser = &state->parser;
  bly_dec_coder_t *coder = &parser->coder;
  int fallback_bound = fallback_cost(picture->chroma_420);
  int previous_bound = 0;

  for (int k = 0; k < info->ctus; k++) {
    info->error_ctu = k;

    /* LAGGED ADAPTATION */
    if (k >= 2)
      for (int context = 1; context < BLY_DEC_CONTEXTS; context++)
        coder->state[context] = (uint8_t)bly_dec_update_state(
            coder->state[context], state->counts[1][context][0], state->counts[1][context][1]);
    memcpy(state->counts[1], state->counts[0], sizeof(state->counts[0]));

    long start = bly_dec_shift_count(coder);
    bly_dec_ctu_begin(coder);
    bly_dec_parse_ctu(parser, k, &state->ctu);
    if (parser->error) return parser->error;
    state->shifts[k] = bly_dec_shift_count(coder);

    /* CTU ACCOUNTING */
    const bly_dec_ctu_t *ctu = &state->ctu;
    int bound = ctu->fallback ? fallback_bound
                              : (coder->bound_sum + 15) / 16 + coder->bypass_bins + 1;
    info->ctu_fallback[k] = ctu->fallback;
    info->ctu_qp[k] = ctu->qp;
    info->ctu_bits[k] = (int)(state->shifts[k] - start);
    info->ctu_bound[k] = bound;
    info->ctu_context_bins[k] = coder->context_bins;
    info->ctu_cycles[k] = coder->groups + BLY_DEC_CTU_OVERHEAD;
    info->fallbacks += ctu->fallback;
    tally_tools(ctu, parser, info);

    if (coder->context_bins > BLY_DEC_BIN_LIMIT) return BLY_DEC_ERR_BIN_LIMIT;
    if (ctu->fallback)
      for (int block = 0; block < (picture->chroma_420 ? 6 : 4); block++)
        if (ctu->offset[block] < -FALLBACK_OFFSET_MAX || ctu->offset[block] > FALLBACK_OFFSET_MAX)
          return BLY_DEC_ERR_SYNTAX;

    /* COMMIT RULE */
    if (!cfg->relaxed && !ctu->fallback) {
      long spent = k >= 2 ? state->shifts[k - 2] : 0;
      long need = spent + previous_bound + bound + (long)(info->ctus - 1 - k) * fallback_bound +
                  BLY_DEC_T_BITS;
      if (info->ctu_cycles[k] > BLY_DEC_C_MAX) return BLY_DEC_ERR_CYCLES;
      if (need > info->budget_bits) return BLY_DEC_ERR_BUDGET;
      if (k == 0 && ctu->qp != info->slice_qp) return BLY_DEC_ERR_SLICE_QP;
    }
    previous_bound = bound;

    if (ctu->fallback)
      memset(state->counts[0], 0, sizeof(state->counts[0]));
    else
      memcpy(state->counts[0], coder->count, sizeof(state->counts[0]));

    int status = bly_dec_recon_ctu(picture, k, ctu);
    if (status) return status;
  }
  info->error_ctu = -1;
  return BLY_DEC_OK;
}

/* TERMINATION AND PADDING */
static int check_end(const uint8_t *slice, size_t bytes, const bly_dec_coder_t *coder,
                     bly_dec_info_t *info) {
  long shifts = bly_dec_shift_count(coder);
  long payload_bits = 8L * info->payload_bytes;
  const uint8_t *payload = slice + BLY_DEC_HEADER_BYTES;

  info->payload_bits = (int)shifts;
  if (info->payload_bytes != (shifts + 1 + 7) / 8) return BLY_DEC_ERR_LENGTH;

  /* The code value must be the multiple of 256 in [low, low + 255], so 8 zero bits follow bit t
     and what is left of the window is below 256. */
  if (coder->value > 255) return BLY_DEC_ERR_PADDING;
  for (long bit = shifts + 1; bit < payload_bits; bit++)
    if ((payload[bit >> 3] >> (7 - (bit & 7))) & 1) return BLY_DEC_ERR_PADDING;
  for (size_t i = BLY_DEC_HEADER_BYTES + (size_t)info->payload_bytes; i < bytes; i++)
    if (slice[i]) return BLY_DEC_ERR_PADDING;
  return BLY_DEC_OK;
}

int bly_decode_slice_info(const uint8_t *slice, size_t bytes, const bly_dec_cfg_t *cfg,
                          uint16_t *recon_luma, uint16_t *recon_cb, uint16_t *recon_cr,
                          int stride, bly_dec_info_t *info) {
  static const bly_dec_cfg_t default_cfg;
  bly_dec_info_t local;
  if (!info) info = &local;
  if (!cfg) cfg = &default_cfg;

  int status = bly_decode_header(slice, bytes, info);
  if (status) return status;
  int chroma_420 = (info->tool_flags >> 4) & 1;
  if (!recon_luma || stride < 16 * info->ctus || (chroma_420 && (!recon_cb || !recon_cr)))
    return BLY_DEC_ERR_ARGUMENT;

  slice_state_t *state = calloc(1, sizeof(*state));
  if (!state) return BLY_DEC_ERR_ARGUMENT;
  bly_dec_tables_init();

  bly_dec_parser_t *parser = &state->parser;
  parser->bit_depth = info->bit_depth;
  parser->chroma_420 = chroma_420;
  parser->mip_en = info->tool_flags & 1;
  parser->mts_en = (info->tool_flags >> 1) & 1;
  parser->dq_en = (info->tool_flags >> 2) & 1;
  parser->qp_max = qp_max(info->bit_depth);
  bly_dec_parser_slice_start(parser);
  bly_dec_coder_start(&parser->coder, slice + BLY_DEC_HEADER_BYTES, (size_t)info->payload_bytes);

  bly_dec_picture_t picture;
  memset(&picture, 0, sizeof(picture));
  picture.plane[0] = recon_luma;
  picture.plane[1] = recon_cb;
  picture.plane[2] = recon_cr;
  picture.stride[0] = stride;
  picture.stride[1] = stride / 2;
  picture.stride[2] = stride / 2;
  picture.bit_depth = info->bit_depth;
  picture.chroma_420 = chroma_420;
  picture.inter_row_en = (info->tool_flags >> 3) & 1;
  picture.mts_en = parser->mts_en;
  picture.dq_en = parser->dq_en;
  picture.ctus = info->ctus;
  picture.row = info->row;
  picture.mip_table = cfg->mip_table;

  /* A code value outside the initial range cannot come from any encoder. */
  if (parser->coder.value >= parser->coder.range)
    status = BLY_DEC_ERR_SYNTAX;
  else
    status = decode_ctus(state, cfg, &picture, info);
  if (!status) status = check_end(slice, bytes, &parser->coder, info);
  free(state);
  return status;
}

int bly_decode_slice(const uint8_t *slice, size_t bytes, const bly_dec_cfg_t *cfg,
                     uint16_t *recon_luma, uint16_t *recon_cb, uint16_t *recon_cr, int stride) {
  return bly_decode_slice_info(slice, bytes, cfg, recon_luma, recon_cb, recon_cr, stride, NULL);
}

const char *bly_decode_error_text(int status) {
  switch (status) {
    case BLY_DEC_OK: return "ok";
    case BLY_DEC_ERR_ARGUMENT: return "bad argument";
    case BLY_DEC_ERR_SHORT: return "slice shorter than its header and payload";
    case BLY_DEC_ERR_SYNC: return "no sync word";
    case BLY_DEC_ERR_HEADER: return "header field out of range";
    case BLY_DEC_ERR_LENGTH: return "payload length inconsistent";
    case BLY_DEC_ERR_SYNTAX: return "syntax value out of range";
    case BLY_DEC_ERR_MIP_TABLE: return "MIP CU without a table";
    case BLY_DEC_ERR_PADDING: return "bad termination or nonzero padding";
    case BLY_DEC_ERR_BIN_LIMIT: return "CTU over 768 context-coded bins";
    case BLY_DEC_ERR_CYCLES: return "CTU over C_MAX coder cycles";
    case BLY_DEC_ERR_BUDGET: return "CTU breaks the commit rule";
    case BLY_DEC_ERR_SLICE_QP: return "slice QP differs from the first CTU";
    default: return "unknown status";
  }
}
