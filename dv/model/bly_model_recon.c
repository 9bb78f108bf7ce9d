#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

#define FRAME_WIDTH (3 * CTU_SIZE)
#define FRAME_HEIGHT (2 * CTU_SIZE)

/* RECORD CHECKS */
static int mode_legal(int code, int size) {
  if (code & MODE_MIP) {
    int matrices = size == 4 ? 16 : size == 8 ? 8 : 6;
    return (code & 63) < matrices;
  }
  return code <= 34;
}

static int record_legal(const bly_model_recon_in_t *in, const bly_decision_t *decision) {
  if (in->bit_depth != 8 && in->bit_depth != 10 && in->bit_depth != 12) return 0;
  if (in->qp < 0 || in->qp > 51 + 6 * (in->bit_depth - 8)) return 0;
  if (in->chroma_mode < CHROMA_PLANAR || in->chroma_mode > CHROMA_DM) return 0;
  bly_cu_t cus[16];
  int count = bly_cu_list(decision, cus);
  for (int i = 0; i < count; i++) {
    if (!mode_legal(decision->luma_mode[cus[i].index], cus[i].size)) return 0;
    if (decision->mts_index[cus[i].index] > 4) return 0;
  }
  return 1;
}

/* PICTURE AROUND THE CTU */
/* The CTU sits in row 1 of a picture two rows high, in column 1 when it has a left neighbour and
   column 0 otherwise. The row above and the left column are written where the model reads them,
   so availability follows the model's own rules for the picture edge. */
static void place(bly_frame_t *frame, int component, int column, const uint16_t *above,
                  const uint16_t *left, const uint16_t *original) {
  int size = component ? CHROMA_SIZE : CTU_SIZE;
  int stride = component ? FRAME_WIDTH / 2 : FRAME_WIDTH;
  uint16_t *recon = frame->recon[component];
  uint16_t *source = frame->original[component];
  for (int x = 0; x < 3 * size; x++) {
    int picture_x = (column - 1) * size + x;
    if (picture_x >= 0 && picture_x < stride) recon[(size - 1) * stride + picture_x] = above[x];
  }
  for (int y = 0; y < size; y++) {
    if (column > 0) recon[(size + y) * stride + column * size - 1] = left[y];
    for (int x = 0; x < size; x++)
      source[(size + y) * stride + column * size + x] = original[y * size + x];
  }
}

/* ENTRY */
int bly_model_reconstruct_ctu(const bly_model_recon_in_t *in, bly_model_recon_out_t *out) {
  bly_decision_t decision;
  memset(&decision, 0, sizeof(decision));
  decision.split16 = in->split16 != 0;
  for (int q = 0; q < 4; q++) decision.split8[q] = decision.split16 && ((in->split8 >> q) & 1);
  memcpy(decision.luma_mode, in->luma_mode, sizeof(decision.luma_mode));
  memcpy(decision.mts_index, in->mts_index, sizeof(decision.mts_index));
  decision.chroma_mode = in->chroma_mode;
  if (!record_legal(in, &decision)) return BLY_MODEL_ERR_CONFIG;

  static uint16_t planes[2][3][FRAME_WIDTH * FRAME_HEIGHT];
  memset(planes, 0, sizeof(planes));
  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  int column = in->left_available ? 1 : 0;
  frame.width = FRAME_WIDTH;
  frame.height = FRAME_HEIGHT;
  frame.padded_width = FRAME_WIDTH;
  frame.padded_height = FRAME_HEIGHT;
  frame.columns = in->last_column ? column + 1 : column + 2;
  frame.rows = 2;
  frame.bit_depth = in->bit_depth;
  frame.depth_code = in->bit_depth == 8 ? 0 : in->bit_depth == 10 ? 1 : 2;
  frame.chroma_420 = in->chroma_420;
  frame.base_qp = in->qp;
  frame.qp_max = 51 + 6 * (in->bit_depth - 8);
  frame.mip_en = 1;
  frame.mts_en = in->mts_en;
  frame.dq_en = in->dq_en;
  frame.inter_row_en = 1;
  frame.tools = BLY_MODEL_TOOLS_ALL;
  frame.mip_table = in->mip_table;
  for (int c = 0; c < 3; c++) {
    frame.original[c] = planes[0][c];
    frame.recon[c] = planes[1][c];
  }
  place(&frame, 0, column, in->above_luma, in->left_luma, in->original_luma);
  if (in->chroma_420) {
    place(&frame, 1, column, in->above_cb, in->left_cb, in->original_cb);
    place(&frame, 2, column, in->above_cr, in->left_cr, in->original_cr);
  }

  bly_ctu_pos_t pos;
  memset(&pos, 0, sizeof(pos));
  pos.frame = &frame;
  pos.row = 1;
  pos.column = column;
  pos.above_available = in->above_available;
  pos.left_available = in->left_available;
  pos.qp = in->qp;
  pos.first_in_slice = !in->left_available;

  bly_states_t snapshot;
  memcpy(snapshot.state, in->snapshot, sizeof(snapshot.state));

  /* Normal coding, then the fallback beside it */
  bly_levels_t levels;
  memset(out, 0, sizeof(*out));
  bly_reconstruct(&pos, &decision, &snapshot, &levels, out->luma, out->cb, out->cr);
  memcpy(out->levels_luma, levels.luma, sizeof(out->levels_luma));
  memcpy(out->levels_cb, levels.cb, sizeof(out->levels_cb));
  memcpy(out->levels_cr, levels.cr, sizeof(out->levels_cr));
  bly_fallback(&pos, &levels, out->fallback_luma, out->fallback_cb, out->fallback_cr);
  memcpy(out->fallback_offset, levels.fallback_offset, sizeof(out->fallback_offset));
  if (!in->chroma_420) {
    memset(out->cb, 0, sizeof(out->cb));
    memset(out->cr, 0, sizeof(out->cr));
    memset(out->fallback_cb, 0, sizeof(out->fallback_cb));
    memset(out->fallback_cr, 0, sizeof(out->fallback_cr));
  }
  return 0;
}
