#ifndef SLICE_CHECK_H
#define SLICE_CHECK_H

#include <stdint.h>

#include "bly_model_int.h"

typedef struct {
  const uint8_t *payload;
  long bytes;
  long position;
  uint32_t range;
  uint32_t value;
} decoder_t;

void decoder_start(decoder_t *decoder, const uint8_t *payload, long bytes);
int decode_bin(decoder_t *decoder, int state);
int decode_bypass(decoder_t *decoder);

/* Parses one slot and rebuilds its row into frame->recon. Returns 0 or a negative code. */
int slice_decode(bly_frame_t *frame, const uint8_t *slot, int row, int *fallbacks);

#endif
