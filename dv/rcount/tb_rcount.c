/* Slice stimulus and expected sizes for the counter testbenches */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* Verilator builds this file as C++ and the model as C */
#ifdef __cplusplus
extern "C" {
#endif

#include "rsl_internal.h"
#include "rsl_model.h"

#define SLOTS 16
#define MAX_BLOCKS 64
#define COMPONENTS 2

enum {
  KIND_FLAT,
  KIND_NOISE,
  KIND_CHECKER,
  KIND_RAMP,
  KIND_COEF_NOISE,
  KIND_SPARSE,
  KIND_DC_SWING,
  KIND_MIXED,
  KIND_COUNT
};

/* Field scan of the format document, raster index 8v+u of each scan position */
static const uint8_t field_scan[64] = {
    0,  8,  1,  16, 9,  24, 2,  17, 32, 10, 25, 40, 3,  18, 33, 48,
    11, 26, 41, 56, 4,  19, 34, 49, 12, 27, 42, 57, 5,  20, 35, 50,
    13, 28, 43, 58, 6,  21, 36, 51, 14, 29, 44, 59, 7,  22, 37, 52,
    15, 30, 45, 60, 23, 38, 53, 31, 46, 61, 39, 54, 47, 62, 55, 63};

static int coef[SLOTS][COMPONENTS][64 * MAX_BLOCKS];
static int blocks[SLOTS][COMPONENTS];
static int field[SLOTS];
static int32_t expected[SLOTS][RSL_NUM_SCALES + 1][COMPONENTS];
static int expected_ready[SLOTS][RSL_NUM_SCALES + 1];
static uint8_t matrix[COMPONENTS][64];
static uint32_t rng_state = 1;

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static int random_range(int low, int high) {
  return low + (int)(next_random() % (uint32_t)(high - low + 1));
}

/* Matrices: 0 test matrix, 1 random, 2 all ones, 3 all 255 */
void tb_matrix_set(int kind, int seed) {
  int component, v, u;
  rng_state = (uint32_t)seed * 2654435761u + 1u;
  for (component = 0; component < COMPONENTS; component++)
    for (v = 0; v < 8; v++)
      for (u = 0; u < 8; u++) {
        int w;
        switch (kind) {
          case 0: w = 1 + ((u + v) >> 1); break;
          case 1: w = random_range(1, 255); break;
          case 2: w = 1; break;
          default: w = 255; break;
        }
        matrix[component][v * 8 + u] = (uint8_t)w;
      }
  memset(expected_ready, 0, sizeof(expected_ready));
}

int tb_matrix(int component, int index) { return matrix[component][index]; }

/* One 8x8 block of samples, level-shifted, through the format's transform */
static void sample_block(int kind, int out[64]) {
  int in[64];
  int x, y;
  int phase = random_range(0, 1);
  int slope_x = random_range(-64, 64);
  int slope_y = random_range(-64, 64);
  int start = random_range(0, 4095);
  for (y = 0; y < 8; y++)
    for (x = 0; x < 8; x++) {
      int sample;
      switch (kind) {
        case KIND_NOISE: sample = random_range(0, 4095); break;
        case KIND_CHECKER: sample = ((x + y + phase) & 1) ? 4095 : 0; break;
        case KIND_RAMP: sample = start + slope_x * x + slope_y * y; break;
        default: sample = 2048; break;
      }
      if (sample < 0) sample = 0;
      if (sample > 4095) sample = 4095;
      in[y * 8 + x] = sample - 2048;
    }
  rsl_fdct(in, out);
}

static void make_block(int kind, int block_index, int raster[64]) {
  int i;
  switch (kind) {
    case KIND_FLAT:
      for (i = 0; i < 64; i++) raster[i] = 0;
      break;
    case KIND_COEF_NOISE:
      for (i = 0; i < 64; i++) raster[i] = random_range(-16384, 16383);
      break;
    case KIND_SPARSE:
      for (i = 0; i < 64; i++) {
        int roll = random_range(0, 99);
        raster[i] = roll < 4 ? random_range(-3000, 3000) : (roll < 6 ? random_range(-40, 40) : 0);
      }
      break;
    case KIND_DC_SWING:
      for (i = 0; i < 64; i++) raster[i] = 0;
      raster[0] = (block_index & 2) ? -16384 : 16383;
      if (random_range(0, 3) == 0) raster[0] = random_range(-16384, 16383);
      break;
    case KIND_MIXED:
      make_block(random_range(KIND_FLAT, KIND_DC_SWING), block_index, raster);
      break;
    default:
      sample_block(kind, raster);
      break;
  }
}

/* Raster index at scan position p of the zigzag (0) or the field scan (1) */
int tb_raster(int field_scan_used, int p) {
  return field_scan_used ? field_scan[p & 63] : rsl_zigzag[p & 63];
}

/* 0 when the typed field scan is the order by 2u + v, ties by rising v, with DC first */
int tb_field_scan_check(void) {
  int p, seen[64] = {0};
  if (field_scan[0] != 0) return 1;
  for (p = 0; p < 64; p++) {
    int r = field_scan[p];
    if (seen[r]++) return 2;
    if (p > 0) {
      int q = field_scan[p - 1];
      int key = 2 * (r & 7) + (r >> 3), last = 2 * (q & 7) + (q >> 3);
      if (key < last || (key == last && (r >> 3) <= (q >> 3))) return 3;
    }
  }
  return 0;
}

/* Fill a slot with a slice of n_y luma and n_c chroma blocks in the given scan */
void tb_slice_make(int slot, int kind, int n_y, int n_c, int field_scan_used, int seed) {
  int component, k, p;
  int raster[64];
  rng_state = (uint32_t)seed * 2246822519u + 7u;
  blocks[slot][0] = n_y;
  blocks[slot][1] = n_c;
  field[slot] = field_scan_used;
  for (component = 0; component < COMPONENTS; component++) {
    int n = blocks[slot][component];
    for (k = 0; k < n; k++) {
      make_block(kind, k, raster);
      for (p = 0; p < 64; p++) coef[slot][component][p * n + k] = raster[tb_raster(field_scan_used, p)];
    }
  }
  for (k = 0; k <= RSL_NUM_SCALES; k++) expected_ready[slot][k] = 0;
}

int tb_slice_coef(int slot, int component, int index) { return coef[slot][component][index]; }

/* Bytes of each component at a scale: levels weighted by the entry at each position's raster
   index in the slot's scan, then coded by the reference model */
int tb_slice_expect(int slot, int scale, int component) {
  static int levels[64 * MAX_BLOCKS];
  if (scale < 1 || scale > RSL_NUM_SCALES) return 0;
  if (!expected_ready[slot][scale]) {
    int c, i;
    for (c = 0; c < COMPONENTS; c++) {
      int n = blocks[slot][c];
      for (i = 0; i < 64 * n; i++) {
        int w = matrix[c][tb_raster(field[slot], i / n)];
        levels[i] = rsl_quantize(coef[slot][c][i], w, scale);
      }
      expected[slot][scale][c] = (rsl_code_component(levels, n, NULL) + 7) / 8;
    }
    expected_ready[slot][scale] = 1;
  }
  return expected[slot][scale][component];
}

/* One lane's code from the model's code writers: length, and the bits in *bits */
int tb_code_expect(int kind, int value, int run, int level_minus1, int negative, int dc_state,
                   int run_state, int level_state, int *bits) {
  uint8_t buffer[8];
  rsl_bit_writer writer;
  int length = 0, i;
  uint32_t word = 0;
  memset(buffer, 0, sizeof(buffer));
  writer.data = buffer;
  writer.bits = 0;
  switch (kind) {
    case 1: length = rsl_put_dc(&writer, (uint32_t)value, dc_state); break;
    case 2:
      length = rsl_put_token(&writer, (uint32_t)run, (uint32_t)level_minus1, negative, run_state,
                             level_state);
      break;
    case 3: length = rsl_put_end_run(&writer, (uint32_t)run, run_state); break;
    default: length = 0; break;
  }
  for (i = 0; i < length; i++) word = (word << 1) | ((buffer[i >> 3] >> (7 - (i & 7))) & 1u);
  *bits = (int)word;
  return length;
}

#ifdef __cplusplus
}
#endif
