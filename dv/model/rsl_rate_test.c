/* Rate control cases */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rsl_internal.h"

static int passed, failed;

static void check(int ok, const char *name) {
  if (ok)
    passed++;
  else
    failed++;
  printf("  %s  %s\n", ok ? "pass" : "FAIL", name);
  fflush(stdout);
}

static uint32_t rng_state = 1;
static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

/* Budget rule without the halving above the base, as the comparison */
static void plain_rate(const uint32_t *sizes, uint32_t count, uint32_t target,
                       uint32_t data_offset, uint8_t *scales, int64_t *budgets) {
  int64_t b = ((int64_t)target - (int64_t)data_offset) / (int64_t)count;
  int64_t spent = 0;
  uint32_t j;
  for (j = 0; j < count; j++) {
    int64_t previous = j ? budgets[j - 1] : 0;
    int64_t remaining = (int64_t)(j + 1) * b - spent - (previous > 0 ? previous : 0);
    const uint32_t *size_at = sizes + (size_t)j * 64u;
    int s, coarse = 64, chosen;

    /* Two passes on the granted amount */
    for (s = 64; s >= 8; s -= 8)
      if ((int64_t)size_at[s - 1] <= remaining) coarse = s;
    chosen = coarse;
    for (s = coarse; s >= coarse - 7; s--)
      if ((int64_t)size_at[s - 1] <= remaining) chosen = s;
    scales[j] = (uint8_t)chosen;
    budgets[j] = remaining;

    /* Slice j-1 joins the spent sum once slice j is decided */
    if (j > 0) spent += sizes[(size_t)(j - 1) * 64u + scales[j - 1] - 1u];
  }
}

typedef struct {
  double unused;     /* share of T - data_offset left unspent */
  double avoidable;  /* share of it that slices above scale 1 could have taken */
  double frame;      /* frame bytes over T */
  double detail_scale;
  double detail_share; /* detailed bytes over their bytes at scale 1 */
  uint32_t detail_count, detail_coarse;
} rate_figures;

static void measure(const uint32_t *sizes, uint32_t count, uint32_t target, uint32_t data_offset,
                    const uint8_t *scales, const uint8_t *detailed, rate_figures *f) {
  double budget = (double)target - (double)data_offset;
  double spent = 0.0, room = 0.0, detail_bytes = 0.0, detail_full = 0.0, scale_sum = 0.0;
  uint32_t j;
  memset(f, 0, sizeof(*f));
  for (j = 0; j < count; j++) {
    const uint32_t *size_at = sizes + (size_t)j * 64u;
    double size = size_at[scales[j] - 1];
    spent += size;
    if (size_at[0] > size) room += size_at[0] - size;
    if (!detailed[j]) continue;
    f->detail_count++;
    f->detail_coarse += scales[j] > 1;
    scale_sum += scales[j];
    detail_bytes += size;
    detail_full += size_at[0];
  }
  f->unused = (budget - spent) / budget;
  f->avoidable = (budget - spent < room ? budget - spent : room) / budget;
  if (f->avoidable < 0.0) f->avoidable = 0.0;
  f->frame = ((double)data_offset + spent) / (double)target;
  f->detail_scale = f->detail_count ? scale_sum / f->detail_count : 0.0;
  f->detail_share = detail_full > 0.0 ? detail_bytes / detail_full : 0.0;
}

static void print_figures(const char *rule, const rate_figures *f) {
  printf("    %-6s unused %6.2f%%  avoidable %6.2f%%  frame %.4f of target  detailed: "
         "mean scale %5.2f, %u of %u above scale 1, %.1f%% of their scale-1 bytes\n",
         rule, 100.0 * f->unused, 100.0 * f->avoidable, f->frame, f->detail_scale,
         f->detail_coarse, f->detail_count, 100.0 * f->detail_share);
}

/* Run both rules on one size table and judge the format's rule */
static void compare_rules(const char *name, const uint32_t *sizes, uint32_t count,
                          uint32_t target, uint32_t data_offset, const uint8_t *detailed,
                          uint8_t *scales) {
  uint8_t *plain_scales = (uint8_t *)malloc(count);
  int64_t *budgets = (int64_t *)malloc(sizeof(int64_t) * count);
  rate_figures format_fig, plain_fig;
  char label[200];

  rsl_rate_control(sizes, count, target, data_offset, scales, budgets);
  measure(sizes, count, target, data_offset, scales, detailed, &format_fig);
  plain_rate(sizes, count, target, data_offset, plain_scales, budgets);
  measure(sizes, count, target, data_offset, plain_scales, detailed, &plain_fig);
  printf("    base budget %lld bytes, %u slices\n",
         (long long)(((int64_t)target - (int64_t)data_offset) / (int64_t)count), count);
  print_figures("plain", &plain_fig);
  print_figures("format", &format_fig);

  sprintf(label, "%s: plain rule leaves at least 10%% avoidable", name);
  check(plain_fig.avoidable >= 0.10, label);
  sprintf(label, "%s: format rule within target", name);
  check(format_fig.frame <= 1.0, label);
  sprintf(label, "%s: format rule leaves at most 1%% avoidable", name);
  check(format_fig.avoidable <= 0.01, label);
  sprintf(label, "%s: format rule codes at most 5%% of detailed slices above scale 1", name);
  check(format_fig.detail_coarse * 20u <= format_fig.detail_count, label);
  free(plain_scales);
  free(budgets);
}

/* Two slices per row over 270 rows, one side flat and the other detailed */
static void test_synthetic(int detailed_side) {
  enum { ROWS = 270, COUNT = 2 * ROWS, BASE = 1000 };
  static uint32_t sizes[COUNT * 64];
  static uint8_t detailed[COUNT], scales[COUNT];
  uint32_t data_offset = RSL_FRAME_HDR_BYTES + 32u * ((2u * COUNT + 31u) / 32u);
  uint32_t target = data_offset + COUNT * BASE;
  const char *name = detailed_side ? "flat left" : "flat right";
  int j, s;
  printf("%s: synthetic size tables, 2 slices a row, 270 rows\n", name);

  /* Flat slices take 0.1b, detailed ones 1.5b at scale 1 */
  for (j = 0; j < COUNT; j++) {
    detailed[j] = (uint8_t)((j & 1) == detailed_side);
    for (s = 1; s <= 64; s++) {
      double ratio = 16.0 / rsl_scale_multiplier(s);
      sizes[j * 64 + s - 1] = detailed[j] ? (uint32_t)floor(1.5 * BASE * sqrt(ratio) + 0.5)
                                          : (uint32_t)(BASE / 10 - (s - 1) / 8);
    }
  }
  compare_rules(name, sizes, COUNT, target, data_offset, detailed, scales);
}

/* Picture in 16-bit containers, 4:2:2 10-bit */
typedef struct {
  int width, height;
  uint16_t *plane[3];
  int stride[3];
} picture;

static void picture_make(picture *pic, int width, int height, int stripe) {
  int p, x, y;
  pic->width = width;
  pic->height = height;
  pic->stride[0] = width;
  pic->stride[1] = pic->stride[2] = (width + 1) / 2;
  for (p = 0; p < 3; p++) {
    int luma_per_sample = p ? 2 : 1;
    pic->plane[p] = (uint16_t *)malloc(sizeof(uint16_t) * (size_t)pic->stride[p] * (size_t)height);
    for (y = 0; y < height; y++)
      for (x = 0; x < pic->stride[p]; x++) {
        int noisy = (x * luma_per_sample / stripe) & 1;
        int value = noisy ? 512 - 200 + (int)(rnd() % 401u) : 512;
        pic->plane[p][y * pic->stride[p] + x] = (uint16_t)value;
      }
  }
}

static void picture_free(picture *pic) {
  int p;
  for (p = 0; p < 3; p++) free(pic->plane[p]);
}

static void default_params(rsl_params *params, const picture *pic, int slice_mbs) {
  int i;
  memset(params, 0, sizeof(*params));
  params->width = pic->width;
  params->height = pic->height;
  params->bit_depth = 10;
  params->slice_mbs = slice_mbs;
  for (i = 0; i < 64; i++)
    params->matrix_y[i] = params->matrix_c[i] = (uint8_t)(4 + ((i % 8 + i / 8) >> 1));
  params->out_size = 0xFFFFFFFFu;
}

/* Slice sizes at every scale from the model's own transform and coder */
static void slice_sizes(const picture *pic, const rsl_params *params, const rsl_geometry *g,
                        uint32_t *sizes) {
  static int coef[2][64 * 4 * RSL_MAX_SLICE_MBS];
  uint32_t j;
  for (j = 0; j < g->num_slices; j++) {
    rsl_slice_geom sg;
    int component, k, s;
    rsl_slice_geometry(g, params->slice_mbs, 0, j, &sg);
    for (component = 0; component < 2; component++) {
      int n = component ? sg.n_chroma : sg.n_luma;
      for (k = 0; k < n; k++) {
        int plane, x0, y0, x, y, pos, in[64], out[64];
        rsl_block_origin(component, 0, sg.first_mb, k, sg.row, &plane, &x0, &y0);
        for (y = 0; y < 8; y++)
          for (x = 0; x < 8; x++) {
            int xx = x0 + x < pic->stride[plane] ? x0 + x : pic->stride[plane] - 1;
            int yy = y0 + y < pic->height ? y0 + y : pic->height - 1;
            in[y * 8 + x] = ((pic->plane[plane][yy * pic->stride[plane] + xx] & 1023) << 2) - 2048;
          }
        rsl_fdct(in, out);
        for (pos = 0; pos < 64; pos++) coef[component][pos * n + k] = out[rsl_zigzag[pos]];
      }
    }
    for (s = 1; s <= 64; s++)
      sizes[(size_t)j * 64u + (size_t)s - 1u] =
          rsl_slice_bytes(coef[0], sg.n_luma, coef[1], sg.n_chroma, params->matrix_y,
                          params->matrix_c, s, NULL, NULL);
  }
}

/* Picture of flat and noisy slice columns, target set so noise needs 1.5b */
static void test_picture(const char *name, int width, int height, int stripe) {
  picture pic;
  rsl_params params;
  rsl_picture view;
  rsl_result result;
  rsl_geometry g;
  uint32_t *sizes, j;
  uint8_t *detailed, *scales;
  double detail_full = 0.0, flat_full = 0.0;
  uint32_t detail_count = 0;
  int p, same = 1;
  char label[200];
  printf("%s: %dx%d 4:2:2 10-bit, slices of 8, flat and noisy columns of %d\n", name, width,
         height, stripe);

  rng_state = 97;
  picture_make(&pic, width, height, stripe);
  default_params(&params, &pic, 8);
  rsl_frame_geometry(width, height, 8, &g);
  sizes = (uint32_t *)malloc(sizeof(uint32_t) * 64u * g.num_slices);
  detailed = (uint8_t *)malloc(g.num_slices);
  scales = (uint8_t *)malloc(g.num_slices);
  slice_sizes(&pic, &params, &g, sizes);

  /* Base budget of two thirds of a noisy slice at scale 1 */
  for (j = 0; j < g.num_slices; j++) {
    detailed[j] = (uint8_t)((j % (uint32_t)g.slices_per_row) * 128u / (uint32_t)stripe & 1u);
    if (detailed[j]) {
      detail_full += sizes[(size_t)j * 64u];
      detail_count++;
    } else {
      flat_full += sizes[(size_t)j * 64u];
    }
  }
  params.target =
      g.data_offset + g.num_slices * (uint32_t)floor(detail_full / detail_count / 1.5);
  printf("    scale-1 bytes: noisy slice %.0f, flat slice %.0f on average\n",
         detail_full / detail_count, flat_full / (g.num_slices - detail_count));
  compare_rules(name, sizes, g.num_slices, params.target, g.data_offset, detailed, scales);

  /* Encoder agrees with the table */
  for (p = 0; p < 3; p++) {
    view.plane[p] = pic.plane[p];
    view.stride[p] = pic.stride[p];
  }
  rsl_encode_ex(&params, &view, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 0, &result);
  for (j = 0; j < g.num_slices; j++)
    if (result.code != RSL_OK || result.scale[j] != scales[j] ||
        result.size[j] != sizes[(size_t)j * 64u + scales[j] - 1u])
      same = 0;
  sprintf(label, "%s: encoder codes the scales of the size table", name);
  check(same, label);
  rsl_result_free(&result);
  free(sizes);
  free(detailed);
  free(scales);
  picture_free(&pic);
}

int main(void) {
  test_synthetic(1);
  test_synthetic(0);
  test_picture("stripes", 1024, 512, 128);
  test_picture("halves", 256, 4320, 128);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
