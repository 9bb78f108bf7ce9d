#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "bly_decoder.h"

typedef struct {
  int open;
  uint32_t frame_number;
  int width;
  int height;
  int chroma_420;
  int stride;
  int rows;
  uint16_t *plane[3];
} frame_t;

static void usage(void) {
  fprintf(stderr,
          "usage: bly_decode [-t mip_table.bin] [-o recon.yuv] [-p] [-r] [-v] slices.bin\n"
          "  -t  5,120-byte MIP weight table\n"
          "  -o  write every frame as 16-bit little-endian planar samples\n"
          "  -p  write the padded picture rather than width x height\n"
          "  -r  relaxed, skip the commit, cycle and slice QP checks\n"
          "  -v  one line per slice, twice for one line per CTU\n");
}

static uint8_t *read_file(const char *path, size_t *size) {
  FILE *file = fopen(path, "rb");
  if (!file) return NULL;
  fseek(file, 0, SEEK_END);
  long length = ftell(file);
  fseek(file, 0, SEEK_SET);
  uint8_t *data = malloc(length > 0 ? (size_t)length : 1);
  if (data && length > 0 && fread(data, 1, (size_t)length, file) != (size_t)length) {
    free(data);
    data = NULL;
  }
  fclose(file);
  *size = length > 0 ? (size_t)length : 0;
  return data;
}

/* OUTPUT FRAMES */
static int write_frame(FILE *out, const frame_t *frame, int padded) {
  int components = frame->chroma_420 ? 3 : 1;
  int luma_width = padded ? frame->stride : frame->width;
  int luma_height = padded ? 16 * frame->rows : frame->height;
  for (int component = 0; component < components; component++) {
    int width = component ? luma_width / 2 : luma_width;
    int height = component ? luma_height / 2 : luma_height;
    int stride = component ? frame->stride / 2 : frame->stride;
    for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++) {
        uint16_t sample = frame->plane[component][(size_t)y * stride + x];
        uint8_t bytes[2] = {(uint8_t)(sample & 0xFF), (uint8_t)(sample >> 8)};
        if (fwrite(bytes, 1, 2, out) != 2) return -1;
      }
  }
  return 0;
}

static void frame_close(frame_t *frame, FILE *out, int padded) {
  if (frame->open && out && write_frame(out, frame, padded))
    fprintf(stderr, "bly_decode: write failed for frame %u\n", frame->frame_number);
  for (int i = 0; i < 3; i++) {
    free(frame->plane[i]);
    frame->plane[i] = NULL;
  }
  frame->open = 0;
}

static void frame_open(frame_t *frame, const bly_dec_info_t *info) {
  frame->open = 1;
  frame->frame_number = info->frame_number;
  frame->width = info->width;
  frame->height = info->height;
  frame->chroma_420 = (info->tool_flags >> 4) & 1;
  frame->stride = 16 * info->ctus;
  frame->rows = (info->height + 15) / 16;
  size_t samples = (size_t)frame->stride * frame->rows * 16;
  frame->plane[0] = calloc(samples, sizeof(uint16_t));
  frame->plane[1] = calloc(samples / 4, sizeof(uint16_t));
  frame->plane[2] = calloc(samples / 4, sizeof(uint16_t));
}

int main(int argc, char **argv) {
  const char *table_path = NULL;
  const char *output_path = NULL;
  int padded = 0;
  int relaxed = 0;
  int verbose = 0;
  int option;

  while ((option = getopt(argc, argv, "t:o:prvh")) != -1) {
    switch (option) {
      case 't': table_path = optarg; break;
      case 'o': output_path = optarg; break;
      case 'p': padded = 1; break;
      case 'r': relaxed = 1; break;
      case 'v': verbose++; break;
      default: usage(); return 2;
    }
  }
  if (optind != argc - 1) {
    usage();
    return 2;
  }

  size_t size;
  uint8_t *data = read_file(argv[optind], &size);
  if (!data) {
    fprintf(stderr, "bly_decode: cannot read %s\n", argv[optind]);
    return 2;
  }

  uint8_t *table = NULL;
  if (table_path) {
    size_t table_size;
    table = read_file(table_path, &table_size);
    if (!table || table_size != BLY_DEC_MIP_TABLE_BYTES) {
      fprintf(stderr, "bly_decode: %s is not a %d-byte MIP table\n", table_path,
              BLY_DEC_MIP_TABLE_BYTES);
      return 2;
    }
  }

  FILE *out = NULL;
  if (output_path && !(out = fopen(output_path, "wb"))) {
    fprintf(stderr, "bly_decode: cannot write %s\n", output_path);
    return 2;
  }

  bly_dec_cfg_t cfg = {table, relaxed};
  bly_dec_info_t *info = malloc(sizeof(*info));
  frame_t frame;
  memset(&frame, 0, sizeof(frame));
  int slices = 0;
  int failures = 0;
  size_t offset = 0;

  /* SLICE LOOP */
  while (offset < size) {
    const uint8_t *slice = data + offset;
    size_t remaining = size - offset;
    size_t header = remaining < BLY_DEC_HEADER_BYTES ? remaining : BLY_DEC_HEADER_BYTES;
    int status = bly_decode_header(slice, header, info);
    if (status && status != BLY_DEC_ERR_SHORT) {
      fprintf(stderr, "bly_decode: byte %zu: %s\n", offset, bly_decode_error_text(status));
      failures++;
      break;
    }
    size_t slot = (size_t)info->slot_bytes;
    if (!slot || remaining < slot) {
      fprintf(stderr, "bly_decode: byte %zu: truncated slot\n", offset);
      failures++;
      break;
    }

    if (frame.open && (info->frame_number != frame.frame_number || info->width != frame.width ||
                       info->height != frame.height))
      frame_close(&frame, out, padded);
    if (!frame.open) frame_open(&frame, info);

    status = bly_decode_slice_info(slice, slot, &cfg, frame.plane[0], frame.plane[1],
                                   frame.plane[2], frame.stride, info);
    slices++;
    if (status) {
      failures++;
      fprintf(stderr, "bly_decode: frame %u row %d CTU %d: %s\n", info->frame_number, info->row,
              info->error_ctu, bly_decode_error_text(status));
    }
    if (verbose)
      printf("frame %u row %d: %d payload bytes, %d bits of %d, %d fallbacks, slice QP %d%s\n",
             info->frame_number, info->row, info->payload_bytes, info->payload_bits,
             info->budget_bits, info->fallbacks, info->slice_qp, status ? ", failed" : "");
    if (verbose)
      printf("  CUs 4x4 %d 8x8 %d 16x16 %d, planar %d DC %d angular %d MIP %d, "
             "coded TUs %d, MTS %d, bypass-mode CTUs %d\n",
             info->cu_sizes[0], info->cu_sizes[1], info->cu_sizes[2], info->cu_modes[0],
             info->cu_modes[1], info->cu_modes[2], info->cu_modes[3], info->coded_tus,
             info->mts_tus, info->bypass_mode_ctus);
    if (verbose > 1)
      for (int k = 0; k < info->ctus && (info->error_ctu < 0 || k <= info->error_ctu); k++)
        printf("  ctu %3d: %s qp %2d bits %5d bound %5d bins %3d cycles %3d\n", k,
               info->ctu_fallback[k] ? "fallback" : "normal  ", info->ctu_qp[k],
               info->ctu_bits[k], info->ctu_bound[k], info->ctu_context_bins[k],
               info->ctu_cycles[k]);
    offset += slot;
  }

  frame_close(&frame, out, padded);
  if (out) fclose(out);
  printf("%d slices, %d failed\n", slices, failures);
  free(info);
  free(table);
  free(data);
  return failures ? 1 : 0;
}
