/* Reference model internals */
#ifndef RSL_INTERNAL_H
#define RSL_INTERNAL_H

#include <stddef.h>
#include <stdint.h>

#include "rsl_model.h"

/* Code family constants */
#define RSL_DC_RICE 3
#define RSL_DC_ESC_ONES 16
#define RSL_DC_ESC_BITS 16
#define RSL_RUN_RICE 2
#define RSL_RUN_ESC_ONES 5
#define RSL_RUN_ESC_BITS 12
#define RSL_LEVEL_RICE 3
#define RSL_LEVEL_ESC_BITS 14
#define RSL_TOKEN_MAX_BITS 32
#define RSL_DC_STATE_INIT 3
#define RSL_RUN_STATE_INIT 0
#define RSL_LEVEL_STATE_INIT 0

/* Alpha code families */
#define RSL_ALPHA_RUN_RICE 2
#define RSL_ALPHA_VALUE_RICE 3
#define RSL_ALPHA_ESC_ONES 5
#define RSL_ALPHA_ESC_RUN_BITS 12
#define RSL_ALPHA_ESC_VALUE_BITS 12
#define RSL_ALPHA_STATE_INIT 0

/* Bit writer, most significant bit first */
typedef struct {
  uint8_t *data; /* NULL only counts */
  uint64_t bits;
} rsl_bit_writer;
void rsl_put_bits(rsl_bit_writer *bw, uint32_t value, int count);
void rsl_put_ones(rsl_bit_writer *bw, int count);

/* Bit reader over a bounded byte range */
typedef struct {
  const uint8_t *data;
  uint64_t bits;  /* position */
  uint64_t limit; /* size in bits */
  int error;      /* set on a read past the limit */
} rsl_bit_reader;
uint32_t rsl_get_bits(rsl_bit_reader *br, int count);
int rsl_count_ones(rsl_bit_reader *br, int max_ones);

/* Hybrid code H(v; k, R) */
int rsl_bitlen(uint32_t v);
int rsl_hybrid_len(uint32_t v, int k, int rice);
int rsl_hybrid_ones(uint32_t v, int k, int rice);
void rsl_hybrid_put(rsl_bit_writer *bw, uint32_t v, int k, int rice);
/* Reads the rest of a hybrid code after its leading ones and their zero */
uint32_t rsl_hybrid_rest(rsl_bit_reader *br, int ones, int k, int rice);
int rsl_next_state(int state, uint32_t v);

/* Code family writers with their escapes, returning the bits written */
int rsl_put_dc(rsl_bit_writer *bw, uint32_t v, int state);
int rsl_put_token(rsl_bit_writer *bw, uint32_t run, uint32_t level_minus1,
                  int negative, int run_state, int level_state);
int rsl_put_end_run(rsl_bit_writer *bw, uint32_t run, int run_state);
int rsl_put_alpha_token(rsl_bit_writer *bw, uint32_t run, uint32_t value_minus1,
                        int run_state, int value_state);
int rsl_put_alpha_end_run(rsl_bit_writer *bw, uint32_t run, int run_state);

/* Component decoder: levels in scan order, 0 on success */
int rsl_decode_component(const uint8_t *data, uint32_t bytes, int n_blocks,
                         int *levels);

/* Forward transform in double precision, x[y*8+x] to C[v*8+u] */
void rsl_fdct_double(const int in[64], double out[64]);

/* Inverse transform in double precision, C[v*8+u] to x[y*8+x] */
void rsl_idct_double(const double in[64], double out[64]);

/* Slice geometry. row counts inside the slice's own field. */
typedef struct {
  int row, first_mb, mbs;
  int n_luma, n_chroma;
  int field;  /* 0 first coded field (or progressive), 1 second */
  int parity; /* frame line of field line y is 2y + parity (0 progressive) */
  int lines;  /* lines of the slice's field, or of the frame */
} rsl_slice_geom;
void rsl_slice_geometry(const rsl_geometry *g, int slice_mbs, int chroma444,
                        uint32_t slice, rsl_slice_geom *s);

/* Scan of every block of a frame */
const uint8_t *rsl_frame_scan(int interlaced);

/* Block origin in its plane for block k of a component */
void rsl_block_origin(int component, int chroma444, int first_mb, int k,
                      int mb_row, int *plane, int *x0, int *y0);

#endif
