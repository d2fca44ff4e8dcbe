/* Frame decoder */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "rsl_internal.h"

static uint32_t get_be(const uint8_t *src, int bytes) {
  uint32_t value = 0;
  int i;
  for (i = 0; i < bytes; i++) value = (value << 8) | src[i];
  return value;
}

int rsl_parse_header(const uint8_t *frame, uint32_t bytes, rsl_header *h) {
  rsl_geometry g;
  int i;
  if (bytes < RSL_FRAME_HDR_BYTES) return -1;
  if (memcmp(frame, "RSLV", 4) != 0 || frame[4] < 1 || frame[4] > 2) return -2;
  if (frame[5] > 1 || (frame[6] != 10 && frame[6] != 12) || frame[7] > 3) return -3;
  h->version = frame[4];
  h->chroma444 = frame[5];
  h->bit_depth = frame[6];
  h->slice_mbs = 1 << frame[7];
  h->width = (int)get_be(frame + 8, 2);
  h->height = (int)get_be(frame + 10, 2);
  h->num_slices = get_be(frame + 12, 4);
  h->frame_bytes = get_be(frame + 16, 4);
  h->data_offset = get_be(frame + 20, 4);
  if (h->width < 2 || h->width > RSL_MAX_WIDTH || h->height < 1 || h->height > RSL_MAX_HEIGHT)
    return -4;

  /* Field mode and n0, zero in a progressive frame */
  h->field_mode = frame[25];
  h->first_slices = get_be(frame + 28, 4);
  if (h->version == 1 ? h->field_mode != 0 : h->field_mode < 1 || h->field_mode > 2) return -7;
  if (frame[RSL_PROXY_FLAG_OFFSET] > 1 || frame[27] != 0) return -7;
  h->proxy = frame[RSL_PROXY_FLAG_OFFSET];
  rsl_frame_geometry_ex(h->width, h->height, h->slice_mbs, h->version == 2, h->field_mode == 2,
                        &g);
  if (h->first_slices != g.first_slices) return -7;

  if (h->num_slices != g.num_slices || h->data_offset != g.data_offset) return -5;
  if (h->frame_bytes < h->data_offset || h->frame_bytes > bytes) return -6;
  if (frame[24] > 1) return -7;
  h->alpha = frame[24];
  memcpy(h->matrix_y, frame + 32, 64);
  memcpy(h->matrix_c, frame + 96, 64);
  for (i = 0; i < 64; i++)
    if (h->matrix_y[i] == 0 || h->matrix_c[i] == 0) return -8;
  return 0;
}

/* Dequantize, inverse transform and store one block */
static void reconstruct_block(const int *levels, int n, int k, const uint8_t *matrix,
                              const uint8_t *scan, int scale, int bit_depth, uint16_t *plane,
                              int stride, int plane_w, int plane_h, int x0, int y0) {
  double coef[64], samples[64];
  double step = (double)rsl_scale_multiplier(scale) / 16.0;
  int pos, x, y;
  for (pos = 0; pos < 64; pos++) {
    int raster = scan[pos];
    coef[raster] = (double)levels[pos * n + k] * (double)matrix[raster] * step;
  }
  rsl_idct_double(coef, samples);
  for (y = 0; y < 8; y++) {
    if (y0 + y >= plane_h) break;
    for (x = 0; x < 8; x++) {
      long value;
      if (x0 + x >= plane_w) break;
      value = lround(samples[y * 8 + x] + 2048.0);
      if (value < 0) value = 0;
      if (value > 4095) value = 4095;
      if (bit_depth == 10) {
        value = (value + 2) >> 2;
        if (value > 1023) value = 1023;
      }
      plane[(size_t)(y0 + y) * (size_t)stride + (size_t)(x0 + x)] = (uint16_t)value;
    }
  }
}

/* Store the alpha samples of one slice that lie inside the picture */
static void store_alpha(const uint16_t *samples, int mbs, int first_mb, int mb_row,
                        int width, int height, uint16_t *plane, int stride) {
  int n;
  for (n = 0; n < 256 * mbs; n++) {
    int x = (first_mb + (n >> 8)) * 16 + (n & 15);
    int y = mb_row * 16 + ((n >> 4) & 15);
    if (x < width && y < height) plane[(size_t)y * (size_t)stride + (size_t)x] = samples[n];
  }
}

/* Decode every slice, and alpha too when alpha_plane is not NULL */
static int decode_frame(const uint8_t *frame, uint32_t bytes, uint16_t *const plane[3],
                        const int stride[3], uint16_t *alpha_plane, int alpha_stride) {
  rsl_header h;
  rsl_geometry g;
  uint64_t offset, sum = 0;
  uint32_t j;
  int *levels;
  int plane_w[3];
  uint32_t header_bytes;
  const uint8_t *scan;
  int interlaced, status = rsl_parse_header(frame, bytes, &h);
  if (status) return status;
  interlaced = h.version == 2;
  rsl_frame_geometry_ex(h.width, h.height, h.slice_mbs, interlaced, h.field_mode == 2, &g);
  scan = rsl_frame_scan(interlaced);
  plane_w[0] = h.width;
  plane_w[1] = plane_w[2] = h.chroma444 ? h.width : (h.width + 1) / 2;

  /* Slice table and its padding */
  for (j = 0; j < g.num_slices; j++) sum += get_be(frame + RSL_FRAME_HDR_BYTES + 2u * j, 2);
  if (g.data_offset + sum != h.frame_bytes) return -40;
  for (offset = RSL_FRAME_HDR_BYTES + 2u * (uint64_t)g.num_slices; offset < g.data_offset; offset++)
    if (frame[offset] != 0) return -41;

  header_bytes = RSL_SLICE_HDR_BYTES + (h.alpha ? RSL_ALPHA_HDR_BYTES : 0);
  levels = (int *)malloc(sizeof(int) * 64u * 8u * RSL_MAX_SLICE_MBS);
  if (!levels) return -42;
  offset = g.data_offset;
  for (j = 0; j < g.num_slices; j++) {
    rsl_slice_geom sg;
    uint32_t size = get_be(frame + RSL_FRAME_HDR_BYTES + 2u * j, 2);
    const uint8_t *slice = frame + offset;
    uint32_t luma_bytes, alpha_bytes = 0;
    uint16_t *field_plane[3];
    int field_stride[3];
    int scale, component, k, p;

    if (size < header_bytes) break;
    scale = slice[0];
    luma_bytes = get_be(slice + 2, 2);
    if (h.alpha) alpha_bytes = get_be(slice + RSL_SLICE_HDR_BYTES, 2);
    if (scale < 1 || scale > 64 || slice[1] != 0 ||
        (uint64_t)luma_bytes + alpha_bytes > size - header_bytes) {
      status = -43;
      break;
    }
    rsl_slice_geometry(&g, h.slice_mbs, h.chroma444, j, &sg);

    /* Field line y goes to frame line 2y + parity */
    for (p = 0; p < 3; p++) {
      field_plane[p] = plane[p] + (ptrdiff_t)sg.parity * stride[p];
      field_stride[p] = stride[p] << interlaced;
    }

    /* Each component on its own */
    for (component = 0; component < 2 && !status; component++) {
      int n = component == 0 ? sg.n_luma : sg.n_chroma;
      const uint8_t *data = slice + header_bytes + (component ? luma_bytes : 0);
      uint32_t length = component ? size - header_bytes - luma_bytes - alpha_bytes : luma_bytes;
      status = rsl_decode_component(data, length, n, levels);
      if (status) break;
      for (k = 0; k < n; k++) {
        int x0, y0;
        rsl_block_origin(component, h.chroma444, sg.first_mb, k, sg.row, &p, &x0, &y0);
        reconstruct_block(levels, n, k, component ? h.matrix_c : h.matrix_y, scan, scale,
                          h.bit_depth, field_plane[p], field_stride[p], plane_w[p], sg.lines,
                          x0, y0);
      }
    }
    if (status) break;

    /* Alpha after the chroma data */
    if (h.alpha && alpha_plane) {
      uint16_t samples[256 * RSL_MAX_SLICE_MBS];
      status = rsl_alpha_decode_slice(slice + size - alpha_bytes, alpha_bytes, sg.mbs,
                                      h.bit_depth, samples);
      if (status) {
        status = -45;
        break;
      }
      store_alpha(samples, sg.mbs, sg.first_mb, sg.row, h.width, sg.lines,
                  alpha_plane + (ptrdiff_t)sg.parity * alpha_stride, alpha_stride << interlaced);
    }
    offset += size;
  }
  free(levels);
  if (!status && j < g.num_slices) status = -44;
  return status;
}

int rsl_decode(const uint8_t *frame, uint32_t bytes, uint16_t *plane[3], int stride[3]) {
  return decode_frame(frame, bytes, plane, stride, NULL, 0);
}

int rsl_decode_ex(const uint8_t *frame, uint32_t bytes, uint16_t *plane[4], int stride[4]) {
  return decode_frame(frame, bytes, plane, stride, plane[3], stride[3]);
}

void rsl_field_psnr(const uint16_t *src, const uint16_t *dec, int stride, int width, int height,
                    int bit_depth, double psnr_out[2]) {
  double peak = (double)((1 << bit_depth) - 1);
  uint16_t mask = (uint16_t)((1u << bit_depth) - 1u);
  int parity, x, y;
  for (parity = 0; parity < 2; parity++) {
    double sum = 0.0, samples = 0.0;
    for (y = parity; y < height; y += 2)
      for (x = 0; x < width; x++) {
        size_t at = (size_t)y * (size_t)stride + (size_t)x;
        double d = (double)(src[at] & mask) - (double)(dec[at] & mask);
        sum += d * d;
        samples += 1.0;
      }
    psnr_out[parity] = sum == 0.0 ? RSL_PSNR_CAP : 10.0 * log10(peak * peak * samples / sum);
  }
}
