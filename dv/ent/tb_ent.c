/* Coder testbench stimulus and expected slices */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "rsl_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SLOTS 256
#define MAX_BLOCKS 64
#define MAX_LEVELS (64 * MAX_BLOCKS)
#define MAX_BYTES (2 * 256 * MAX_BLOCKS)

enum { KIND_RANDOM = 0, KIND_CHECKER = 1, KIND_ZERO = 2, KIND_SPARSE = 3, KIND_DCT = 4 };

typedef struct {
  int blocks[2];
  int levels[2][MAX_LEVELS];
  uint8_t bytes[MAX_BYTES];
  int num_bytes;
} slice_slot;

static slice_slot *slots;
static uint64_t rng_state;

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static int random_below(int n) { return (int)(next_random() % (uint32_t)n); }

static int clamp_level(int v) {
  if (v > RSL_LEVEL_MAX) return RSL_LEVEL_MAX;
  if (v < -RSL_LEVEL_MAX) return -RSL_LEVEL_MAX;
  return v;
}

/* Geometric magnitude with the given mean, at least one */
static int geometric(int mean) {
  int v = 1;
  while (v < RSL_LEVEL_MAX && random_below(mean + 1) != 0) v++;
  return v;
}

/* Levels with a decaying spectrum, mostly zeros and small values */
static void fill_random(int *levels, int n, int sparse) {
  int reach = sparse ? 1 + random_below(6) : 4 + random_below(40);
  int dc_mean = random_below(4000) - 2000;
  int dc_spread = 1 + random_below(sparse ? 8 : 600);
  for (int k = 0; k < n; k++) {
    levels[k] = clamp_level(dc_mean + random_below(2 * dc_spread + 1) - dc_spread);
  }
  for (int p = 1; p < 64; p++) {
    for (int k = 0; k < n; k++) {
      int v = 0;
      int roll = random_below(1000);
      if (roll < 4) {
        v = 1000 + random_below(RSL_LEVEL_MAX - 999);
      } else if (random_below(64) < 64 * reach / (reach + p)) {
        v = geometric(1 + 40 * reach / (reach + 4 * p));
      }
      if (v && random_below(2)) v = -v;
      levels[p * n + k] = v;
    }
  }
}

/* Largest levels with alternating signs, the longest codes */
static void fill_checker(int *levels, int n) {
  for (int p = 0; p < 64; p++) {
    for (int k = 0; k < n; k++) {
      int v = RSL_LEVEL_MAX - random_below(4);
      levels[p * n + k] = ((p + k) & 1) ? -v : v;
    }
  }
}

/* Scale-1 levels of a full-range 12-bit checkerboard through the model's transform */
static void fill_dct_checker(int *levels, int n, int cell) {
  int x[64], c[64];
  for (int k = 0; k < n; k++) {
    for (int y = 0; y < 8; y++) {
      for (int i = 0; i < 8; i++) {
        int on = (((y + k) / cell) + ((i + 3 * k) / cell)) & 1;
        x[y * 8 + i] = on ? 2047 : -2048;
      }
    }
    rsl_fdct(x, c);
    for (int p = 0; p < 64; p++) {
      levels[p * n + k] = rsl_quantize(c[rsl_zigzag[p]], 1, 1);
    }
  }
}

static void fill_component(int *levels, int n, int kind) {
  switch (kind) {
    case KIND_CHECKER: fill_checker(levels, n); break;
    case KIND_ZERO: memset(levels, 0, sizeof(int) * 64 * (size_t)n); break;
    case KIND_SPARSE: fill_random(levels, n, 1); break;
    case KIND_DCT: fill_dct_checker(levels, n, 1 + random_below(3)); break;
    default: fill_random(levels, n, 0); break;
  }
}

void ent_tb_init(int seed) {
  if (!slots) slots = (slice_slot *)calloc(SLOTS, sizeof(slice_slot));
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull);
  if (!rng_state) rng_state = 1;
}

/* Make slice `slice` and its expected data; returns its byte count */
int ent_tb_slice_new(int slice, int kind, int mbs, int chroma444) {
  slice_slot *s = &slots[slice % SLOTS];
  int luma_bits, chroma_bits, luma_bytes;
  s->blocks[0] = 4 * mbs;
  s->blocks[1] = chroma444 ? 8 * mbs : 4 * mbs;
  fill_component(s->levels[0], s->blocks[0], kind);
  fill_component(s->levels[1], s->blocks[1], kind);
  memset(s->bytes, 0, sizeof(s->bytes));
  luma_bits = rsl_code_component(s->levels[0], s->blocks[0], s->bytes);
  luma_bytes = (luma_bits + 7) / 8;
  chroma_bits = rsl_code_component(s->levels[1], s->blocks[1], s->bytes + luma_bytes);
  s->num_bytes = luma_bytes + (chroma_bits + 7) / 8;
  return s->num_bytes;
}

int ent_tb_blocks(int slice, int comp) { return slots[slice % SLOTS].blocks[comp]; }

int ent_tb_level(int slice, int comp, int index) { return slots[slice % SLOTS].levels[comp][index]; }

int ent_tb_expected_byte(int slice, int index) { return slots[slice % SLOTS].bytes[index]; }

int ent_tb_random(int n) { return random_below(n); }

/* Quantizer case: a random coefficient and its reference level */
int ent_tb_coef(void) {
  int roll = random_below(8);
  if (roll == 0) return random_below(2) ? 16383 - random_below(4) : -16384 + random_below(4);
  if (roll < 4) return random_below(2 * 200 + 1) - 200;
  return random_below(32768) - 16384;
}

int ent_tb_quantize(int coef, int w, int scale) { return rsl_quantize(coef, w, scale); }

/* Field scan of the format document, raster index 8v+u of each scan position */
static const uint8_t field_scan[64] = {
    0,  8,  1,  16, 9,  24, 2,  17, 32, 10, 25, 40, 3,  18, 33, 48,
    11, 26, 41, 56, 4,  19, 34, 49, 12, 27, 42, 57, 5,  20, 35, 50,
    13, 28, 43, 58, 6,  21, 36, 51, 14, 29, 44, 59, 7,  22, 37, 52,
    15, 30, 45, 60, 23, 38, 53, 31, 46, 61, 39, 54, 47, 62, 55, 63};

/* Raster index at scan position p of the zigzag (0) or the field scan (1) */
int ent_tb_raster(int field_scan_used, int p) {
  return field_scan_used ? field_scan[p & 63] : rsl_zigzag[p & 63];
}

#ifdef __cplusplus
}
#endif
