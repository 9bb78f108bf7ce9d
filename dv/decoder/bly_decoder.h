#ifndef BLY_DECODER_H
#define BLY_DECODER_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BLY_DEC_HEADER_BYTES 32
#define BLY_DEC_MIP_TABLE_BYTES 5120
#define BLY_DEC_MAX_CTUS 240

/* RESULT CODES */
enum {
  BLY_DEC_OK = 0,
  BLY_DEC_ERR_ARGUMENT = -1,  /* null pointer or stride too small */
  BLY_DEC_ERR_SHORT = -2,     /* fewer bytes than the header and payload need */
  BLY_DEC_ERR_SYNC = -3,      /* sync word */
  BLY_DEC_ERR_HEADER = -4,    /* version, reserved bits or a field out of range */
  BLY_DEC_ERR_LENGTH = -5,    /* payload length against budget, slot or coded bits */
  BLY_DEC_ERR_SYNTAX = -6,    /* a decoded value the format does not allow */
  BLY_DEC_ERR_MIP_TABLE = -7, /* a MIP CU with no table */
  BLY_DEC_ERR_PADDING = -8,   /* nonzero bits after the termination or in the padding */
  BLY_DEC_ERR_BIN_LIMIT = -9, /* more than 768 context-coded bins in a CTU */
  BLY_DEC_ERR_CYCLES = -10,   /* normal CTU over C_MAX coder cycles */
  BLY_DEC_ERR_BUDGET = -11,   /* normal CTU that fails the commit rule */
  BLY_DEC_ERR_SLICE_QP = -12  /* header slice QP differs from the first CTU's QP */
};

typedef struct {
  const uint8_t *mip_table; /* 5,120 bytes in table order, needed only by slices that use MIP */
  int relaxed;              /* nonzero skips the commit, cycle and slice QP checks */
} bly_dec_cfg_t;

typedef struct {
  uint32_t frame_number;
  uint64_t capture_time;
  int row;
  int payload_bytes;
  int slice_qp;
  int tool_flags;
  int bit_depth; /* 8, 10 or 12 */
  int late;
  int width;
  int height;
  int bpp16;
  int base_qp;
  int ctus;
  int slot_bytes;
  int budget_bits;
  int payload_bits; /* coder shift count after the last CTU */
  int fallbacks;
  int cu_sizes[3];       /* 4x4, 8x8, 16x16 CUs */
  int cu_modes[4];       /* planar, DC, angular, MIP */
  int coded_tus;         /* TUs with a cbf of 1, chroma included */
  int mts_tus;           /* luma TUs with a nonzero MTS index */
  int bypass_mode_ctus;  /* CTUs whose coefficients switched to bypass mode */
  int error_ctu; /* CTU being decoded when an error was found, -1 otherwise */
  int ctu_fallback[BLY_DEC_MAX_CTUS];
  int ctu_qp[BLY_DEC_MAX_CTUS];
  int ctu_bits[BLY_DEC_MAX_CTUS];
  int ctu_bound[BLY_DEC_MAX_CTUS];
  int ctu_context_bins[BLY_DEC_MAX_CTUS];
  int ctu_cycles[BLY_DEC_MAX_CTUS];
} bly_dec_info_t;

/* The planes cover the whole padded picture. Luma has the given stride and chroma half of it.
   The slice writes its own CTU row and reads the bottom line of the row above, so the slices of a
   frame must be decoded into the same planes in row order. Cb and Cr may be null in 4:0:0. */
int bly_decode_slice(const uint8_t *slice, size_t bytes, const bly_dec_cfg_t *cfg,
                     uint16_t *recon_luma, uint16_t *recon_cb, uint16_t *recon_cr, int stride);

int bly_decode_slice_info(const uint8_t *slice, size_t bytes, const bly_dec_cfg_t *cfg,
                          uint16_t *recon_luma, uint16_t *recon_cb, uint16_t *recon_cr,
                          int stride, bly_dec_info_t *info);

/* Header fields alone, without decoding the payload. */
int bly_decode_header(const uint8_t *slice, size_t bytes, bly_dec_info_t *info);

const char *bly_decode_error_text(int status);

#ifdef __cplusplus
}
#endif

#endif
