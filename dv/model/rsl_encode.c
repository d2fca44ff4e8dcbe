/* Frame encoder */
#include <stdlib.h>
#include <string.h>

#include "rsl_internal.h"

#define MAX_BLOCKS (8 * RSL_MAX_SLICE_MBS)

void rsl_frame_geometry_ex(int width, int height, int slice_mbs, int interlaced,
                           int bottom_first, rsl_geometry *g) {
  int top = (height + 1) / 2, bottom = height / 2;
  g->mb_cols = (width + 15) / 16;
  g->slices_per_row = slice_mbs > 0 ? (g->mb_cols + slice_mbs - 1) / slice_mbs : 0;

  /* Fields in coded order */
  if (interlaced) {
    g->field_mode = bottom_first ? 2 : 1;
    g->lines_first = bottom_first ? bottom : top;
    g->lines_second = bottom_first ? top : bottom;
  } else {
    g->field_mode = 0;
    g->lines_first = height;
    g->lines_second = 0;
  }
  g->mb_rows_first = (g->lines_first + 15) / 16;
  g->mb_rows_second = (g->lines_second + 15) / 16;
  g->mb_rows = g->mb_rows_first + g->mb_rows_second;

  /* Slices, slice table and data offset */
  g->num_slices = (uint32_t)g->slices_per_row * (uint32_t)g->mb_rows;
  g->first_slices = interlaced ? (uint32_t)g->slices_per_row * (uint32_t)g->mb_rows_first : 0;
  g->table_bytes = 32u * ((2u * g->num_slices + 31u) / 32u);
  g->data_offset = RSL_FRAME_HDR_BYTES + g->table_bytes;
}

void rsl_frame_geometry(int width, int height, int slice_mbs, rsl_geometry *g) {
  rsl_frame_geometry_ex(width, height, slice_mbs, 0, 0, g);
}

void rsl_slice_geometry(const rsl_geometry *g, int slice_mbs, int chroma444,
                        uint32_t slice, rsl_slice_geom *s) {
  uint32_t local = slice;
  int column;

  /* Field of the slice */
  s->field = 0;
  if (g->field_mode && slice >= g->first_slices) {
    s->field = 1;
    local = slice - g->first_slices;
  }
  s->parity = g->field_mode ? s->field ^ (g->field_mode == 2) : 0;
  s->lines = s->field ? g->lines_second : g->lines_first;

  column = (int)(local % (uint32_t)g->slices_per_row);
  s->row = (int)(local / (uint32_t)g->slices_per_row);
  s->first_mb = column * slice_mbs;
  s->mbs = g->mb_cols - s->first_mb;
  if (s->mbs > slice_mbs) s->mbs = slice_mbs;
  s->n_luma = 4 * s->mbs;
  s->n_chroma = (chroma444 ? 8 : 4) * s->mbs;
}

void rsl_block_origin(int component, int chroma444, int first_mb, int k,
                      int mb_row, int *plane, int *x0, int *y0) {
  int mb = first_mb + k / (component == 0 || !chroma444 ? 4 : 8);
  int part = k % (component == 0 || !chroma444 ? 4 : 8);
  *y0 = mb_row * 16;
  if (component == 0) {
    /* TL, TR, BL, BR */
    *plane = 0;
    *x0 = mb * 16 + (part & 1) * 8;
    *y0 += (part >> 1) * 8;
  } else if (!chroma444) {
    /* Cb T, Cr T, Cb B, Cr B */
    *plane = 1 + (part & 1);
    *x0 = mb * 8;
    *y0 += (part >> 1) * 8;
  } else {
    /* Cb and Cr at TL, TR, BL, BR */
    int quadrant = part >> 1;
    *plane = 1 + (part & 1);
    *x0 = mb * 16 + (quadrant & 1) * 8;
    *y0 += (quadrant >> 1) * 8;
  }
}

int rsl_params_valid(const rsl_params *p, int max_width, int max_slice_mbs) {
  rsl_geometry g;
  int i;
  if (p->width < 16 || p->width > max_width) return 0;
  if (p->height < 16 || p->height > RSL_MAX_HEIGHT) return 0;
  if (p->chroma444 != 0 && p->chroma444 != 1) return 0;
  if (p->bit_depth != 10 && p->bit_depth != 12) return 0;
  if (p->slice_mbs != 1 && p->slice_mbs != 2 && p->slice_mbs != 4 && p->slice_mbs != 8)
    return 0;
  if (p->slice_mbs > max_slice_mbs) return 0;
  if (p->alpha != 0 && p->alpha != 1) return 0;
  if (p->interlaced != 0 && p->interlaced != 1) return 0;
  if (p->interlaced && p->bottom_first != 0 && p->bottom_first != 1) return 0;
  for (i = 0; i < 64; i++)
    if (p->matrix_y[i] == 0 || p->matrix_c[i] == 0) return 0;
  rsl_frame_geometry_ex(p->width, p->height, p->slice_mbs, p->interlaced, p->bottom_first, &g);
  if (p->target < g.data_offset || p->out_size < g.data_offset) return 0;
  return 1;
}

/* Slice being coded: magnitudes after the matrix reciprocal, and signs */
typedef struct {
  int n[2];
  uint32_t p_value[2][64 * MAX_BLOCKS];
  uint8_t negative[2][64 * MAX_BLOCKS];
  int levels[64 * MAX_BLOCKS];
  uint16_t alpha[256 * RSL_MAX_SLICE_MBS];
} slice_work;

/* Field of a picture, line y at frame line 2y + parity, or the picture itself */
static void field_view(const rsl_picture *pic, const rsl_slice_geom *sg, int interlaced,
                       int planes, rsl_picture *view) {
  int p;
  memset(view, 0, sizeof(*view));
  for (p = 0; p < planes; p++) {
    view->plane[p] = pic->plane[p] + (ptrdiff_t)sg->parity * pic->stride[p];
    view->stride[p] = pic->stride[p] << (interlaced ? 1 : 0);
  }
}

static void load_component(const rsl_params *p, const rsl_picture *pic,
                           const rsl_slice_geom *sg, const uint8_t *scan, int component,
                           slice_work *w) {
  int n = component == 0 ? sg->n_luma : sg->n_chroma;
  const uint8_t *matrix = component == 0 ? p->matrix_y : p->matrix_c;
  int plane_w[3], shift = 12 - p->bit_depth;
  uint16_t mask = (uint16_t)((1u << p->bit_depth) - 1u);
  int k, i;

  plane_w[0] = p->width;
  plane_w[1] = plane_w[2] = p->chroma444 ? p->width : (p->width + 1) / 2;
  w->n[component] = n;

  for (k = 0; k < n; k++) {
    int plane, x0, y0, x, y, pos;
    int samples[64], coef[64];
    rsl_block_origin(component, p->chroma444, sg->first_mb, k, sg->row, &plane, &x0, &y0);

    /* Gather with edge replication */
    for (y = 0; y < 8; y++) {
      int line = y0 + y < sg->lines ? y0 + y : sg->lines - 1;
      const uint16_t *row = pic->plane[plane] + (size_t)line * (size_t)pic->stride[plane];
      for (x = 0; x < 8; x++) {
        int column = x0 + x < plane_w[plane] ? x0 + x : plane_w[plane] - 1;
        samples[y * 8 + x] = ((int)(row[column] & mask) << shift) - 2048;
      }
    }
    rsl_fdct(samples, coef);

    /* Reorder to the interleaved scan */
    for (pos = 0; pos < 64; pos++) {
      int raster = scan[pos];
      int c = coef[raster];
      uint64_t a = (uint64_t)(c < 0 ? -c : c);
      i = pos * n + k;
      w->p_value[component][i] = (uint32_t)((a * (uint64_t)rsl_recip_w(matrix[raster])) >> 12);
      w->negative[component][i] = (uint8_t)(c < 0);
    }
  }
}

static void quantize_component(slice_work *w, int component, int scale) {
  uint64_t rs = (uint64_t)rsl_recip_s(scale);
  int count = 64 * w->n[component];
  int i;
  for (i = 0; i < count; i++) {
    uint64_t m = ((uint64_t)w->p_value[component][i] * rs + 393216u) >> 20;
    int level = m > RSL_LEVEL_MAX ? RSL_LEVEL_MAX : (int)m;
    w->levels[i] = w->negative[component][i] ? -level : level;
  }
}

/* Bytes of one component at a scale, written to out unless NULL */
static uint32_t code_at(slice_work *w, int component, int scale, uint8_t *out) {
  int bits;
  quantize_component(w, component, scale);
  bits = rsl_code_component(w->levels, w->n[component], out);
  return (uint32_t)((bits + 7) / 8);
}

uint32_t rsl_slice_bytes_scan(const int *coef_y, int n_y, const int *coef_c, int n_c,
                              const uint8_t matrix_y[64], const uint8_t matrix_c[64],
                              const uint8_t scan[64], int scale, uint32_t *luma_bytes,
                              uint32_t *chroma_bytes) {
  int component;
  uint32_t bytes[2];
  for (component = 0; component < 2; component++) {
    const int *coef = component == 0 ? coef_y : coef_c;
    const uint8_t *matrix = component == 0 ? matrix_y : matrix_c;
    int n = component == 0 ? n_y : n_c;
    int *levels = (int *)malloc(sizeof(int) * 64u * (size_t)(n > 0 ? n : 1));
    int i, bits;
    for (i = 0; i < 64 * n; i++) levels[i] = rsl_quantize(coef[i], matrix[scan[i / n]], scale);
    bits = rsl_code_component(levels, n, NULL);
    bytes[component] = (uint32_t)((bits + 7) / 8);
    free(levels);
  }
  if (luma_bytes) *luma_bytes = bytes[0];
  if (chroma_bytes) *chroma_bytes = bytes[1];
  return RSL_SLICE_HDR_BYTES + bytes[0] + bytes[1];
}

uint32_t rsl_slice_bytes(const int *coef_y, int n_y, const int *coef_c, int n_c,
                         const uint8_t matrix_y[64], const uint8_t matrix_c[64],
                         int scale, uint32_t *luma_bytes, uint32_t *chroma_bytes) {
  return rsl_slice_bytes_scan(coef_y, n_y, coef_c, n_c, matrix_y, matrix_c, rsl_zigzag, scale,
                              luma_bytes, chroma_bytes);
}

/* Load slice j into the work area and return its alpha bytes, 0 without alpha */
static uint32_t load_slice(const rsl_params *p, const rsl_picture *pic, const rsl_geometry *g,
                           const uint8_t *scan, uint32_t j, slice_work *w, rsl_slice_geom *sg) {
  rsl_picture view;
  rsl_slice_geometry(g, p->slice_mbs, p->chroma444, j, sg);
  field_view(pic, sg, p->interlaced, p->alpha ? 4 : 3, &view);
  load_component(p, &view, sg, scan, 0, w);
  load_component(p, &view, sg, scan, 1, w);
  if (!p->alpha) return 0;

  /* Alpha size, the same at every scale */
  rsl_alpha_gather(view.plane[3], view.stride[3], p->width, sg->lines, p->bit_depth, sg->first_mb,
                   sg->row, sg->mbs, w->alpha);
  return rsl_alpha_code_slice(w->alpha, sg->mbs, p->bit_depth, NULL, NULL);
}

int rsl_slice_sizes(const rsl_params *p, const rsl_picture *pic, uint32_t slice,
                    uint32_t sizes[65]) {
  rsl_geometry g;
  rsl_slice_geom sg;
  slice_work *work;
  uint32_t alpha_bytes, header_bytes;
  int s;

  memset(sizes, 0, 65 * sizeof(uint32_t));
  if (!rsl_params_valid(p, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS)) return -1;
  rsl_frame_geometry_ex(p->width, p->height, p->slice_mbs, p->interlaced, p->bottom_first, &g);
  if (slice >= g.num_slices) return -1;
  work = (slice_work *)malloc(sizeof(*work));
  if (!work) return -1;

  alpha_bytes = load_slice(p, pic, &g, rsl_frame_scan(p->interlaced), slice, work, &sg);
  header_bytes = RSL_SLICE_HDR_BYTES + (p->alpha ? RSL_ALPHA_HDR_BYTES : 0);
  for (s = 1; s <= 64; s++)
    sizes[s] = header_bytes + code_at(work, 0, s, NULL) + code_at(work, 1, s, NULL) + alpha_bytes;
  free(work);
  return 0;
}

static void put_be(uint8_t *dst, uint32_t value, int bytes) {
  int i;
  for (i = bytes - 1; i >= 0; i--) {
    dst[i] = (uint8_t)value;
    value >>= 8;
  }
}

static int grow(uint8_t **buffer, size_t *capacity, size_t needed) {
  uint8_t *bigger;
  size_t size = *capacity;
  if (needed <= size) return 0;
  while (size < needed) size = size * 2 + 65536;
  bigger = (uint8_t *)realloc(*buffer, size);
  if (!bigger) return -1;
  memset(bigger + *capacity, 0, size - *capacity);
  *buffer = bigger;
  *capacity = size;
  return 0;
}

int rsl_encode(const rsl_params *p, const rsl_picture *pic, rsl_result *r) {
  return rsl_encode_ex(p, pic, RSL_MAX_WIDTH, RSL_MAX_SLICE_MBS, 1, r);
}

static int encode_frame(const rsl_params *p, const rsl_picture *pic, int max_width,
                        int max_slice_mbs, int smaller_fit_stat, int proxy, rsl_result *r) {
  rsl_geometry g;
  rsl_rate_state rate;
  slice_work *work;
  uint8_t *frame = NULL;
  size_t capacity = 0;
  uint64_t offset;
  uint32_t j;
  int slice_log2;
  uint32_t header_bytes;
  const uint8_t *scan;

  memset(r, 0, sizeof(*r));
  if (!rsl_params_valid(p, max_width, max_slice_mbs)) {
    r->code = RSL_INVALID;
    return r->code;
  }

  rsl_frame_geometry_ex(p->width, p->height, p->slice_mbs, p->interlaced, p->bottom_first, &g);
  scan = rsl_frame_scan(p->interlaced);
  r->num_slices = g.num_slices;
  r->data_offset = g.data_offset;
  r->index = (uint32_t *)calloc(g.num_slices, sizeof(uint32_t));
  r->scale = (uint8_t *)calloc(g.num_slices, 1);
  r->size = (uint32_t *)calloc(g.num_slices, sizeof(uint32_t));
  r->budget = (int64_t *)calloc(g.num_slices, sizeof(int64_t));
  r->luma_bytes = (uint32_t *)calloc(g.num_slices, sizeof(uint32_t));
  r->alpha_bytes = (uint32_t *)calloc(g.num_slices, sizeof(uint32_t));
  r->smaller_fit_valid = smaller_fit_stat;
  work = (slice_work *)malloc(sizeof(*work));
  if (!r->index || !r->scale || !r->size || !r->budget || !r->luma_bytes || !r->alpha_bytes || !work ||
      grow(&frame, &capacity, g.data_offset)) {
    free(work);
    free(frame);
    rsl_result_free(r);
    r->code = -1;
    return r->code;
  }

  header_bytes = RSL_SLICE_HDR_BYTES + (p->alpha ? RSL_ALPHA_HDR_BYTES : 0);
  rsl_rate_init(&rate, p->target, g.data_offset, g.num_slices);
  offset = g.data_offset;
  for (j = 0; j < g.num_slices; j++) {
    rsl_slice_geom sg;
    uint32_t luma_at[65], chroma_at[65], size_at[65];
    uint32_t alpha_bytes;
    int64_t budget;
    int s, chosen;

    alpha_bytes = load_slice(p, pic, &g, scan, j, work, &sg);

    /* Sizes at the scales the search looks at */
    memset(size_at, 0, sizeof(size_at));
    for (s = smaller_fit_stat ? 1 : 8; s <= 64; s += smaller_fit_stat ? 1 : 8) {
      luma_at[s] = code_at(work, 0, s, NULL);
      chroma_at[s] = code_at(work, 1, s, NULL);
      size_at[s] = header_bytes + luma_at[s] + chroma_at[s] + alpha_bytes;
    }
    budget = rsl_rate_budget(&rate);
    if (!smaller_fit_stat) {
      int coarse = 64;
      for (s = 8; s <= 64; s += 8)
        if ((int64_t)size_at[s] <= budget) {
          coarse = s;
          break;
        }
      for (s = coarse - 7; s < coarse; s++) {
        luma_at[s] = code_at(work, 0, s, NULL);
        chroma_at[s] = code_at(work, 1, s, NULL);
        size_at[s] = header_bytes + luma_at[s] + chroma_at[s] + alpha_bytes;
      }
    }
    chosen = rsl_choose_scale(size_at, budget);

    /* Smaller fitting scale */
    if (smaller_fit_stat)
      for (s = 1; s < chosen; s++)
        if ((int64_t)size_at[s] <= budget) {
          r->smaller_fit++;
          break;
        }

    /* Slice header and data */
    if (grow(&frame, &capacity, (size_t)offset + size_at[chosen])) {
      free(work);
      free(frame);
      rsl_result_free(r);
      r->code = -1;
      return r->code;
    }
    frame[offset] = (uint8_t)chosen;
    frame[offset + 1] = 0;
    put_be(frame + offset + 2, luma_at[chosen], 2);
    if (p->alpha) put_be(frame + offset + RSL_SLICE_HDR_BYTES, alpha_bytes, 2);
    code_at(work, 0, chosen, frame + offset + header_bytes);
    code_at(work, 1, chosen, frame + offset + header_bytes + luma_at[chosen]);
    if (p->alpha)
      rsl_alpha_code_slice(work->alpha, sg.mbs, p->bit_depth,
                           frame + offset + header_bytes + luma_at[chosen] + chroma_at[chosen],
                           NULL);

    r->index[j] = (uint32_t)offset;
    r->scale[j] = (uint8_t)chosen;
    r->size[j] = size_at[chosen];
    r->budget[j] = budget;
    r->luma_bytes[j] = luma_at[chosen];
    r->alpha_bytes[j] = alpha_bytes;
    rsl_rate_commit(&rate, size_at[chosen]);
    offset += size_at[chosen];
    if (offset <= p->out_size) r->slices_fit = j + 1;
  }
  free(work);

  /* Overflow: nothing past the buffer end */
  if (offset > p->out_size) {
    free(frame);
    r->code = RSL_OVERFLOW;
    return r->code;
  }

  /* Frame header and slice table */
  for (slice_log2 = 0; (1 << slice_log2) < p->slice_mbs; slice_log2++) {
  }
  memcpy(frame, "RSLV", 4);
  frame[4] = (uint8_t)(p->interlaced ? 2 : 1);
  frame[5] = (uint8_t)p->chroma444;
  frame[6] = (uint8_t)p->bit_depth;
  frame[7] = (uint8_t)slice_log2;
  put_be(frame + 8, (uint32_t)p->width, 2);
  put_be(frame + 10, (uint32_t)p->height, 2);
  put_be(frame + 12, g.num_slices, 4);
  put_be(frame + 16, (uint32_t)offset, 4);
  put_be(frame + 20, g.data_offset, 4);
  memset(frame + 24, 0, 8);
  frame[24] = (uint8_t)p->alpha;
  frame[25] = (uint8_t)g.field_mode;
  frame[RSL_PROXY_FLAG_OFFSET] = (uint8_t)proxy;
  put_be(frame + 28, g.first_slices, 4);
  memcpy(frame + 32, p->matrix_y, 64);
  memcpy(frame + 96, p->matrix_c, 64);
  memset(frame + RSL_FRAME_HDR_BYTES, 0, g.table_bytes);
  for (j = 0; j < g.num_slices; j++)
    put_be(frame + RSL_FRAME_HDR_BYTES + 2u * j, r->size[j], 2);

  r->frame = frame;
  r->frame_bytes = (uint32_t)offset;
  r->slices_fit = g.num_slices;
  r->code = RSL_OK;
  return r->code;
}

int rsl_encode_ex(const rsl_params *p, const rsl_picture *pic, int max_width,
                  int max_slice_mbs, int smaller_fit_stat, rsl_result *r) {
  return encode_frame(p, pic, max_width, max_slice_mbs, smaller_fit_stat, 0, r);
}

int rsl_encode_proxy(const rsl_params *proxy, const rsl_picture *pic, int max_width,
                     int max_slice_mbs, int smaller_fit_stat, rsl_result *r) {
  return encode_frame(proxy, pic, max_width, max_slice_mbs, smaller_fit_stat, 1, r);
}

void rsl_result_free(rsl_result *r) {
  free(r->frame);
  free(r->index);
  free(r->scale);
  free(r->size);
  free(r->budget);
  free(r->luma_bytes);
  free(r->alpha_bytes);
  r->frame = NULL;
  r->index = NULL;
  r->scale = NULL;
  r->size = NULL;
  r->budget = NULL;
  r->luma_bytes = NULL;
  r->alpha_bytes = NULL;
}
