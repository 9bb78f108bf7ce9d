#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bly_model_int.h"

/* RECORD LAYOUT OF bly_decide_ref.py */
#define RECORD_WORDS 576
#define WORD_DEPTH 0
#define WORD_QP 1
#define WORD_BASE_QP 2
#define WORD_FLAGS 3
#define WORD_LUMA 4
#define WORD_LEFT 260
#define WORD_ABOVE 276
#define WORD_STATES 324
#define WORD_COMPLEXITY 452
#define WORD_CAND_COST 453
#define WORD_SPLIT16 474
#define WORD_SPLIT8 475
#define WORD_DQ 518
#define WORD_MTS 540
#define WORD_MIP 541
#define WORD_MODE 544
#define HEADER_TABLE 1
#define TABLE_BYTES 5120

#define FRAME_WIDTH (3 * CTU_SIZE)
#define FRAME_HEIGHT (2 * CTU_SIZE)

static uint32_t *read_vectors(const char *path, long *count) {
  FILE *file = fopen(path, "r");
  if (!file) return NULL;
  long capacity = 1 << 16;
  uint32_t *words = malloc(sizeof(uint32_t) * (size_t)capacity);
  unsigned value;
  *count = 0;
  while (words && fscanf(file, "%x", &value) == 1) {
    if (*count == capacity) {
      capacity *= 2;
      words = realloc(words, sizeof(uint32_t) * (size_t)capacity);
      if (!words) break;
    }
    words[(*count)++] = value;
  }
  fclose(file);
  return words;
}

/* The MIP table of a vector file sits beside it in FILE.table, one word of four bytes a line */
static int read_table(const char *vectors, uint8_t *table) {
  char path[4096];
  snprintf(path, sizeof(path), "%s.table", vectors);
  long count;
  uint32_t *words = read_vectors(path, &count);
  if (!words || count != TABLE_BYTES / 4) {
    free(words);
    return -1;
  }
  for (long i = 0; i < count; i++)
    for (int b = 0; b < 4; b++) table[4 * i + b] = (uint8_t)(words[i] >> (8 * b));
  free(words);
  return 0;
}

/* The CTU sits in row 1, in column 1 when it has a left neighbour, as in the reconstruct entry */
static int check_ctu(int index, const uint32_t *record, const uint8_t *table) {
  static uint16_t planes[2][FRAME_WIDTH * FRAME_HEIGHT];
  static uint16_t chroma[4][FRAME_WIDTH * FRAME_HEIGHT / 4];
  memset(planes, 0, sizeof(planes));
  uint32_t flags = record[WORD_FLAGS];
  int above_available = flags & 1;
  int left_available = (flags >> 1) & 1;
  int last_column = (flags >> 2) & 1;
  int column = left_available ? 1 : 0;

  bly_frame_t frame;
  memset(&frame, 0, sizeof(frame));
  frame.width = FRAME_WIDTH;
  frame.height = FRAME_HEIGHT;
  frame.padded_width = FRAME_WIDTH;
  frame.padded_height = FRAME_HEIGHT;
  frame.columns = last_column ? column + 1 : column + 2;
  frame.rows = 2;
  frame.bit_depth = 8 + 2 * (int)record[WORD_DEPTH];
  frame.depth_code = (int)record[WORD_DEPTH];
  frame.base_qp = (int)record[WORD_BASE_QP];
  frame.qp_max = 51 + 12 * frame.depth_code;
  frame.dq_en = record[WORD_DQ] != 0;
  frame.mts_en = record[WORD_MTS] != 0;
  frame.mip_en = record[WORD_MIP] != 0;
  frame.mip_table = table;
  frame.inter_row_en = 1;
  frame.tools = BLY_MODEL_TOOLS_FIRST_RELEASE;
  frame.original[0] = planes[0];
  frame.recon[0] = planes[1];
  frame.original[1] = chroma[0];
  frame.recon[1] = chroma[1];
  frame.original[2] = chroma[2];
  frame.recon[2] = chroma[3];

  /* Row above, original left column and the CTU */
  for (int x = 0; x < 3 * CTU_SIZE; x++) {
    int picture_x = (column - 1) * CTU_SIZE + x;
    if (picture_x >= 0 && picture_x < FRAME_WIDTH)
      planes[1][(CTU_SIZE - 1) * FRAME_WIDTH + picture_x] = (uint16_t)record[WORD_ABOVE + x];
  }
  for (int y = 0; y < CTU_SIZE; y++) {
    if (column > 0)
      planes[0][(CTU_SIZE + y) * FRAME_WIDTH + column * CTU_SIZE - 1] =
          (uint16_t)record[WORD_LEFT + y];
    for (int x = 0; x < CTU_SIZE; x++)
      planes[0][(CTU_SIZE + y) * FRAME_WIDTH + column * CTU_SIZE + x] =
          (uint16_t)record[WORD_LUMA + y * CTU_SIZE + x];
  }

  bly_ctu_pos_t pos;
  memset(&pos, 0, sizeof(pos));
  pos.frame = &frame;
  pos.row = 1;
  pos.column = column;
  pos.above_available = above_available;
  pos.left_available = left_available;
  pos.first_in_slice = !left_available;

  /* Search at the record's search QP, then decide at the CTU's QP */
  int errors = 0;
  bly_candidates_t candidates;
  pos.qp = frame.base_qp;
  bly_search(&pos, &candidates);
  if (candidates.complexity != record[WORD_COMPLEXITY]) {
    printf("ctu %d complexity %u expected %u\n", index, candidates.complexity,
           record[WORD_COMPLEXITY]);
    errors++;
  }
  for (int b = 0; b < 21; b++)
    if (candidates.cost[b][0] != record[WORD_CAND_COST + b]) {
      printf("ctu %d block %d candidate cost %u expected %u\n", index, b, candidates.cost[b][0],
             record[WORD_CAND_COST + b]);
      errors++;
    }

  /* Decide prices the record's first candidates, which may be MIP modes that this search omits */
  for (int b = 0; b < 21; b++) candidates.mode[b][0] = (uint8_t)record[WORD_MODE + b];

  pos.qp = (int)record[WORD_QP];
  bly_states_t snapshot;
  for (int c = 0; c < NUM_CONTEXTS; c++) snapshot.state[c] = (uint8_t)record[WORD_STATES + c];
  bly_decision_t decision;
  int64_t sample_cost;
  bly_decide(&pos, &candidates, &snapshot, &decision, &sample_cost);
  int split8 = 0;
  for (int q = 0; q < 4; q++) split8 |= decision.split8[q] << q;
  if (decision.split16 != (int)record[WORD_SPLIT16] || split8 != (int)record[WORD_SPLIT8]) {
    printf("ctu %d depth %d qp %d dq %d split %d %x expected %u %x\n", index, frame.bit_depth,
           pos.qp, frame.dq_en, decision.split16, split8, record[WORD_SPLIT16],
           record[WORD_SPLIT8]);
    errors++;
  }
  return errors;
}

int main(int argc, char **argv) {
  int errors = 0;
  int ctus = 0;
  for (int arg = 1; arg < argc; arg++) {
    long count;
    uint32_t *words = read_vectors(argv[arg], &count);
    if (!words || count < RECORD_WORDS || (long)(words[0] + 1) * RECORD_WORDS > count) {
      printf("BLY_TB FAIL cannot read %s\n", argv[arg]);
      return 1;
    }
    static uint8_t table[TABLE_BYTES];
    memset(table, 0, sizeof(table));
    if (words[HEADER_TABLE] && read_table(argv[arg], table)) {
      printf("BLY_TB FAIL cannot read the MIP table of %s\n", argv[arg]);
      return 1;
    }
    for (uint32_t k = 0; k < words[0]; k++) {
      errors += check_ctu(ctus, &words[(k + 1) * RECORD_WORDS], table);
      ctus++;
    }
    free(words);
  }
  printf("%d CTUs of the decide reference against the model, %d errors\n", ctus, errors);
  printf(errors || !ctus ? "BLY_TB FAIL\n" : "BLY_TB PASS\n");
  return errors || !ctus;
}
