/* Quarter-resolution proxy */
#include <math.h>
#include <string.h>

#include "rsl_internal.h"

void rsl_proxy_size(int width, int height, int interlaced, int *proxy_width, int *proxy_height) {
  int top = (height + 1) / 2, bottom = height / 2;
  *proxy_width = (width + 1) / 2;
  *proxy_height = interlaced ? (top + 1) / 2 + (bottom + 1) / 2 : (height + 1) / 2;
}

void rsl_proxy_params(const rsl_params *p, uint32_t target, uint32_t out_size, rsl_params *proxy) {
  *proxy = *p;
  rsl_proxy_size(p->width, p->height, p->interlaced, &proxy->width, &proxy->height);
  proxy->bottom_first = p->interlaced ? p->bottom_first : 0;
  proxy->target = target;
  proxy->out_size = out_size;
}

int rsl_proxy_valid(const rsl_params *p, uint32_t target, uint32_t out_size) {
  rsl_params proxy;
  rsl_geometry g;
  if (p->width < RSL_PROXY_MIN_SOURCE || p->height < RSL_PROXY_MIN_SOURCE) return 0;
  rsl_proxy_params(p, target, out_size, &proxy);
  rsl_frame_geometry_ex(proxy.width, proxy.height, proxy.slice_mbs, proxy.interlaced,
                        proxy.bottom_first, &g);
  return target >= g.data_offset && out_size >= g.data_offset;
}

void rsl_plane_widths(const rsl_params *p, int widths[4]) {
  widths[0] = widths[3] = p->width;
  widths[1] = widths[2] = p->chroma444 ? p->width : (p->width + 1) / 2;
}

void rsl_proxy_picture(const rsl_params *p, const rsl_picture *source, uint16_t *const plane[4],
                       const int stride[4]) {
  uint32_t mask = (1u << p->bit_depth) - 1u;
  int source_width[4];
  int planes = p->alpha ? 4 : 3;
  int fields = p->interlaced ? 2 : 1;
  int c, parity, x, y;

  rsl_plane_widths(p, source_width);
  for (c = 0; c < planes; c++) {
    int width = source_width[c];
    int proxy_width = (width + 1) / 2;
    for (parity = 0; parity < fields; parity++) {
      int lines = p->interlaced ? (parity ? p->height / 2 : (p->height + 1) / 2) : p->height;
      int proxy_lines = (lines + 1) / 2;
      for (y = 0; y < proxy_lines; y++) {
        /* Field lines 2y and 2y + 1, the second clamped to the field */
        int upper = 2 * y;
        int lower = 2 * y + 1 < lines ? 2 * y + 1 : lines - 1;
        const uint16_t *row0 = source->plane[c] +
                               (size_t)(upper * fields + parity) * (size_t)source->stride[c];
        const uint16_t *row1 = source->plane[c] +
                               (size_t)(lower * fields + parity) * (size_t)source->stride[c];
        uint16_t *out = plane[c] + (size_t)(y * fields + parity) * (size_t)stride[c];
        for (x = 0; x < proxy_width; x++) {
          int left = 2 * x;
          int right = 2 * x + 1 < width ? 2 * x + 1 : width - 1;
          uint32_t sum = (row0[left] & mask) + (row0[right] & mask) + (row1[left] & mask) +
                         (row1[right] & mask);
          out[x] = (uint16_t)((sum + 2u) >> 2);
        }
      }
    }
  }
}

double rsl_plane_psnr(const uint16_t *source, int source_stride, const uint16_t *decoded,
                      int decoded_stride, int width, int height, int bit_depth) {
  double peak = (double)((1 << bit_depth) - 1);
  uint32_t mask = (1u << bit_depth) - 1u;
  double sum = 0.0;
  int x, y;
  for (y = 0; y < height; y++)
    for (x = 0; x < width; x++) {
      double d = (double)(source[(size_t)y * source_stride + x] & mask) -
                 (double)(decoded[(size_t)y * decoded_stride + x] & mask);
      sum += d * d;
    }
  if (sum == 0.0 || width <= 0 || height <= 0) return RSL_PSNR_CAP;
  return 10.0 * log10(peak * peak * (double)width * (double)height / sum);
}
