/* Rossland-VENC reference model */
#ifndef RSL_MODEL_H
#define RSL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Result codes */
#define RSL_OK 0
#define RSL_OVERFLOW 3
#define RSL_INVALID 5

/* Format limits */
#define RSL_FRAME_HDR_BYTES 160
#define RSL_SLICE_HDR_BYTES 4
#define RSL_NUM_SCALES 64
#define RSL_LEVEL_MAX 16383
#define RSL_MAX_WIDTH 8192
#define RSL_MAX_HEIGHT 4320
#define RSL_MAX_SLICE_MBS 8

typedef struct {
  int width, height;              /* luma samples */
  int chroma444;                  /* 0: 4:2:2, 1: 4:4:4 */
  int bit_depth;                  /* 10 or 12 */
  int slice_mbs;                  /* 1, 2, 4, 8 */
  uint8_t matrix_y[64], matrix_c[64]; /* raster order v*8+u */
  uint32_t target;                /* frame byte target */
  uint32_t out_size;              /* output buffer size in bytes */
  int alpha;                      /* 1: the frame carries an alpha plane */
  int interlaced;                 /* 1: code as two fields */
  int bottom_first;               /* 1: bottom field first, ignored unless interlaced */
} rsl_params;

typedef struct {
  const uint16_t *plane[4]; /* Y, Cb, Cr, alpha: 16-bit containers */
  int stride[4];            /* in samples; alpha read only with p->alpha */
} rsl_picture;

typedef struct {
  int code;              /* 0 ok, 3 overflow, 5 invalid */
  uint32_t frame_bytes;  /* bytes of the frame (ok only) */
  uint32_t num_slices, data_offset;
  uint8_t *frame;        /* malloc'd, frame_bytes long (ok only) */
  uint32_t *index;       /* byte offset of each slice */
  uint8_t *scale;        /* chosen scale of each slice */
  uint32_t *size;        /* bytes of each slice */
  int64_t *budget;       /* B(j) of each slice */
  uint32_t smaller_fit;  /* slices where a scale below the chosen one also fits */
  /* Added fields */
  uint32_t slices_fit;   /* slices that end within out_size (all on ok) */
  uint32_t *luma_bytes;  /* luma data bytes of each slice */
  int smaller_fit_valid; /* 0 when the statistic was skipped */
  uint32_t *alpha_bytes; /* alpha data bytes of each slice (0 without alpha) */
} rsl_result;

/*
 * Encode one frame. Validity follows the interface document for the fields
 * that rsl_params carries (sizes, formats, matrices, target, out_size) with
 * MAX_WIDTH 8192 and MAX_SLICE_MB 8. Every per-slice array is filled for all
 * num_slices slices on ok and on overflow, as if the buffer were unbounded.
 * On overflow, frame is NULL, frame_bytes is 0 and slices_fit is the number
 * of leading slices whose last byte lies within out_size.
 * Returns r->code.
 */
int rsl_encode(const rsl_params *p, const rsl_picture *pic, rsl_result *r);
void rsl_result_free(rsl_result *r);

/* As rsl_encode, with the build limits and the smaller-fit statistic chosen */
int rsl_encode_ex(const rsl_params *p, const rsl_picture *pic, int max_width,
                  int max_slice_mbs, int smaller_fit_stat, rsl_result *r);

/* Descriptor validity of the fields in rsl_params: 1 valid, 0 invalid */
int rsl_params_valid(const rsl_params *p, int max_width, int max_slice_mbs);

/*
 * Geometry of a frame. mb_rows counts the rows of both fields of an
 * interlaced frame. A progressive frame has mb_rows_first = mb_rows,
 * mb_rows_second = 0, first_slices = 0 and field_mode 0.
 */
typedef struct {
  int mb_cols, mb_rows, slices_per_row;
  uint32_t num_slices, table_bytes, data_offset;
  int mb_rows_first, mb_rows_second; /* rows of the first and second coded field */
  uint32_t first_slices;             /* n0 */
  int field_mode;                    /* 0 progressive, 1 top first, 2 bottom first */
  int lines_first, lines_second;     /* lines of each coded field (H and 0 progressive) */
} rsl_geometry;
void rsl_frame_geometry(int width, int height, int slice_mbs, rsl_geometry *g);
void rsl_frame_geometry_ex(int width, int height, int slice_mbs, int interlaced,
                           int bottom_first, rsl_geometry *g);

/* Frame header fields, 0 when the header is well formed */
typedef struct {
  int width, height, chroma444, bit_depth, slice_mbs, alpha;
  uint32_t num_slices, frame_bytes, data_offset;
  uint8_t matrix_y[64], matrix_c[64];
  int version, field_mode;   /* 1 and 0, or 2 and 1 (top first) or 2 (bottom first) */
  uint32_t first_slices;     /* n0, 0 in a progressive frame */
  int proxy;                 /* byte 26: 1 in a proxy frame */
} rsl_header;
int rsl_parse_header(const uint8_t *frame, uint32_t bytes, rsl_header *h);

/*
 * Decode a frame into planes of 16-bit containers (chroma planes ceil(W/2)
 * wide in 4:2:2). The caller sizes them from rsl_parse_header. Both fields of
 * an interlaced frame are woven back into the frame planes. Returns 0 on
 * success and a negative number on any malformed field or code.
 */
int rsl_decode(const uint8_t *frame, uint32_t bytes, uint16_t *plane[3],
               int stride[3]);
/* As rsl_decode, with plane[3] the alpha plane (W x H), needed when the
 * frame has the alpha flag and ignored otherwise */
int rsl_decode_ex(const uint8_t *frame, uint32_t bytes, uint16_t *plane[4],
                  int stride[4]);

/* Building blocks for unit testbenches */
void rsl_fdct(const int in[64], int out[64]); /* in x[y*8+x] level-shifted, out C[v*8+u] */
int rsl_quantize(int coef, int w, int scale);
int rsl_scale_multiplier(int scale); /* M(s) */
int rsl_recip_w(int w);              /* RW(w) */
int rsl_recip_s(int scale);          /* RS(s) */
extern const uint8_t rsl_zigzag[64]; /* scan position to raster index */
extern const uint8_t rsl_field_scan[64]; /* field scan position to raster index */

/*
 * PSNR of one plane of a decoded interlaced frame, per field: psnr_out[0]
 * over the even lines (top field), psnr_out[1] over the odd lines. Source
 * samples are masked to bit_depth bits. A field identical to its source, or
 * without lines, reports RSL_PSNR_CAP.
 */
#define RSL_PSNR_CAP 99.0
void rsl_field_psnr(const uint16_t *src, const uint16_t *dec, int stride, int width, int height,
                    int bit_depth, double psnr_out[2]);

/*
 * Code one component. levels in scan order (index i = p*N + k), n_blocks = N.
 * Writes the padded bytes to out (NULL only counts) and returns the number
 * of bits before padding.
 */
int rsl_code_component(const int *levels, int n_blocks, uint8_t *out);

/*
 * Bytes of one slice at a scale, header included. coef_y and coef_c are the
 * coefficients of each component in scan order, n_y and n_c their block
 * counts N.
 */
uint32_t rsl_slice_bytes(const int *coef_y, int n_y, const int *coef_c, int n_c,
                         const uint8_t matrix_y[64], const uint8_t matrix_c[64],
                         int scale, uint32_t *luma_bytes, uint32_t *chroma_bytes);
/* As rsl_slice_bytes, in the given scan (rsl_zigzag or rsl_field_scan) */
uint32_t rsl_slice_bytes_scan(const int *coef_y, int n_y, const int *coef_c, int n_c,
                              const uint8_t matrix_y[64], const uint8_t matrix_c[64],
                              const uint8_t scan[64], int scale, uint32_t *luma_bytes,
                              uint32_t *chroma_bytes);

/*
 * Exact size of slice j of a frame at every scale, as the encoder counts it
 * (header and alpha bytes included): sizes[s] for s = 1 to 64, sizes[0] = 0.
 * Returns 0, or -1 for an invalid descriptor or a slice past the frame.
 */
int rsl_slice_sizes(const rsl_params *p, const rsl_picture *pic, uint32_t slice,
                    uint32_t sizes[65]);

/*
 * Rate control alone: sizes[j*64 + s-1] is the size of slice j at scale s.
 * Writes the chosen scale and B(j) of every slice.
 */
void rsl_rate_control(const uint32_t *sizes, uint32_t num_slices, uint32_t target,
                      uint32_t data_offset, uint8_t *scale_out, int64_t *budget_out);

/* Alpha plane */
#define RSL_ALPHA_HDR_BYTES 2       /* extra slice header bytes with alpha */
#define RSL_ALPHA_MAX_BYTES_PER_MB 1024

typedef struct {
  uint32_t tokens, token_escapes; /* tokens, and those coded as escapes */
  uint32_t end_runs, end_escapes; /* 0 or 1 each per slice */
  uint32_t longest_code;          /* bits of the longest token or end run */
  uint32_t run_states[8];         /* alpha run state before each code */
  uint32_t value_states[8];       /* alpha value state before each token */
} rsl_alpha_stats;

/*
 * Gather the alpha samples of one slice in scan order (256 * mbs samples),
 * with edge replication and the container masked to bit_depth bits. mb_x is
 * the slice's first macroblock column, mb_y its macroblock row.
 */
void rsl_alpha_gather(const uint16_t *plane, int stride, int width, int height,
                      int bit_depth, int mb_x, int mb_y, int mbs, uint16_t *samples);

/*
 * Code the alpha samples of one slice (scan order, 256 * mbs samples).
 * Writes the padded bytes to out (NULL only counts), adds to stats when not
 * NULL, and returns alpha_bytes.
 */
uint32_t rsl_alpha_code_slice(const uint16_t *samples, int mbs, int bit_depth,
                              uint8_t *out, rsl_alpha_stats *stats);

/* Decode one slice's alpha data into scan order. 0 on success, negative on a
 * malformed code or a size mismatch. */
int rsl_alpha_decode_slice(const uint8_t *in, uint32_t bytes, int mbs, int bit_depth,
                           uint16_t *samples);

/* Budget rule step by step, shared by the encoder and rsl_rate_control */
typedef struct {
  int64_t base;        /* b */
  int64_t size_sum;    /* size(0) + ... + size(j-2) */
  int64_t last_budget; /* B(j-1) */
  int64_t last_size;   /* size(j-1) */
  uint32_t slice;      /* j */
} rsl_rate_state;
void rsl_rate_init(rsl_rate_state *st, uint32_t target, uint32_t data_offset,
                   uint32_t num_slices);
int64_t rsl_rate_budget(rsl_rate_state *st); /* B(j) of the next slice */
void rsl_rate_commit(rsl_rate_state *st, uint32_t size); /* size of slice j */
/* Two-pass choice from a size lookup at any scale */
int rsl_choose_scale(const uint32_t size_at[65], int64_t budget);

/* Quarter-resolution proxy */
#define RSL_PROXY_MIN_SOURCE 32
#define RSL_PROXY_FLAG_OFFSET 26

/* W_p and H_p of a source picture, an interlaced one halved field by field */
void rsl_proxy_size(int width, int height, int interlaced, int *proxy_width, int *proxy_height);

/* The proxy frame's descriptor: the source's with W_p x H_p, target and out_size */
void rsl_proxy_params(const rsl_params *p, uint32_t target, uint32_t out_size, rsl_params *proxy);

/* Proxy fields of a descriptor whose main fields are valid: 1 valid, 0 invalid */
int rsl_proxy_valid(const rsl_params *p, uint32_t target, uint32_t out_size);

/* Width of each plane (Y, Cb, Cr, alpha) of a picture */
void rsl_plane_widths(const rsl_params *p, int widths[4]);

/*
 * Make the proxy picture of a source described by p into planes sized from
 * rsl_proxy_params (alpha only with p->alpha). Samples are masked to
 * bit_depth bits, so every proxy container has its upper bits clear.
 */
void rsl_proxy_picture(const rsl_params *p, const rsl_picture *source, uint16_t *const plane[4],
                       const int stride[4]);

/* As rsl_encode_ex, for a proxy frame: the header's proxy flag is set */
int rsl_encode_proxy(const rsl_params *proxy, const rsl_picture *pic, int max_width,
                     int max_slice_mbs, int smaller_fit_stat, rsl_result *r);

/* PSNR of one plane, RSL_PSNR_CAP when identical */
double rsl_plane_psnr(const uint16_t *source, int source_stride, const uint16_t *decoded,
                      int decoded_stride, int width, int height, int bit_depth);

#ifdef __cplusplus
}
#endif

#endif
