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

static int coef[SLOTS][COMPONENTS][64 * MAX_BLOCKS];
static int blocks[SLOTS][COMPONENTS];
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

/* Fill a slot with a slice of n_y luma and n_c chroma blocks */
void tb_slice_make(int slot, int kind, int n_y, int n_c, int seed) {
  int component, k, p;
  int raster[64];
  rng_state = (uint32_t)seed * 2246822519u + 7u;
  blocks[slot][0] = n_y;
  blocks[slot][1] = n_c;
  for (component = 0; component < COMPONENTS; component++) {
    int n = blocks[slot][component];
    for (k = 0; k < n; k++) {
      make_block(kind, k, raster);
      for (p = 0; p < 64; p++) coef[slot][component][p * n + k] = raster[rsl_zigzag[p]];
    }
  }
  for (k = 0; k <= RSL_NUM_SCALES; k++) expected_ready[slot][k] = 0;
}

int tb_slice_coef(int slot, int component, int index) { return coef[slot][component][index]; }

/* Bytes of each component at a scale, from the reference model */
int tb_slice_expect(int slot, int scale, int component) {
  if (scale < 1 || scale > RSL_NUM_SCALES) return 0;
  if (!expected_ready[slot][scale]) {
    uint32_t luma = 0, chroma = 0;
    rsl_slice_bytes(coef[slot][0], blocks[slot][0], coef[slot][1], blocks[slot][1], matrix[0],
                    matrix[1], scale, &luma, &chroma);
    expected[slot][scale][0] = (int32_t)luma;
    expected[slot][scale][1] = (int32_t)chroma;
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
